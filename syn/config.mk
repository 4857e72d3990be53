export PLATFORM = asap7

UNIT ?= top
export DESIGN_NAME = qh_$(UNIT)
export DESIGN_NICKNAME = $(DESIGN_NAME)

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# unit file lists without the bound checkers
SOURCES := $(filter-out %_checker.sv %_bind.sv,$(shell cat $(REPO_ROOT)/rtl/$(DESIGN_NAME).f))
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(SOURCES))
export VERILOG_DEFINES = -D QH_ASAP7
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# a unit's interface ports become flat ports named interface.signal
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# memory macros
MACROS = fakeram7_256x256 fakeram_256x128 fakeram7_128x64 fakeram7_256x32 \
         fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the triangle order table is a 160x64 constant ROM and maps to logic, and the
# Q and Z vector files (4,608 bits each) are flops by design
export SYNTH_MEMORY_MAX_BITS = 10240

# the full top keeps each unit as a module, so that ABC maps one unit at a
# time. Sub-units are flattened into their unit as in the unit runs, because
# keeping them saved little time and cost setup slack across their boundaries.
TOP_UNITS = ingest blank bf wstore acm sched bfp mvu mgs proj dma regs
ifeq ($(UNIT),top)
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = $(foreach unit,$(TOP_UNITS),qh_$(unit)$$qh_top.u_$(unit))
export SYNTH_MINIMUM_KEEP_SIZE = 2000000
endif

# the platform adder map is left out, so yosys keeps its own adder architecture
export ADDER_MAP_FILE :=

# floorplan and layout
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# layout
# make pnr names the module laid out in PNR_DESIGN, and a sub-unit of a large
# unit is read from the file list of its unit
ifdef PNR_DESIGN
export DESIGN_NAME = $(PNR_DESIGN)
endif

# A unit over 40,000 cells that has no useful split is laid out at a reduced
# size, as a design of its own name (design:module:parameter=value), so that
# its results do not replace those of the full unit.
REDUCED_SIZE = qh_proj_reduced:qh_proj:Beams=4 \
               qh_ingest_reduced:qh_ingest:Channels=32 \
               qh_mvu_file_reduced:qh_mvu_file:HasVFile=0
REDUCED_FIELDS = $(subst :, ,$(filter $(PNR_DESIGN):%,$(REDUCED_SIZE)))
ifneq ($(REDUCED_FIELDS),)
export DESIGN_NAME = $(word 2,$(REDUCED_FIELDS))
export DESIGN_NICKNAME = $(PNR_DESIGN)
export VERILOG_TOP_PARAMS = $(subst =, ,$(word 3,$(REDUCED_FIELDS)))
endif

# A design with more ports than its die edge takes at 40% utilization (two
# tracks apart on M4 and M5, about 39 pins per um of core side) gets a larger
# die through a lower utilization. Its cells are placed as densely as in the
# other designs, so only the wires to the ports grow.
PIN_LIMITED = qh_wstore_read=3 qh_wstore_row=15 qh_wstore_host=15 \
              qh_wstore_stage=30 qh_acm_rdport=18 qh_proj_reduced=36
PIN_LIMITED_UTILIZATION = $(patsubst $(DESIGN_NICKNAME)=%,%,$(filter $(DESIGN_NICKNAME)=%,$(PIN_LIMITED)))
ifneq ($(PIN_LIMITED_UTILIZATION),)
export CORE_UTILIZATION = $(PIN_LIMITED_UTILIZATION)
endif

# The detailed router's memory grows with the die, and these designs place
# their pins one track apart on M4 and M5 instead of two. That doubles the
# pin slots of an edge and halves the die side, and their utilization above
# is raised to match. Each was stopped by the out-of-memory killer in
# detailed routing with two-track pins:
#   qh_wstore_row, 10.6 GB at 3%, now 7,686 ports in 7,976 slots at 15%
#   qh_wstore_host, 12.4 GB at 4%, now 7,833 ports in 8,148 slots at 15%
#   qh_wstore_stage, 14.4 GB at 8%, now 6,541 ports at 30%, where its cells set the die
PIN_SPACING = qh_wstore_row=1 qh_wstore_host=1 qh_wstore_stage=1
PIN_SPACING_TRACKS = $(patsubst $(DESIGN_NICKNAME)=%,%,$(filter $(DESIGN_NICKNAME)=%,$(PIN_SPACING)))
ifneq ($(PIN_SPACING_TRACKS),)
export PLACE_PINS_ARGS = -min_distance $(PIN_SPACING_TRACKS) -min_distance_in_tracks
endif

# qh_wstore_ram connects nearly every one of its 17,440 ports straight to a
# data pin of its 31 macros, and a macro has all of its pins on its left side.
# On the square 40% die the ports filled the whole edge, so most port nets had
# to cross the die to reach their macros, and detailed placement found no
# site for one of the buffers that the timing repair put on them. The macros are placed in
# two rows along the long edges of a 850 x 200 um die instead
# (syn/wstore_ram_macros.tcl), with a channel at the pin side of each macro,
# so the ports of a macro lie on the edge beside it.
# The data ports fill the long edges, and the pin placer can then put an
# arbitration port such as wproj.q_req on a short edge, 380 um from the
# arbitration logic. The arbitration ports are therefore kept on the bottom
# edge below the middle of the quiescent RAM (syn/wstore_ram_pins.tcl).
ifeq ($(DESIGN_NAME),qh_wstore_ram)
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 850 200
export CORE_AREA = 1.026 1.08 848.934 198.72
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/wstore_ram_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(REPO_ROOT)/syn/wstore_ram_pins.tcl
endif

# A design whose hold repair met hold after global routing but missed it by
# a few ps on the routed parasitics is repaired with a hold margin (in ps).
# The flow repairs hold only on the global-route estimate. In qh_mgs the
# routed parasitics took up to 17 ps off it, so its margin is 25 ps. qh_ingest_reduced
# missed by 6.9 ps with no margin, on a flop to the write data of a capture
# macro whose clock arrives 28 ps late, so its margin is 20 ps. qh_bfp missed
# hold at BC by 0.7 ps with no margin, so its margin is 20 ps too. The other
# designs repair to zero slack.
HOLD_MARGIN = qh_mgs=25 qh_ingest_reduced=20 qh_bfp=20
HOLD_MARGIN_PS = $(patsubst $(DESIGN_NICKNAME)=%,%,$(filter $(DESIGN_NICKNAME)=%,$(HOLD_MARGIN)))
ifneq ($(HOLD_MARGIN_PS),)
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_PS)
endif

# hold repair after clock tree synthesis and after global routing
export PRE_CTS_TCL = $(REPO_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/pnr_hold.tcl
