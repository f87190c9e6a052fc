UNIT_TESTS :=

.PHONY: test-unit

test-unit:
	@echo "unit tests: $(UNIT_TESTS)"
