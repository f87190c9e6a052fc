.PHONY: mutants
