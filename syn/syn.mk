SYN_BUILD = $(abspath $(BUILD))/syn
SYN_UNITS = dep stride link chase xlat req acc regs
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD)
UNIT_TOP = mpf_$(patsubst mpf_%,%,$(UNIT))

.PHONY: synth synth-unit pnr pnr-unit pnr-layout pnr-synth pnr-check

# synthesis, then setup timing of the netlist at the slow corner
define syn_run
	mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) DESIGN_NAME=$(1) synth
	SYN_TOP=$(1) \
	SYN_NETLIST=$(SYN_BUILD)/results/asap7/$(1)/base/1_2_yosys.v \
	SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	SYN_LIBS="$$($(SYN_FLOW) DESIGN_NAME=$(1) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	sta -no_init -no_splash -exit syn/sta.tcl 2>&1 | tee $(SYN_BUILD)/$(1)_timing.txt
endef

synth:
	$(call syn_run,mpf_top)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<$(SYN_UNITS)>"; exit 1; }
	$(call syn_run,$(UNIT_TOP))

# layout
# make pnr lays out every run in turn, make pnr-unit one run, each at its
# size below (PNR_SIZE overrides) and in its own flow variant folder. No run is
# above about 50,000 cells, so mpf_link and mpf_chase are laid out as their
# largest submodules
PNR_WORK = $(SYN_BUILD)/pnr
PNR_CORES ?= 4
PNR_FLOW = $(SYN_FLOW) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_UNITS = acc xlat req stride dep regs link_bank link_ob link_queue link_count chase_walk \
	chase_alloc chase_engine chase_pick chase_report

# clock insertion delay (ps) at the flops of other units that launch and
# capture a unit's ports (syn/constraints.sdc, unit runs). The mpf_acc layout
# has a four-level tree with 155 ps at its flops at the fast corner, where hold
# is checked, and the tree of the whole block is deeper, so 150 ps never
# credits a port with more latency than its launching flop has
PNR_IO_LATENCY ?= 150

# full size below about 50,000 cells, the MPF_LAYOUT sizes of rtl/mpf_defs.vh above
PNR_SIZE_dep = reduced
PNR_SIZE_stride = reduced
PNR_SIZE_link = reduced
PNR_SIZE_chase = reduced
PNR_SIZE_xlat = full
PNR_SIZE_req = reduced
PNR_SIZE_acc = full
PNR_SIZE_regs = full
PNR_SIZE_link_bank = reduced
PNR_SIZE_link_ob = reduced
PNR_SIZE_link_queue = reduced
PNR_SIZE_link_count = full
PNR_SIZE_chase_walk = reduced
PNR_SIZE_chase_alloc = reduced
PNR_SIZE_chase_engine = reduced
PNR_SIZE_chase_pick = reduced
PNR_SIZE_chase_report = reduced
PNR_RUNS = $(SYN_UNITS) $(PNR_UNITS)

pnr_size = $(or $(PNR_SIZE),$(PNR_SIZE_$(1)))
PNR_CHECK_UNIT = $(patsubst mpf_%,%,$(PNR_TOP))

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-layout UNIT=$$unit || status=1; \
	done; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-check PNR_TOP=mpf_$$unit || status=1; \
	done; \
	exit $$status

pnr-unit:
	@test -n "$(filter $(patsubst mpf_%,%,$(UNIT)),$(PNR_RUNS))" || { echo "usage: make pnr-unit UNIT=<$(sort $(PNR_RUNS))> [PNR_SIZE=full|reduced]"; exit 1; }
	$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-check PNR_TOP=$(UNIT_TOP)

PNR_UNIT = $(patsubst mpf_%,%,$(UNIT))
PNR_UNIT_SIZE = $(call pnr_size,$(PNR_UNIT))
PNR_UNIT_FLOW = MPF_IO_LATENCY=$(PNR_IO_LATENCY) $(PNR_FLOW) DESIGN_NAME=$(UNIT_TOP) \
	FLOW_VARIANT=$(PNR_UNIT_SIZE) LAYOUT=$(if $(filter reduced,$(PNR_UNIT_SIZE)),1,0)

pnr-layout:
	@test -n "$(filter full reduced,$(PNR_UNIT_SIZE))" || { echo "pnr: no size for $(UNIT)"; exit 1; }
	mkdir -p $(PNR_WORK)
	$(PNR_UNIT_FLOW) finish

# the synthesis step of a layout alone, for the cell count at the layout size
pnr-synth:
	@test -n "$(filter full reduced,$(PNR_UNIT_SIZE))" || { echo "usage: make pnr-synth UNIT=<$(sort $(PNR_RUNS))> [PNR_SIZE=full|reduced]"; exit 1; }
	mkdir -p $(PNR_WORK)
	$(PNR_UNIT_FLOW) synth
	@stat=$(PNR_WORK)/reports/asap7/$(UNIT_TOP)/$(PNR_UNIT_SIZE)/synth_stat.txt; \
	if grep -q "=== design hierarchy ===" $$stat; then sed -n '/=== design hierarchy ===/,$$p' $$stat; else cat $$stat; fi \
		| grep -E "cells$$|fakeregfile|Chip area"

pnr-check:
	@test -n "$(filter $(PNR_CHECK_UNIT),$(PNR_RUNS))" || { echo "usage: make pnr-check PNR_TOP=mpf_<$(sort $(PNR_RUNS))> [PNR_SIZE=full|reduced]"; exit 1; }
	python3 syn/pnr_check.py $(PNR_WORK) $(PNR_TOP) $(call pnr_size,$(PNR_CHECK_UNIT))
