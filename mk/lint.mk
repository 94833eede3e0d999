# Lint and format checks

.PHONY: lint
lint:
	scripts/lint.sh
