# Lena-PMC make targets

SHELL := bash
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900

export BUILD

.PHONY: all ci
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# CI targets with times
ci:
	@JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) scripts/ci.sh
