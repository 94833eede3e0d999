# SymbiYosys proofs at small sizes

FORMAL_JOBS    ?= 3
# The slowest proof (home_order) takes about 600 s on an idle machine, since
# the read order table takes the tracker entries as nodes, and ran past 1,200 s
# beside the CI test pool, so the limit leaves room for a loaded or small machine
FORMAL_TIMEOUT ?= 3600

.PHONY: formal
formal:
	python3 scripts/formal.py --build $(BUILD) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)
