SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/stride
SEED ?= 1
NPROC ?= $(shell nproc)

RTL := $(addprefix $(ROOT)/rtl/,mpf_stride_diff.v mpf_stride_read.v mpf_stride_match.v \
	mpf_stride_update.v mpf_stride_cand.v mpf_stride.v)
SVA := $(ROOT)/rtl/sva/mpf_stride_checker.sv
TB := $(ROOT)/dv/unit/stride/tb_stride.sv

.PHONY: run clean

run: $(BUILD)/Vtb_stride
	$(BUILD)/Vtb_stride +verilator+seed+$(SEED) +verilator+rand+reset+2 | tee $(BUILD)/tb_stride.log
	grep -q '^[0-9]* passed, 0 failed' $(BUILD)/tb_stride.log

$(BUILD)/Vtb_stride: $(RTL) $(SVA) $(TB) $(ROOT)/rtl/mpf_defs.vh
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -O2 -Wno-fatal --x-initial unique --x-assign unique \
		-I$(ROOT)/rtl $(RTL) $(SVA) $(TB) --top-module tb_stride -Mdir $(BUILD)/obj -o $@ \
		-CFLAGS -O1 -j $(NPROC) >$(BUILD)/build.log 2>&1 || { tail -n 40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
