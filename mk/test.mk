# Unit and top-level tests, built and run in parallel

.PHONY: test test-release
test:
	python3 scripts/tests.py run --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# Range builds that run before every release, outside CI
test-release:
	python3 scripts/tests.py run --release --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
