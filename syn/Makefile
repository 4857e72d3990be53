SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

REPO_ROOT := $(abspath ..)
WORK ?= $(REPO_ROOT)/build/syn
UNIT ?= bf
PNR_UNITS ?= sched regs dma bfp
STORAGE_TARGET := 3400000

# yosys-abc writes its scratch files under TMPDIR
export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)

.PHONY: synth synth-unit storage pnr

synth:
	$(MAKE) synth-unit UNIT=top
	python3 unit_area.py $(WORK)/reports/asap7/qh_top/base/synth_stat.txt | tee $(WORK)/reports/asap7/qh_top/base/unit_area.txt

synth-unit:
	$(ORFS) UNIT=$(UNIT) synth
	$(ORFS) UNIT=$(UNIT) run RUN_SCRIPT=$(CURDIR)/timing.tcl RUN_LOG_NAME_STEM=timing
	grep -E "^ +[0-9]+ +[0-9.E+]+ cells$$|Chip area" $(WORK)/reports/asap7/qh_$(UNIT)/base/synth_stat.txt

storage:
	mkdir -p $(WORK)/storage
	cd $(REPO_ROOT) && WORK=$(WORK) yosys -q -l $(WORK)/storage/yosys.log -c syn/storage.tcl
	python3 storage.py $(WORK)/storage/qh_top.json $(STORAGE_TARGET) | tee $(WORK)/storage/storage.txt

# layout is a release step and stays out of CI
pnr:
	for unit in $(PNR_UNITS); do \
	  $(ORFS) UNIT=$$unit finish; \
	done
