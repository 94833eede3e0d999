# Unit layouts of the reduced build

# Flow threads and cell limit
PNR_CORES     ?= 3
PNR_MAX_CELLS ?= 40000
PNR_WORK      := $(abspath $(BUILD))/pnr
PNR_SCRIPT_COPY = $(PNR_WORK)/synth.tcl

# Unit list
PNR_UNIT_LIST   = $(shell awk '$$1 == "unit" { print $$2 }' $(PNR_UNITS_FILE))
UNIT          ?=

PNR_RESULTS     = $(PNR_WORK)/results/asap7/lpc

# Sub-unit macros
pnr_blocks = $(strip $(shell awk -v name=$(1) '$$1 == "blocks" && $$2 == name \
               { $$1 = $$2 = ""; print }' $(PNR_UNITS_FILE)))

# Flow of one unit
pnr_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
           WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) LPC_TOP=$(1) \
           LPC_TOP_PARAMS="$(strip $(call reduced_params,$(1)))" FLOW_VARIANT=$(1) \
           LPC_BLOCKS="$(call pnr_blocks,$(1))" LPC_BLOCK_DIR=$(PNR_RESULTS) \
           SYNTH_SCRIPT=$(PNR_SCRIPT_COPY)

# Write sub-unit abstracts
define pnr_abstracts
	for block in $(call pnr_blocks,$(1)); do \
	  if [ ! -f $(PNR_RESULTS)/$$block/6_final.odb ]; then \
	    echo "pnr: $(1) places $$block, which is not laid out yet"; exit 1; fi; \
	  echo "pnr: writing the abstract of $$block for $(1)"; \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	    WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) LPC_TOP=$$block FLOW_VARIANT=$$block \
	    SYNTH_SCRIPT=$(PNR_SCRIPT_COPY) generate_abstract >>$(PNR_WORK)/$(1).log 2>&1 && \
	  [ -f $(PNR_RESULTS)/$$block/$$block.lef ] || { \
	    echo "pnr: the abstract of $$block failed, see $(PNR_WORK)/$(1).log"; exit 1; }; \
	done
endef

# Lay out one unit, stopping after synthesis if it is too large for the
# machine. The lock keeps a second layout from starting in the same build.
define pnr_unit
	echo "pnr: laying out $(1), log $(PNR_WORK)/$(1).log"; \
	case "$(call reduced_params,$(1))" in *MISSING*) \
	  echo "pnr: $(1) has no unit line in $(PNR_UNITS_FILE)"; exit 1;; esac; \
	unit_start=$$SECONDS; \
	: >$(PNR_WORK)/$(1).log; \
	$(call pnr_abstracts,$(1)); \
	$(call pnr_flow,$(1)) synth >>$(PNR_WORK)/$(1).log 2>&1 || { \
	  echo "pnr: synthesis of $(1) failed, last lines of $(PNR_WORK)/$(1).log:"; \
	  tail -n 20 $(PNR_WORK)/$(1).log; exit 1; }; \
	cells=$$(awk '$$NF == "cells" && $$1 ~ /^[0-9]+$$/ { print $$1; exit }' \
	  $(PNR_WORK)/reports/asap7/lpc/$(1)/synth_stat.txt); \
	if [ -z "$$cells" ]; then echo "pnr: no cell count for $(1) in synth_stat.txt"; exit 1; fi; \
	echo "pnr: $(1) has $$cells cells after synthesis"; \
	if [ "$$cells" -gt $(PNR_MAX_CELLS) ]; then \
	  echo "pnr: $(1) is above $(PNR_MAX_CELLS) cells and must be laid out as sub-units"; exit 1; fi; \
	$(call pnr_flow,$(1)) finish >>$(PNR_WORK)/$(1).log 2>&1 || { \
	  echo "pnr: the flow failed on $(1), last lines of $(PNR_WORK)/$(1).log:"; \
	  tail -n 20 $(PNR_WORK)/$(1).log; exit 1; }; \
	rm -f $(PNR_WORK)/reports/asap7/lpc/$(1)/lpc_pnr.rpt; \
	LPC_PNR_REPORT=$(PNR_WORK)/reports/asap7/lpc/$(1)/lpc_pnr.rpt $(call pnr_flow,$(1)) run \
	  RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=lpc_pnr >>$(PNR_WORK)/$(1).log 2>&1 || { \
	  echo "pnr: the report step failed on $(1), see $(PNR_WORK)/$(1).log"; exit 1; }; \
	echo "pnr: $(1) took $$((SECONDS - unit_start)) s"
endef

.PHONY: pnr
pnr:
	@start=$$SECONDS; \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; \
	fi; \
	python3 scripts/pnr_units_check.py || exit 1; \
	mkdir -p $(PNR_WORK); \
	exec 9>$(PNR_WORK)/lock; \
	if ! flock -n 9; then echo "pnr: another layout is running in $(PNR_WORK)"; exit 1; fi; \
	$(call synth_script_copy,$(PNR_SCRIPT_COPY)); \
	status=0; \
	$(if $(UNIT),( $(call pnr_unit,$(UNIT)) ) || status=1;, \
	  $(foreach unit,$(PNR_UNIT_LIST),( $(call pnr_unit,$(unit)) ) || status=1;)) \
	python3 scripts/pnr_report.py $(PNR_WORK) $(if $(UNIT),$(UNIT),--all) || status=1; \
	echo "pnr: make pnr took $$((SECONDS - start)) s"; \
	exit $$status
