# Lint of the builds, the testbenches, the RTL format and the unit list of make pnr

.PHONY: lint
lint:
	scripts/lint.sh
