MPF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= mpf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources
# every rtl/mpf_*.v is read, so unit files not yet in rtl/mpf_syn.f are found,
# and the models in rtl/asap7 are not, so the macros stay black boxes
export VERILOG_FILES = $(sort $(wildcard $(MPF_ROOT)/rtl/mpf_*.v))
export VERILOG_INCLUDE_DIRS = $(MPF_ROOT)/rtl
# SMALL=1 selects the MPF_SMALL table sizes of rtl/mpf_defs.vh, LAYOUT=1 the
# MPF_LAYOUT sizes of the reduced unit layouts
SMALL ?= 0
LAYOUT ?= 0
export VERILOG_DEFINES = -DMPF_ASAP7 $(if $(filter 1,$(SMALL)),-DMPF_SMALL) \
	$(if $(filter 1,$(LAYOUT)),-DMPF_LAYOUT)
export SDC_FILE = $(MPF_ROOT)/syn/constraints.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ABC maps each module on its own. Flattened, the whole block is one network of about
# 600,000 cells, and the choice computation (&dch) of the speed script does not finish on
# it, nor on mpf_req, where the filter hit feeds the queue push and the waiter table.
export SYNTH_HIERARCHICAL = 1

# the platform adder map builds ripple adders from full-adder cells, so it is
# left empty and abc maps the adders
export ADDER_MAP_FILE =

# register file macros
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# timing repair
# Hold is repaired with 25 ps of margin, because the repair before detailed
# route left small chase and link submodule runs up to 19 ps short of hold at
# the fast corner once routed.
export HOLD_SLACK_MARGIN ?= 25

# detailed route
# a violation report after every iteration, so that a run that stalls shows
# which layers and places hold its violations
export DETAILED_ROUTE_ARGS = -droute_end_iter 64 -verbose 1 -drc_report_iter_step 1

# per-corner slacks and unrouted nets for make pnr-check
export POST_FINAL_REPORT_TCL = $(MPF_ROOT)/syn/pnr_corners.tcl
