COV_DIR := $(BUILD)/cov
COV_TARGET ?= 90
COV_TIMEOUT ?= 480
COV_EXCLUSIONS := dv/coverage_exclusions.txt

.PHONY: coverage cov-build cov-report

# the testbench of make test carries the coverage counters, so there is no second build
cov-build: $(TB_BIN)

# One test and its data file. A run of make test is reused when its data file is newer than the
# binary and the trace and the run took at most COV_TIMEOUT; otherwise the test runs again here.
# A test that aborts or times out writes no data file.
define cov_run
test=$$0; trace=; \
case $$test in kernel_*) trace=$(TB_TRACES)/$${test#kernel_}.trace;; trace_*) trace=$(TB_TRACES)/$${test#trace_}.trace;; esac; \
dat=$(TB_DIR)/$$test.dat; log=$(TB_DIR)/$$test.log; \
if [ -f $$dat ] && [ $$dat -nt $(TB_BIN) ] && { [ -z "$$trace" ] || [ $$dat -nt $$trace ]; } \
	&& [ "$$(cat $(TB_DIR)/$$test.secs 2>/dev/null || echo $(COV_TIMEOUT)1)" -le $(COV_TIMEOUT) ]; then \
	source=reused; \
else \
	source=run; rm -f $$dat $(TB_DIR)/$$test.secs; \
	timeout $(COV_TIMEOUT) $(TB_BIN) +TEST=$$test +SEED=$(TB_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
		+verilator+coverage+file+$$dat $${trace:++TRACE=$$trace} >$$log 2>&1; \
fi; \
if grep -qx "PASS $$test" $$log; then echo "PASS $$test ($$source)"; else echo "FAIL $$test ($$source)"; fi
endef

# merge and report, also run alone by cov-report
define cov_report
rm -f $(COV_DIR)/merged.dat; \
dats=$$(for test in $(TOP_TESTS); do test -f $(TB_DIR)/$$test.dat && echo $(TB_DIR)/$$test.dat; done); \
test -n "$$dats" || { echo "coverage: no data file written"; exit 1; }; \
verilator_coverage --write $(COV_DIR)/merged.dat $$dats >$(COV_DIR)/merge.log 2>&1 \
	|| { cat $(COV_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
python3 dv/scripts/coverage_report.py --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	--filelist rtl/mpf_sim.f --target $(COV_TARGET) --annotate $(COV_DIR)/missed.txt \
	--expect $(words $(TOP_TESTS)) --found $$(echo $$dats | wc -w)
endef

coverage: $(TB_BIN)
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory traces >$(COV_DIR)/traces.log 2>&1 || echo "traces: not built, see $(COV_DIR)/traces.log"
	@printf '%s\n' $(TOP_TESTS) | xargs -P $(NPROC) -n 1 sh -c '$(cov_run)' >$(COV_DIR)/results.txt 2>&1 || true
	@sort -k2 $(COV_DIR)/results.txt
	@$(cov_report)

cov-report:
	@$(cov_report)
