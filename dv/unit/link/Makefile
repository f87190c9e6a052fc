ROOT  := $(abspath ../../..)
BUILD ?= $(ROOT)/build/link
NPROC ?= $(shell nproc)
RTL   := $(ROOT)/rtl
SRCS  := $(RTL)/mpf_link.v $(RTL)/mpf_link_bank.v $(RTL)/mpf_link_select.v $(RTL)/mpf_link_beta.v $(RTL)/mpf_link_out.v $(RTL)/mpf_link_flip.v $(RTL)/mpf_link_ob.v \
         $(RTL)/mpf_link_queue.v $(RTL)/mpf_link_update.v $(RTL)/mpf_link_direct.v \
         $(RTL)/mpf_link_count.v $(RTL)/mpf_link_add.v $(RTL)/mpf_link_sumeq.v $(RTL)/mpf_ram_1r1w.v $(RTL)/sva/mpf_link_checker.sv

.PHONY: test build clean

test: build
	$(BUILD)/obj/Vmpf_link +verilator+seed+1 +verilator+rand+reset+2

build: $(BUILD)/obj/Vmpf_link

$(BUILD)/obj/Vmpf_link: $(SRCS) tb_link.cpp link_ref.h
	mkdir -p $(BUILD)/obj
	verilator --cc --exe --build -j $(NPROC) --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -I$(RTL) --top-module mpf_link \
	  -CFLAGS "-O1 -std=c++17" -Mdir $(BUILD)/obj $(SRCS) $(abspath tb_link.cpp)

clean:
	rm -rf $(BUILD)
