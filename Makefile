SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
NPROC ?= $(shell nproc)

SIM_F := rtl/mpf_sim.f
SYN_F := rtl/mpf_syn.f
SVA_F := rtl/mpf_sva.f
MODELS_F := rtl/mpf_asap7_models.f
HDL := $(shell find rtl dv -name '*.v' -o -name '*.sv' | sort)

# compiler cache for every verilator build, kept in the build folder
# the mutant copies inherit these, so their builds share the cache of the main tree
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all lint lint-verilator lint-slang lint-format elab test format synth pnr coverage formal mutants clean

all: lint elab test

include dv/tb.mk
include dv/coverage.mk
include dv/formal.mk
include dv/traces.mk
include dv/unit.mk
include dv/mutants.mk
include dv/gls.mk
include syn/syn.mk

# lint, the three tools side by side
lint:
	@$(MAKE) --no-print-directory -j3 -k -O lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -f $(SIM_F) --top-module mpf_top
	verilator --lint-only -Wall -f $(SYN_F) -f $(MODELS_F) --top-module mpf_top
	verilator --lint-only -Wall -f $(SYN_F) -f $(MODELS_F) +define+MPF_LAYOUT --top-module mpf_top
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -f $(SIM_F) -f $(SVA_F) --top-module mpf_top

lint-slang:
	slang -f $(SIM_F) --top mpf_top
	slang -f $(SYN_F) -f $(MODELS_F) --top mpf_top
	slang -f $(SYN_F) -f $(MODELS_F) -D MPF_LAYOUT --top mpf_top
	slang -f $(SIM_F) -f $(SVA_F) --top mpf_top

lint-format:
	@bad=0; for file in $(HDL); do \
		verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; bad=1; }; \
	done; test $$bad -eq 0

format:
	for file in $(HDL); do verible-verilog-format --inplace $$file; done

# elaboration checks
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)

# tests
# The unit tests start at once. test-top and timing-summary share the testbench and the traces,
# so they start once both are built, and a build that fails there fails again in test-top with its log.
test:
	@mkdir -p $(TB_DIR)
	BUILD=$(BUILD) NPROC=$(NPROC) SUITE_PREBUILD="tb-build traces" dv/run_suite.sh $(UNIT_TESTS) -- test-top timing-summary
