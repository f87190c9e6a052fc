ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/regs
SEED ?= 1
NPROC ?= $(shell nproc)

RTL := $(ROOT)/rtl/mpf_acc.v $(ROOT)/rtl/mpf_regs.v
SVA := $(ROOT)/rtl/sva/mpf_acc_checker.sv $(ROOT)/rtl/sva/mpf_regs_checker.sv
TB := tb_regs.sv tb_regs.cpp

.PHONY: run clean

run: $(BUILD)/Vtb_regs
	$(BUILD)/Vtb_regs +verilator+rand+reset+2 +verilator+seed+$(SEED) +defs=$(ROOT)/rtl/mpf_defs.vh

$(BUILD)/Vtb_regs: $(RTL) $(SVA) $(TB) $(ROOT)/rtl/mpf_defs.vh $(ROOT)/sw/mpf_regs.h
	mkdir -p $(BUILD)/obj
	verilator --cc --exe --build -j $(NPROC) --assert --top-module tb_regs \
	  --x-initial unique --x-assign unique \
	  -I$(ROOT)/rtl \
	  -CFLAGS -O1 -CFLAGS -std=c++17 -CFLAGS -I$(ROOT)/sw \
	  --Mdir $(BUILD)/obj -o $(BUILD)/Vtb_regs \
	  $(RTL) $(SVA) $(TB)

clean:
	rm -rf $(BUILD)
