SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

REPO_ROOT := $(abspath ..)
WORK ?= $(REPO_ROOT)/build/syn
UNIT ?= bf
PNR_UNITS ?= sched dma bfp mgs blank proj_reduced ingest_reduced \
             regs_control regs_results \
             bf_cmac bf_tree bf_acc bf_scale bf_out \
             acm_ctrl acm_rdport acm_load acm_entry \
             mvu_lane mvu_file_reduced mvu_seq mvu_tri mvu_norm mvu_datapath \
             wstore_bank wstore_stage wstore_host wstore_read wstore_row wstore_ram
STORAGE_TARGET := 3400000

# synth-unit runs a sub-unit or a reduced-size design when PNR_DESIGN names it
SYNTH_DESIGN = $(or $(PNR_DESIGN),qh_$(UNIT))

# yosys-abc writes its scratch files under TMPDIR
export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)

.PHONY: synth synth-unit paths storage pnr pnr-report

synth:
	$(MAKE) synth-unit UNIT=top
	python3 unit_area.py $(WORK)/reports/asap7/qh_top/base/synth_stat.txt | tee $(WORK)/reports/asap7/qh_top/base/unit_area.txt

synth-unit:
	$(ORFS) UNIT=$(UNIT) synth
	$(ORFS) UNIT=$(UNIT) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing
	grep -E "^ +[0-9]+ +[0-9.E+]+ cells$$|Chip area" $(WORK)/reports/asap7/$(SYNTH_DESIGN)/base/synth_stat.txt

# worst setup path into each endpoint pattern of PATH_ENDPOINTS, after synth-unit
paths:
	test -n "$(PATH_ENDPOINTS)"
	PATH_ENDPOINTS="$(PATH_ENDPOINTS)" $(ORFS) UNIT=$(UNIT) run RUN_SCRIPT=$(CURDIR)/paths.tcl RUN_LOG_NAME_STEM=paths
	grep -A6 "^endpoints" $(WORK)/logs/asap7/$(SYNTH_DESIGN)/base/paths.log | grep -E "^endpoints|slack|MET|VIOLATED"

storage:
	mkdir -p $(WORK)/storage
	cd $(REPO_ROOT) && WORK=$(WORK) yosys -q -l $(WORK)/storage/yosys.log -c syn/storage.tcl
	python3 storage.py $(WORK)/storage/qh_top.json $(STORAGE_TARGET) | tee $(WORK)/storage/storage.txt

# layout is a release step and stays out of CI
# a design that stops in the flow gets no signoff report, so the table fails
# it rather than read an older run
pnr:
	for design in $(PNR_UNITS); do \
	  rm -f $(WORK)/reports/asap7/qh_$$design/base/6_signoff.rpt; \
	  $(ORFS) UNIT=$${design%%_*} PNR_DESIGN=qh_$$design finish && \
	  $(ORFS) UNIT=$${design%%_*} PNR_DESIGN=qh_$$design run \
	    RUN_SCRIPT=$(CURDIR)/pnr_signoff.tcl RUN_LOG_NAME_STEM=6_signoff || true; \
	done
	$(MAKE) pnr-report

pnr-report:
	python3 pnr_report.py $(WORK) $(addprefix qh_,$(PNR_UNITS))
