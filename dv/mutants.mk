MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_SEED := 20261220

.PHONY: mutants mutants-draw

# every row of the table runs against its named test, a waived row is skipped
mutants:
	dv/mutants/run.sh $(MUTANT_TABLE)

mutants-draw:
	python3 dv/mutants/draw.py --seed $(MUTANT_SEED) --count $(MUTANT_COUNT) --table $(MUTANT_TABLE) \
		$(foreach unit,$(MUTANT_UNIT_TESTS),--test $(unit)) $(MUTANT_FILES)
