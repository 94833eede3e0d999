# Unit and top-level tests

.PHONY: test test-release
test:
	python3 scripts/tests.py run --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# Tests of the release builds, whose elaboration runs in make elab
test-release:
	python3 scripts/tests.py run --release --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
