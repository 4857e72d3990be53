SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
# compile jobs of each verilator build, fewer under make ci, where builds run beside other work
BUILD_JOBS ?= $(JOBS)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOP_F := rtl/qh_top.f
CHECK_F := rtl/qh_checkers.f
ASAP7_F := rtl/asap7/models.f
TB_CFLAGS := -std=c++17
# optimization levels go to the model's own make, which leaves the run-once code at -O0
# LTO lets every assertion inline VerilatedContext::assertCtlGet, which Verilator 5.052 keeps out of line
TB_OPT := OPT_FAST='-O2 -flto' OPT_GLOBAL='-O2 -flto' OPT_SLOW=-O0
TB_LDFLAGS := -flto=$(JOBS)
SIM_FLAGS := --assert --x-assign unique --x-initial unique
UNIT_TESTS := $(notdir $(wildcard dv/unit/*))

# the generated makefiles of Verilator compile through ccache where it is installed
CCACHE := $(shell command -v ccache)
OBJCACHE ?= $(if $(CCACHE),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

.PHONY: all ci lint lint-sim lint-asap7 elab test test-long model-tests unit-tests top-tests mutants mutants-ci synth storage pnr gate gate-inputs gate-flat gate-test gate-reset clean

all: lint elab test

# lint: both shipped builds, Verilator -Wall and slang
lint: lint-sim lint-asap7

lint-sim:
	$(VERILATOR) --lint-only -Wall --top-module qh_top -f $(TOP_F) -f $(CHECK_F) syn/lint.vlt
	$(SLANG) -q --top qh_top -f $(TOP_F) -f $(CHECK_F)

lint-asap7:
	$(VERILATOR) --lint-only -Wall -DQH_ASAP7 --top-module qh_top -f $(TOP_F) -f $(ASAP7_F) -f $(CHECK_F) syn/lint.vlt
	$(SLANG) -q -DQH_ASAP7 --top qh_top -f $(TOP_F) -f $(ASAP7_F) -f $(CHECK_F)

# elab: yosys reads the whole design and must find no latch, loop or bad net
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# test: model self-tests, unit benches, then the top-level list
test: model-tests unit-tests top-tests

# the model self-tests build with the host compiler alone
MODEL_TESTS := qh_model_blank_test qh_model_cov_test
MODEL_SOURCES := dv/model/qh_model_cov.cpp dv/model/qh_model_blank.cpp

model-tests: $(MODEL_TESTS:%=$(BUILD)/model/%.passed)

$(BUILD)/model/%.passed: FORCE
	mkdir -p $(BUILD)/model
	$(CXX) $(TB_CFLAGS) -O2 -Wall -o $(BUILD)/model/$* dv/model/$*.cpp $(MODEL_SOURCES)
	$(BUILD)/model/$* $(CURDIR) $(abspath $(BUILD))/model | tee $(BUILD)/model/$*.log
	grep -q ": PASS$$" $(BUILD)/model/$*.log
	touch $@

unit-tests: $(addprefix $(BUILD)/unit/,$(addsuffix /passed,$(UNIT_TESTS)))

$(BUILD)/unit/%/passed: FORCE
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) --binary --timing -Wno-fatal $(SIM_FLAGS) -j $(JOBS) \
	  -f dv/unit/$*/files.f --top-module tb_qh_$* -Mdir $(BUILD)/unit/$*/obj >$(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/obj/Vtb_qh_$* +verilator+rand+reset+2 +verilator+seed+1 | tee $(BUILD)/unit/$*/run.log
	grep -q "TEST PASSED" $(BUILD)/unit/$*/run.log
	touch $@

TOP_BIN := $(BUILD)/top/obj/Vqh_top

$(TOP_BIN): override JOBS := $(BUILD_JOBS)
$(BUILD)/unit/%/passed: override JOBS := $(BUILD_JOBS)

$(TOP_BIN): FORCE
	mkdir -p $(BUILD)/top
	$(VERILATOR) --cc --exe --build -Wno-fatal $(SIM_FLAGS) -j $(JOBS) -CFLAGS "$(TB_CFLAGS)" \
	  -MAKEFLAGS "$(TB_OPT)" -LDFLAGS "$(TB_LDFLAGS)" \
	  --top-module qh_top -f $(TOP_F) -f $(CHECK_F) -f dv/tb/files.f \
	  -Mdir $(BUILD)/top/obj -o Vqh_top >$(BUILD)/top/build.log 2>&1 \
	  || { tail -40 $(BUILD)/top/build.log; exit 1; }

# MAKE is passed on, so that under make -j the runs take their slots from its pool
top-tests: $(TOP_BIN)
	MAKE="$(MAKE)" scripts/run_tests dv/tb/tests.list $(TOP_BIN) $(BUILD)/top

# the 4,096-spectrum solver targets, about 6 million cycles each
test-long: $(TOP_BIN)
	TEST_TIMEOUT=3600 MAKE="$(MAKE)" scripts/run_tests dv/tb/tests_long.list $(TOP_BIN) $(BUILD)/top-long

mutants:
	scripts/mutants run

mutants-ci:
	units=$$(grep -vE '^\s*(#|$$)' dv/mutants/ci_units || true); \
	if [ -z "$$units" ]; then echo "mutants-ci: no units in dv/mutants/ci_units"; else JOBS=$(JOBS) scripts/mutants run $$units; fi

synth:
	$(MAKE) -C syn synth

storage:
	$(MAKE) -C syn storage

pnr:
	$(MAKE) -C syn pnr

# gate level: the make synth netlist of qh_top with the ASAP7 cells and our
# own macro models, outside CI
GATE := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/syn/results/asap7/qh_top/base/1_2_yosys.v
GATE_TEST ?= beam_unloaded_zero
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
STDCELL_COMB = $(addprefix $(STDCELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
STDCELL_SEQ = $(STDCELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
STDCELL_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
  INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
  SEQ_RVT_TT_nldm_220123.lib)

gate: gate-reset gate-test

gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_NETLIST) $(STDCELL_COMB) $(STDCELL_SEQ) $(STDCELL_LIBS) $(STDCELL_DIR)/empty.v \
	  $$(cat $(ASAP7_F)); do \
	  test -s $$file || { echo "gate: $$file is missing"; exit 1; }; \
	done

# Verilator does not finish on the netlist as 700,000 cell instances, so
# gate-test flattens each unit, replaces every combinational cell by its
# liberty function and verilates each unit alone into its own library, which
# bounds the memory of one step. The flops keep dv/gate/asap7_dffhqx4.v,
# because Verilator cannot read the UDP table of the platform model.
# the units that make synth keeps as modules
GATE_UNITS = $(addprefix qh_,$(shell sed -n 's/^TOP_UNITS = //p' syn/config.mk))
GATE_JOBS ?= 2
# at -O1 the flattened units compile about twenty times slower
GATE_CFLAGS ?= -O0 -std=c++17
GATE_VFLAGS = -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -CFLAGS "$(GATE_CFLAGS)"

gate-flat: gate-inputs
	mkdir -p $(GATE)/test
	GATE_JOBS=$(GATE_JOBS) YOSYS=$(YOSYS) scripts/gate_flat $(GATE_NETLIST) $(GATE)/test/flat

# --output-groups 0 keeps every C++ file on its own, because one group of a
# large unit takes several GB in the compiler
$(GATE)/test/stamp/%.verilated: $(GATE)/test/flat/%.v
	mkdir -p $(@D)
	timeout $(GATE_TIMEOUT) $(VERILATOR) --cc $(GATE_VFLAGS) --output-groups 0 --lib-create $* --top-module $* \
	  $< dv/gate/asap7_dffhqx4.v -f $(ASAP7_F) -Mdir $(GATE)/test/$* >$(GATE)/test/$*.log 2>&1 \
	  || { tail -40 $(GATE)/test/$*.log; echo "gate-test: $* failed or ran past $(GATE_TIMEOUT) s"; exit 1; }
	touch $@

gate-test: gate-flat
	rm -rf $(GATE)/test/stamp
	$(MAKE) -j $(GATE_JOBS) --no-print-directory $(GATE_UNITS:%=$(GATE)/test/stamp/%.verilated)
	for unit in $(GATE_UNITS); do \
	  $(MAKE) -C $(GATE)/test/$$unit -f V$$unit.mk -j $(JOBS) >>$(GATE)/test/$$unit.log 2>&1 \
	    || { tail -40 $(GATE)/test/$$unit.log; echo "gate-test: $$unit did not compile"; exit 1; }; \
	done
	timeout $(GATE_TIMEOUT) $(VERILATOR) --cc --exe --build -j $(JOBS) $(GATE_VFLAGS) --top-module qh_top \
	  $(GATE)/test/flat/qh_top.v $(foreach unit,$(GATE_UNITS),$(GATE)/test/$(unit)/$(unit).sv $(abspath $(GATE)/test/$(unit)/lib$(unit).a)) \
	  -f dv/tb/files.f -Mdir $(GATE)/test/obj -o Vqh_top >$(GATE)/test/build.log 2>&1 \
	  || { tail -40 $(GATE)/test/build.log; echo "gate-test: Verilator build failed or ran past $(GATE_TIMEOUT) s"; exit 1; }
	timeout $(GATE_TIMEOUT) $(GATE)/test/obj/Vqh_top --test $(GATE_TEST) --seed $(GATE_SEED) +verilator+rand+reset+2 | tee $(GATE)/test/run.log
	grep -q "^TEST PASSED $(GATE_TEST)" $(GATE)/test/run.log

gate-reset: gate-inputs
	mkdir -p $(GATE)/reset
	iverilog -g2012 -o $(GATE)/reset/tb_qh_gate_reset.vvp -s tb_qh_gate_reset rtl/qh_pkg.sv \
	  $(GATE_NETLIST) $(STDCELL_COMB) $(STDCELL_SEQ) $(STDCELL_DIR)/empty.v $$(cat $(ASAP7_F)) \
	  dv/gate/tb_qh_gate_reset.sv >$(GATE)/reset/build.log 2>&1 || { tail -40 $(GATE)/reset/build.log; exit 1; }
	vvp -n $(GATE)/reset/tb_qh_gate_reset.vvp | tee $(GATE)/reset/run.log
	grep -q "^TEST PASSED gate_reset" $(GATE)/reset/run.log

# the CI run: coverage runs the unit benches and the top-level list, with assertions on.
# The stages draw on one pool of JOBS make slots and start in this order, so that the
# longest chain (top build, then cov_full_scale_16384) starts first. Each verilator build
# compiles on a quarter of the slots, to bound the memory of builds that overlap.
CI_STAGES := test-long coverage formal lint elab mutants-ci model-tests
CI_BUILD_JOBS := $(shell echo $$(( ($(JOBS) + 3) / 4 )))

.PHONY: $(CI_STAGES:%=stage-%)

ci:
	@start=$$(date +%s); status=0; \
	$(MAKE) -k -j$(JOBS) --no-print-directory BUILD_JOBS=$(CI_BUILD_JOBS) $(CI_STAGES:%=stage-%) || status=$$?; \
	echo "STAGE ci $$([ $$status = 0 ] && echo passed || echo failed) $$(( $$(date +%s) - start )) s wall"; \
	exit $$status

# wall and processor time (user+sys) of each stage. times runs in this shell, not in a
# pipe, because only here does it count the processor time of the stage's make.
$(CI_STAGES:%=stage-%): stage-%:
	@mkdir -p $(BUILD)/ci; start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory $* || status=$$?; \
	times >$(BUILD)/ci/$*.times; \
	awk -v stage=$* -v verdict=$$([ $$status = 0 ] && echo passed || echo failed) -v wall=$$(( $$(date +%s) - start )) \
	  'NR == 2 {for (i = 1; i <= 2; i++) {split($$i, part, /[ms]/); cpu += part[1] * 60 + part[2]}} \
	  END {printf "STAGE %s %s %d s wall %.0f s cpu\n", stage, verdict, wall, cpu}' $(BUILD)/ci/$*.times; \
	exit $$status

clean:
	rm -rf $(BUILD)

FORCE:

# coverage: top list and unit benches with line and user coverage, merged
COVER := $(BUILD)/cover
COVER_FLAGS := --coverage-line --coverage-user
COVER_TOP := $(COVER)/top/obj/Vqh_top

.PHONY: coverage coverage-top formal

coverage: coverage-top $(addprefix $(COVER)/unit/,$(addsuffix /coverage.dat,$(UNIT_TESTS)))
	verilator_coverage -write $(COVER)/coverage.dat $(COVER)/top/data/*.dat $(COVER)/unit/*/coverage.dat
	scripts/coverage $(COVER)/coverage.dat dv/coverage/exclusions.txt dv/coverage/cover_waivers.txt
	test "$$(cat $(COVER)/top/status)" = 0

# the top-level list starts once its own binary is built, beside the unit benches
coverage-top: $(COVER_TOP)
	rm -rf $(COVER)/top/data
	mkdir -p $(COVER)/top/data
	QH_COVERAGE_DIR=$(abspath $(COVER)/top/data) MAKE="$(MAKE)" \
	  scripts/run_tests dv/tb/tests.list $(COVER_TOP) $(COVER)/top \
	  && echo 0 >$(COVER)/top/status || echo 1 >$(COVER)/top/status

$(COVER_TOP): override JOBS := $(BUILD_JOBS)
$(COVER)/unit/%/coverage.dat: override JOBS := $(BUILD_JOBS)

$(COVER_TOP): FORCE
	mkdir -p $(COVER)/top
	$(VERILATOR) --cc --exe --build -Wno-fatal $(SIM_FLAGS) $(COVER_FLAGS) -j $(JOBS) -CFLAGS "$(TB_CFLAGS)" \
	  -MAKEFLAGS "$(TB_OPT)" -LDFLAGS "$(TB_LDFLAGS)" \
	  --top-module qh_top -f $(TOP_F) -f $(CHECK_F) -f dv/tb/files.f \
	  dv/coverage/qh_coverage_dump.sv dv/coverage/qh_coverage_dump.cpp \
	  -Mdir $(COVER)/top/obj -o Vqh_top >$(COVER)/top/build.log 2>&1 \
	  || { tail -40 $(COVER)/top/build.log; exit 1; }

$(COVER)/unit/%/coverage.dat: FORCE
	mkdir -p $(COVER)/unit/$*
	$(VERILATOR) --binary --timing -Wno-fatal $(SIM_FLAGS) $(COVER_FLAGS) -j $(JOBS) \
	  -f dv/unit/$*/files.f --top-module tb_qh_$* -Mdir $(COVER)/unit/$*/obj >$(COVER)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(COVER)/unit/$*/build.log; exit 1; }
	rm -f $@
	$(COVER)/unit/$*/obj/Vtb_qh_$* +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$@ \
	  >$(COVER)/unit/$*/run.log
	grep -q "TEST PASSED" $(COVER)/unit/$*/run.log || { tail -20 $(COVER)/unit/$*/run.log; exit 1; }

# formal: small instances under SymbiYosys, one directory per task
# longest first, because make -j starts them in this order
FORMAL_RUNS := dma_export:axi dma_export:progress fifo:ram wstore_bank:prove dma_export:progress_cover \
  fifo:flops blank:cover dma_export:cover wstore_bank:cover fifo:cover blank:prove
FORMAL_TIMEOUT ?= 900

FORMAL_VERDICTS := $(foreach run,$(FORMAL_RUNS),$(COVER)/formal/$(subst :,-,$(run)).verdict)

# each task is its own make job, so that the tasks run side by side under make -j
formal: $(FORMAL_VERDICTS)
	@for verdict in $^; do grep -q "^PASS " $$verdict || exit 1; done

$(FORMAL_VERDICTS): $(COVER)/formal/%.verdict: FORCE
	@mkdir -p $(@D); run=$*; unit=$${run%-*}; task=$${run##*-}; start=$$(date +%s); \
	(cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(COVER))/formal/$* qh_$$unit.sby $$task) \
	  >$(COVER)/formal/$*.log 2>&1 || true; \
	verdict=$$(grep -o 'DONE ([A-Z]*' $(COVER)/formal/$*.log | tail -1 | cut -c7-); \
	echo "$${verdict:-TIMEOUT} $$unit $$task $$(( $$(date +%s) - start )) s" | tee $@
