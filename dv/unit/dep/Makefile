SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/dep
SEED ?= 1
NPROC ?= $(shell nproc)

RTL_DIR ?= $(ROOT)/rtl
RTL := $(addprefix $(RTL_DIR)/,mpf_pc_hash.v mpf_dep_decode.v mpf_dep_order.v mpf_dep_select.v mpf_dep.v)
SVA := $(RTL_DIR)/sva/mpf_dep_checker.sv
TB := $(ROOT)/dv/unit/dep/tb_dep.sv

.PHONY: run clean

run: $(BUILD)/Vtb_dep
	$(BUILD)/Vtb_dep +verilator+seed+$(SEED) +verilator+rand+reset+2 | tee $(BUILD)/tb_dep.log
	grep -q '^[0-9]* passed, 0 failed' $(BUILD)/tb_dep.log

$(BUILD)/Vtb_dep: $(RTL) $(SVA) $(TB) $(RTL_DIR)/mpf_defs.vh
	mkdir -p $(BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -O2 -Wno-fatal -Wno-WIDTHEXPAND --x-initial unique --x-assign unique \
		-I$(RTL_DIR) $(RTL) $(SVA) $(TB) --top-module tb_dep -Mdir $(BUILD)/obj -o $@ \
		-CFLAGS -O1 -j $(NPROC) >$(BUILD)/build.log 2>&1 || { tail -n 40 $(BUILD)/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
