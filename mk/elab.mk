# Yosys elaboration checks

.PHONY: elab
elab:
	scripts/elab.sh
