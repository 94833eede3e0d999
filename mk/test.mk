# Unit and top-level tests, built and run in parallel

.PHONY: test
test:
	python3 scripts/tests.py run --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
