# Deliberate RTL faults of the units listed in dv/mutants/ci_units

MUTANT_TIMEOUT ?= 300

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --build $(BUILD) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT)
