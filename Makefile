# Lena-PMC make targets

SHELL := bash
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 300

export BUILD

.PHONY: all ci
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# Run lint, test and elab to the end, then the mutants
ci:
	@status=0; \
	for target in lint test elab; do \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory $$target || status=1; \
	  echo "ci: make $$target took $$((SECONDS - start)) s"; \
	done; \
	[ $$status -eq 0 ]
	@start=$$SECONDS; \
	$(MAKE) --no-print-directory mutants; \
	echo "ci: make mutants took $$((SECONDS - start)) s"
