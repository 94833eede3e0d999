# Yosys elaboration checks of the default and minimal builds

.PHONY: elab
elab:
	scripts/elab.sh
