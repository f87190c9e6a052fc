COV_DIR := $(BUILD)/cov
COV_BIN := $(COV_DIR)/Vtb_top
COV_TARGET ?= 90
COV_TIMEOUT ?= 480
COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_VFLAGS := $(filter-out -Mdir $(TB_DIR),$(TB_VFLAGS)) -Mdir $(COV_DIR) --coverage-line --coverage-user

.PHONY: coverage cov-build cov-report

cov-build: $(COV_BIN)

$(COV_BIN): $(TB_SV) $(TB_SVH) $(TB_C) $(TB_RTL) $(TB_SVA) rtl/mpf_sim.f dv/tb.mk dv/coverage.mk
	@mkdir -p $(COV_DIR)
	verilator $(COV_VFLAGS) -f rtl/mpf_sim.f $(TB_SVA) $(TB_SV) $(abspath $(TB_C)) >$(COV_DIR)/build.log 2>&1 \
		|| { tail -n 40 $(COV_DIR)/build.log; exit 1; }

# one test with its own data file; a test that aborts or times out writes none
define cov_run
test=$$0; trace=; \
case $$test in kernel_*) trace=+TRACE=$(TB_TRACES)/$${test#kernel_}.trace;; trace_*) trace=+TRACE=$(TB_TRACES)/$${test#trace_}.trace;; esac; \
rm -f $(COV_DIR)/$$test.dat; \
timeout $(COV_TIMEOUT) $(COV_BIN) +TEST=$$test +SEED=$(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	+verilator+coverage+file+$(COV_DIR)/$$test.dat $$trace >$(COV_DIR)/$$test.log 2>&1; \
if grep -qx "PASS $$test" $(COV_DIR)/$$test.log; then echo "PASS $$test"; else echo "FAIL $$test"; fi
endef

# merge and report, also run alone by cov-report
define cov_report
rm -f $(COV_DIR)/merged.dat; \
dats=$$(for test in $(TOP_TESTS); do test -f $(COV_DIR)/$$test.dat && echo $(COV_DIR)/$$test.dat; done); \
test -n "$$dats" || { echo "coverage: no data file written"; exit 1; }; \
verilator_coverage --write $(COV_DIR)/merged.dat $$dats >$(COV_DIR)/merge.log 2>&1 \
	|| { cat $(COV_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
python3 dv/scripts/coverage_report.py --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	--filelist rtl/mpf_sim.f --target $(COV_TARGET) --annotate $(COV_DIR)/missed.txt \
	--expect $(words $(TOP_TESTS)) --found $$(echo $$dats | wc -w)
endef

coverage: $(COV_BIN)
	@$(MAKE) --no-print-directory traces >$(COV_DIR)/traces.log 2>&1 || echo "traces: not built, see $(COV_DIR)/traces.log"
	@printf '%s\n' $(TOP_TESTS) | xargs -P $(NPROC) -n 1 sh -c '$(cov_run)' >$(COV_DIR)/results.txt 2>&1 || true
	@sort -k2 $(COV_DIR)/results.txt
	@$(cov_report)

cov-report:
	@$(cov_report)
