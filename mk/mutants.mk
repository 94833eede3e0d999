# Mutant runs

MUTANT_TIMEOUT ?= 300

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --build $(BUILD) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)
