FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_SEED ?= 11

# name, sby file, task, depth (0 for an unbounded proof), the longest first so that the parallel
# runs end together
FORMAL_PROOFS := req_filter_full_width:req_filter:full_width:6 req_read_safety:req_read:safety:0 \
	link_queue:link_queue:-:0 chase_entry:chase_entry:entry:8 req_read_progress:req_read:progress:8 \
	req_filter_narrow_line:req_filter:narrow_line:140 xlat_queue_direct:xlat_queue:direct:0 \
	xlat_queue_notice:xlat_queue:notice:0 chase_life:chase_entry:life:0 chase_engine:chase_engine:-:0

FORMAL_SVA_BIN := $(FORMAL_DIR)/sva/Vprops_tb
FORMAL_SVA_SRC := rtl/mpf_link_queue.v rtl/mpf_xlat_queue.v rtl/mpf_req_filter.v rtl/mpf_req.v \
	rtl/mpf_ram_1r1w.v rtl/mpf_chase_pick.v rtl/mpf_chase_event.v rtl/mpf_chase_engine.v rtl/mpf_chase_alloc.v \
	rtl/mpf_chase_walk.v rtl/mpf_chase_report.v rtl/mpf_chase.v \
	dv/formal/link_queue_shadow.sv dv/formal/xlat_queue_shadow.sv dv/formal/req_read_shadow.sv \
	dv/formal/chase_entry_shadow.sv dv/formal/chase_life_shadow.sv \
	dv/formal/chase_engine_shadow.sv \
	dv/formal/link_queue_props.sv dv/formal/xlat_queue_props.sv dv/formal/req_filter_props.sv \
	dv/formal/req_read_props.sv dv/formal/chase_entry_props.sv \
	dv/formal/chase_life_props.sv dv/formal/chase_engine_props.sv \
	dv/formal/props_tb.sv

.PHONY: formal formal-proofs formal-sva

formal-proofs:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(NPROC) -n 1 dv/formal/run.sh $(abspath $(FORMAL_DIR)) $(FORMAL_TIMEOUT) \
		>$(FORMAL_DIR)/proofs.txt 2>&1 || true
	@sort -k2 $(FORMAL_DIR)/proofs.txt

$(FORMAL_SVA_BIN): $(FORMAL_SVA_SRC) rtl/mpf_defs.vh dv/formal.mk
	@mkdir -p $(FORMAL_DIR)/sva
	verilator --binary --timing --assert -j $(NPROC) -Wno-fatal -Wno-lint -Wno-style -Irtl --top-module props_tb \
		-Mdir $(FORMAL_DIR)/sva -o Vprops_tb $(FORMAL_SVA_SRC) >$(FORMAL_DIR)/sva/build.log 2>&1 \
		|| { tail -n 40 $(FORMAL_DIR)/sva/build.log; exit 1; }

# the same properties as concurrent assertions, on a random run
formal-sva: $(FORMAL_SVA_BIN)
	@$(FORMAL_SVA_BIN) +SEED=$(FORMAL_SEED) >$(FORMAL_DIR)/sva/run.log 2>&1 && grep -qx "PASS props" $(FORMAL_DIR)/sva/run.log \
		&& echo "PASS sva_props (seed $(FORMAL_SEED))" \
		|| { echo "FAIL sva_props (seed $(FORMAL_SEED))"; grep -E "^(activity|FAIL)|Error" $(FORMAL_DIR)/sva/run.log | head -n 8; false; }

formal:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-proofs >$(FORMAL_DIR)/results.txt 2>&1 || true
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory formal-sva >>$(FORMAL_DIR)/results.txt 2>&1 || true
	@cat $(FORMAL_DIR)/results.txt
	@pass=$$(grep -c '^PASS ' $(FORMAL_DIR)/results.txt); \
		fail=$$(( $(words $(FORMAL_PROOFS)) + 1 - pass )); \
		echo "$$pass passed, $$fail failed"; test $$fail -eq 0
