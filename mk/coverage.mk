# Line, branch and cover-point coverage of the CI test runs

.PHONY: coverage
coverage:
	python3 scripts/coverage.py --build $(BUILD)
