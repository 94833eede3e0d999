# SymbiYosys proofs at small sizes

FORMAL_JOBS    ?= 3
# The slowest proof takes about 130 s on an idle machine and ran past 240 s
# beside the CI test pool, so the limit leaves room for a loaded or small machine
FORMAL_TIMEOUT ?= 1200

.PHONY: formal
formal:
	python3 scripts/formal.py --build $(BUILD) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)
