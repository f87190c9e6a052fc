SYN_BUILD = $(abspath $(BUILD))/syn
SYN_UNITS = dep stride link chase xlat req acc regs
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD)
UNIT_TOP = mpf_$(patsubst mpf_%,%,$(UNIT))

.PHONY: synth synth-unit pnr pnr-unit pnr-check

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
# make pnr lays out the whole block at the reduced sizes, make pnr-unit one unit at full size
PNR_SMALL ?= 1
PNR_WORK = $(SYN_BUILD)/pnr
PNR_CORES ?= 4
PNR_FLOW = $(SYN_FLOW) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

pnr:
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) DESIGN_NAME=mpf_top SMALL=$(PNR_SMALL) finish
	$(MAKE) --no-print-directory pnr-check

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<xlat|acc|regs>"; exit 1; }
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) DESIGN_NAME=$(UNIT_TOP) SMALL=0 finish
	$(MAKE) --no-print-directory pnr-check PNR_TOP=$(UNIT_TOP)

PNR_TOP ?= mpf_top

pnr-check:
	python3 syn/pnr_check.py $(PNR_WORK) $(PNR_TOP)
