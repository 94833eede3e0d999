# Coverage of the CI tests

.PHONY: coverage
coverage:
	python3 scripts/coverage.py --build $(BUILD)
