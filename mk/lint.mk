# Lint of the default and minimal builds

.PHONY: lint
lint:
	scripts/lint.sh
