UNIT_TESTS := test-unit-xlat test-unit-regs test-unit-stride test-unit-chase test-unit-dep test-unit-link test-unit-ob test-unit-req

UNIT_RUN := dv/unit/run_unit.sh

UNIT_XLAT_FILES := rtl/mpf_xlat_queue.v rtl/mpf_xlat_utlb.v rtl/mpf_xlat_missq.v rtl/mpf_xlat_arb.v \
	rtl/mpf_xlat_check.v rtl/mpf_xlat.v rtl/sva/mpf_xlat_checker.sv dv/unit/xlat/tb_xlat.sv
UNIT_REQ_FILES := rtl/mpf_req_filter.v rtl/mpf_req.v rtl/sva/mpf_req_checker.sv dv/unit/req/tb_req.sv
UNIT_CHASE_FILES := rtl/mpf_chase.v rtl/mpf_ram_1r1w.v rtl/mpf_chase_pick.v rtl/mpf_chase_engine.v \
	rtl/mpf_chase_event.v rtl/mpf_chase_alloc.v rtl/mpf_chase_walk.v rtl/mpf_chase_report.v \
	rtl/mpf_req.v rtl/mpf_req_filter.v rtl/sva/mpf_chase_checker.sv rtl/sva/mpf_req_checker.sv \
	dv/unit/chase/tb_chase.sv
UNIT_OB_FILES := rtl/mpf_link_ob.v rtl/sva/mpf_link_ob_checker.sv dv/unit/ob/tb_ob.sv

.PHONY: test-unit $(UNIT_TESTS) $(UNIT_TESTS:test-unit-%=build-unit-%)

test-unit:
	BUILD=$(BUILD) dv/run_suite.sh $(UNIT_TESTS)

# req and xlat take SEED from the command line or the environment
test-unit-xlat:
	BUILD=$(abspath $(BUILD)) $(UNIT_RUN) xlat $${SEED:-1} $(UNIT_XLAT_FILES)

test-unit-regs:
	$(MAKE) --no-print-directory -C dv/unit/regs BUILD=$(abspath $(BUILD))/regs

test-unit-stride:
	$(MAKE) --no-print-directory -C dv/unit/stride BUILD=$(abspath $(BUILD))/stride

test-unit-chase:
	BUILD=$(abspath $(BUILD)) $(UNIT_RUN) chase 7 $(UNIT_CHASE_FILES)

test-unit-req:
	BUILD=$(abspath $(BUILD)) $(UNIT_RUN) req $${SEED:-1} $(UNIT_REQ_FILES)

test-unit-dep:
	$(MAKE) --no-print-directory -C dv/unit/dep BUILD=$(abspath $(BUILD))/dep

test-unit-link:
	$(MAKE) --no-print-directory -C dv/unit/link BUILD=$(abspath $(BUILD))/link

test-unit-ob:
	BUILD=$(abspath $(BUILD)) $(UNIT_RUN) ob 11 $(UNIT_OB_FILES)

# the build of each unit test alone, so that make mutants can tell a build failure from a kill
build-unit-xlat build-unit-chase build-unit-req build-unit-ob: build-unit-%:
	UNIT_BUILD_ONLY=1 $(MAKE) --no-print-directory test-unit-$*

build-unit-regs build-unit-stride build-unit-dep:
	$(MAKE) --no-print-directory -C dv/unit/$(@:build-unit-%=%) BUILD=$(abspath $(BUILD))/$(@:build-unit-%=%) \
		$(abspath $(BUILD))/$(@:build-unit-%=%)/Vtb_$(@:build-unit-%=%)

build-unit-link:
	$(MAKE) --no-print-directory -C dv/unit/link BUILD=$(abspath $(BUILD))/link build
