# SymbiYosys proofs at small sizes

FORMAL_JOBS    ?= 3
FORMAL_TIMEOUT ?= 240

.PHONY: formal
formal:
	python3 scripts/formal.py --build $(BUILD) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)
