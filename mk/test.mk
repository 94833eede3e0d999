# Unit and top-level tests

.PHONY: test test-release
test:
	python3 scripts/tests.py run --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# Largest release builds
RELEASE_ELAB_BUILDS := range_max home2048

test-release:
	@status=0; \
	python3 scripts/tests.py run --release --build $(BUILD) --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) || status=1; \
	scripts/elab.sh $(RELEASE_ELAB_BUILDS) || status=1; \
	exit $$status
