BUILD ?= build
NPROC ?= $(shell nproc)

TB_DIR := $(BUILD)/tb
TB_BIN := $(TB_DIR)/Vtb_top
TB_SV := dv/tb/tb_pkg.sv dv/tb/tb_top.sv
TB_SVH := $(wildcard dv/tb/*.svh)
TB_C := dv/model/mpf_env.c dv/model/mpf_model.c dv/model/mpf_unlimited.c dv/model/mpf_ob_shadow.c \
	dv/model/mpf_acc.c dv/model/mpf_floors.c
TB_SVA ?= $(wildcard rtl/sva/*.sv)
TB_RTL := $(shell grep -v '^+' rtl/mpf_sim.f) rtl/mpf_defs.vh
TB_SEED ?= 7
TB_TRACES := $(BUILD)/traces

TOP_DIRECTED := same_cycle_raw four_lane_chain beta_wrap page_cross noncanon_null dropped_producer \
	one_pc_loop one_bank_loop switch_traffic reset_traffic first_cycle priv_perm backpressure \
	switch_inflight chase_timeout list_walk list_cyclic list_null noise latency apb_regs \
	four_loads withdraw reset_request stride_table stride_reset stride_switch
TOP_KERNELS := kernel_spmv kernel_list kernel_tree kernel_hash kernel_isort kernel_stride \
	kernel_spmv8 kernel_spmv8_rows kernel_colscan
TOP_SYNTHETIC := trace_rand_values trace_null_lists trace_cyclic_lists trace_noncanonical \
	trace_index_wrap trace_supervisor
TOP_CHASE := list_switch stride_change list_payload runahead_stride_line runahead_shared_line \
	runahead_split_line
TOP_TESTS := $(TOP_DIRECTED) $(TOP_CHASE) $(TOP_KERNELS) $(TOP_SYNTHETIC)
TOP_TIMING := $(patsubst kernel_%,timing_%,$(TOP_KERNELS)) $(patsubst trace_%,timing_%,$(TOP_SYNTHETIC))
TOP_DROP := drop_pf_l1 drop_addr drop_xlat_wait drop_link_queue drop_ob_expire drop_flip \
	drop_chase_full drop_chase_evt drop_ort_wait drop_vbuf_full drop_stride_train drop_cand_queue \
	drop_cross drop_stale drop_chase_cycle drop_chase_offwalk drop_chase_lifetime drop_queue_stride \
	switch_burst ob_supersede ob_switch_loss self_obs_tag_miss stride_short beta_out_of_range \
	ob_stamp_select
TOP_TESTS += $(TOP_DROP)
TOP_CTX := switch_head switch_walk switch_answers acc_many_links reset_walk_reserved \
	reset_read_reserved
TOP_TESTS += $(TOP_CTX)

# failing tests listed in doc/known_issues.rst, run and reported but kept out of the verdict
TOP_KNOWN_FAIL :=
TIMING_KNOWN_FAIL := timing_spmv8

TB_VFLAGS := --binary --timing --assert -j $(NPROC) --x-initial unique --x-assign unique \
	--timescale 1ns/1ps --output-split 8000 --output-split-cfuncs 1000 -Wno-fatal -Wno-lint -Wno-style --top-module tb_top -Mdir $(TB_DIR) -o Vtb_top \
	-Irtl -Idv/tb -CFLAGS "-I$(abspath dv/model)"

# one build serves the tests and the coverage report, so every test writes its data file
TB_COV_FLAGS := --coverage-line --coverage-user

.PHONY: test-top tb-build timing-summary $(TOP_TESTS:%=test-top-%) $(TOP_TIMING:timing_%=test-timing-%)

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SV) $(TB_SVH) $(TB_C) $(TB_RTL) $(TB_SVA) rtl/mpf_sim.f dv/tb.mk
	@mkdir -p $(TB_DIR)
	verilator $(TB_VFLAGS) $(TB_COV_FLAGS) -f rtl/mpf_sim.f $(TB_SVA) $(TB_SV) $(abspath $(TB_C)) >$(TB_DIR)/build.log 2>&1 \
		|| { tail -n 40 $(TB_DIR)/build.log; exit 1; }

# one test: PASS only with its PASS line and a zero exit status
# the data file and the run time are kept for make coverage, which reuses a run of the same binary
define tb_run
rm -f $(TB_DIR)/$(1).dat $(TB_DIR)/$(1).secs; start=$$(date +%s); \
$(TB_BIN) +TEST=$(1) +SEED=$(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	+verilator+coverage+file+$(TB_DIR)/$(1).dat \
	$(if $(filter trace_% kernel_% timing_%,$(1)),+TRACE=$(TB_TRACES)/$(patsubst timing_%,%,$(patsubst kernel_%,%,$(patsubst trace_%,%,$(1)))).trace) \
	>$(TB_DIR)/$(1).log 2>&1; status=$$?; echo $$(( $$(date +%s) - start )) >$(TB_DIR)/$(1).secs; \
	test $$status -eq 0 && grep -qx "PASS $(1)" $(TB_DIR)/$(1).log \
	&& echo "PASS $(1)" || { echo "FAIL $(1)"; grep -E "^(ERROR|%Error|MEASURE)" $(TB_DIR)/$(1).log | head -n 8; false; }
endef

$(TOP_TESTS:%=test-top-%): test-top-%: $(TB_BIN)
	@$(call tb_run,$*)

# verdict over a results file: every test passes but those listed as known failures
define tb_verdict
pass=$$(grep -c '^PASS ' $(1)); \
	known=0; for name in $(3); do \
		grep -qx "PASS $$name" $(1) || { echo "XFAIL $$name (doc/known_issues.rst)"; known=$$((known + 1)); }; \
	done; \
	fail=$$(( $(words $(2)) - pass - known )); \
	echo "known failures kept out of the verdict: $$known"; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

# kernel and synthetic traces come from the trace targets; a missing trace fails its test
test-top: $(TB_BIN)
	@$(MAKE) --no-print-directory traces >$(TB_DIR)/traces.log 2>&1 || echo "traces: not built, see $(TB_DIR)/traces.log"
	@rm -f $(TB_DIR)/results.txt
	@printf '%s\n' $(TOP_TESTS) | xargs -P $(NPROC) -I{} $(MAKE) --no-print-directory -s test-top-{} \
		>>$(TB_DIR)/results.txt 2>&1 || true
	@grep -E '^(PASS|FAIL) ' $(TB_DIR)/results.txt | sort -k2 >$(TB_DIR)/summary.txt
	@cat $(TB_DIR)/summary.txt
	@grep -h '^MEASURE' $(TOP_TESTS:%=$(TB_DIR)/%.log) 2>/dev/null || true
	@$(call tb_verdict,$(TB_DIR)/summary.txt,$(TOP_TESTS),$(TOP_KNOWN_FAIL))

# memory-timing replay of one trace, with its MEASURE line
$(TOP_TIMING:timing_%=test-timing-%): test-timing-%: $(TB_BIN)
	@( $(call tb_run,timing_$*) ); status=$$?; grep -h '^MEASURE timing' $(TB_DIR)/timing_$*.log; exit $$status

timing-summary: $(TB_BIN)
	@$(MAKE) --no-print-directory traces >$(TB_DIR)/timing-traces.log 2>&1 || echo "traces: not built, see $(TB_DIR)/timing-traces.log"
	@rm -f $(TB_DIR)/timing.txt
	@printf '%s\n' $(TOP_TIMING:timing_%=%) | xargs -P $(NPROC) -I{} $(MAKE) --no-print-directory -s test-timing-{} \
		>>$(TB_DIR)/timing.txt 2>&1 || true
	@grep -E '^(PASS|FAIL) ' $(TB_DIR)/timing.txt | sort -k2
	@grep -h '^MEASURE timing' $(TOP_TIMING:%=$(TB_DIR)/%.log) 2>/dev/null || true
	@$(call tb_verdict,$(TB_DIR)/timing.txt,$(TOP_TIMING),$(TIMING_KNOWN_FAIL))
