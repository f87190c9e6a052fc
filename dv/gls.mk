GLS_DIR := $(BUILD)/gls
GLS_SYN_BUILD := $(BUILD)/gls-syn
GLS_NETLIST ?= $(GLS_SYN_BUILD)/syn/results/asap7/mpf_top/base/1_2_yosys.v
# tests whose expectations hold at the reduced sizes, because the model keeps the full sizes
GLS_TESTS ?= one_pc_loop list_walk list_null list_switch same_cycle_raw beta_wrap noncanon_null \
	dropped_producer first_cycle reset_traffic reset_request apb_regs noise
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_COMB_CELLS := $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)
GLS_RESET_CYCLES ?= 16
GLS_CHECK_CYCLES ?= 200

# reduced sizes on both sides, no bound checkers because they reach internals
GLS_VFLAGS = $(filter-out -Mdir $(TB_DIR),$(TB_VFLAGS)) +define+MPF_SMALL

.PHONY: gls-synth gls-rtl gls-test gls-reset gls-netlist-check

# reduced-size netlist in its own build folder, so a full-size run is not overwritten
gls-synth:
	$(MAKE) --no-print-directory synth BUILD=$(GLS_SYN_BUILD) VERILOG_DEFINES="-DMPF_ASAP7 -DMPF_SMALL"

gls-netlist-check:
	@test -f "$(GLS_NETLIST)" || { echo "FAIL gls: no netlist at $(GLS_NETLIST) (run make gls-synth or pass GLS_NETLIST=<path>)"; exit 1; }
	@! grep -q 'fakeregfile\|fakeram' "$(GLS_NETLIST)" \
		|| { echo "FAIL gls: $(GLS_NETLIST) instantiates RAM macros, so it is not a reduced-size netlist"; exit 1; }

# test: testbench and RTL at the reduced sizes
$(GLS_DIR)/rtl/Vtb_top: $(TB_SV) $(TB_SVH) $(TB_C) $(TB_RTL) $(TB_SVA) rtl/mpf_sim.f dv/tb.mk dv/gls.mk
	@mkdir -p $(GLS_DIR)/rtl
	verilator $(GLS_VFLAGS) -Mdir $(GLS_DIR)/rtl -f rtl/mpf_sim.f $(TB_SVA) $(TB_SV) $(abspath $(TB_C)) \
		>$(GLS_DIR)/rtl/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/rtl/build.log; exit 1; }

# every test runs, PASS only with its PASS line and a zero exit status
define gls_run
	@fail=0; for name in $(GLS_TESTS); do \
		$(1)/Vtb_top +TEST=$$name +SEED=$(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
			>$(1)/$$name.log 2>&1 && grep -qx "PASS $$name" $(1)/$$name.log \
			&& echo "PASS $(2) $$name" \
			|| { echo "FAIL $(2) $$name"; grep -E "^(ERROR|%Error)" $(1)/$$name.log | head -n 8; fail=1; }; \
	done; test $$fail -eq 0
endef

gls-rtl: $(GLS_DIR)/rtl/Vtb_top
	$(call gls_run,$(GLS_DIR)/rtl,rtl-small)

# Verilator did not finish elaborating the netlist with one instance per cell, so Yosys first
# expands every cell into the gates of its PDK model. The timing blocks are stripped because
# Yosys cannot parse them, and the UDP guards are defined so that the UDPs are skipped.
GLS_UDP_GUARDS = $(sort $(shell grep -ho '_udp_def_[A-Za-z0-9_]*' $(GLS_COMB_CELLS)))
GLS_FLAT := $(GLS_DIR)/net/mpf_top_flat.v

$(GLS_FLAT): $(GLS_NETLIST) $(GLS_DIR)/net/netlist.txt dv/gls/asap7_dff.v
	@mkdir -p $(GLS_DIR)/net $(GLS_DIR)/cells
	for file in $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_COMB_CELLS)); do \
		sed -e '/^[[:space:]]*specify[[:space:]]*$$/,/^[[:space:]]*endspecify/d' $$file \
			>$(GLS_DIR)/cells/$$(basename $$file); \
	done
	yosys -q -l $(GLS_DIR)/net/flatten.log -p "read_verilog $(GLS_UDP_GUARDS:%=-D%) \
		$(GLS_DIR)/cells/*.v $(GLS_CELL_DIR)/dff.v dv/gls/asap7_dff.v $(GLS_CELL_DIR)/empty.v; \
		read_verilog $(GLS_NETLIST); hierarchy -check -top mpf_top; proc; flatten; opt_clean -purge; \
		write_verilog -noattr $(GLS_FLAT)"

$(GLS_DIR)/net/Vtb_top: $(GLS_FLAT) $(TB_SV) $(TB_SVH) $(TB_C) dv/tb.mk
	verilator $(GLS_VFLAGS) -Mdir $(GLS_DIR)/net $(GLS_FLAT) $(TB_SV) $(abspath $(TB_C)) \
		>$(GLS_DIR)/net/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/net/build.log; exit 1; }

# the flattened netlist is rebuilt when another netlist is named
gls-test: gls-netlist-check
	@mkdir -p $(GLS_DIR)/net
	@echo "$(abspath $(GLS_NETLIST))" | cmp -s - $(GLS_DIR)/net/netlist.txt \
		|| echo "$(abspath $(GLS_NETLIST))" >$(GLS_DIR)/net/netlist.txt
	@$(MAKE) --no-print-directory $(GLS_DIR)/net/Vtb_top
	$(call gls_run,$(GLS_DIR)/net,netlist)

# reset from X in Icarus, with the full cell models
gls-reset: gls-netlist-check
	@mkdir -p $(GLS_DIR)/reset
	iverilog -g2012 -o $(GLS_DIR)/reset/sim -s tb_gls_reset -Irtl \
		-DRESET_CYCLES=$(GLS_RESET_CYCLES) -DCHECK_CYCLES=$(GLS_CHECK_CYCLES) \
		dv/gls/tb_gls_reset.v $(GLS_NETLIST) $(GLS_COMB_CELLS) $(GLS_CELL_DIR)/empty.v \
		>$(GLS_DIR)/reset/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/reset/build.log; exit 1; }
	@vvp -n $(GLS_DIR)/reset/sim >$(GLS_DIR)/reset/run.log 2>&1; status=$$?; \
		grep -E '^(CHECK|FAIL|PASS)' $(GLS_DIR)/reset/run.log; \
		test $$status -eq 0 && grep -qx 'PASS gls_reset' $(GLS_DIR)/reset/run.log \
		|| { echo "FAIL gls_reset (see $(GLS_DIR)/reset/run.log)"; false; }
