# Yosys elaboration checks of the builds that CI tests

.PHONY: elab
elab:
	scripts/elab.sh
