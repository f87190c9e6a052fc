UNIT_TESTS := test-unit-xlat test-unit-regs test-unit-stride test-unit-chase test-unit-dep test-unit-link test-unit-ob test-unit-req

.PHONY: test-unit $(UNIT_TESTS)

test-unit:
	BUILD=$(BUILD) dv/run_suite.sh $(UNIT_TESTS)

test-unit-xlat:
	BUILD=$(abspath $(BUILD)) dv/unit/xlat/run.sh

test-unit-regs:
	$(MAKE) --no-print-directory -C dv/unit/regs BUILD=$(abspath $(BUILD))/regs

test-unit-stride:
	$(MAKE) --no-print-directory -C dv/unit/stride BUILD=$(abspath $(BUILD))/stride

test-unit-chase:
	BUILD=$(abspath $(BUILD)) dv/unit/chase/run.sh

test-unit-req:
	BUILD=$(abspath $(BUILD)) dv/unit/req/run.sh

test-unit-dep:
	$(MAKE) --no-print-directory -C dv/unit/dep BUILD=$(abspath $(BUILD))/dep

test-unit-link:
	$(MAKE) --no-print-directory -C dv/unit/link BUILD=$(abspath $(BUILD))/link

test-unit-ob:
	BUILD=$(abspath $(BUILD)) dv/unit/ob/run.sh
