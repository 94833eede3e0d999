# Synthesis on the OpenROAD flow, timed at the slow corner before placement.
# SYNTH_TOP picks a unit to synthesize alone, the default is the full build.
# The flow runs a copy of its synth.tcl, written into the work folder, whose
# first hierarchical coarse pass also takes SYNTH_ARGS (see syn/config.mk).

SYNTH_CORES   ?= 4
SYNTH_TOP     ?= lpc_top
SYNTH_WORK    := $(abspath $(BUILD))/synth
SYNTH_VARIANT  = $(if $(filter lpc_top,$(SYNTH_TOP)),default,$(SYNTH_TOP))
SYNTH_SCRIPT_COPY = $(SYNTH_WORK)/synth.tcl
SYNTH_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
                 WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES) LPC_TOP=$(SYNTH_TOP) \
                 FLOW_VARIANT=$(SYNTH_VARIANT) SYNTH_SCRIPT=$(SYNTH_SCRIPT_COPY)
SYNTH_REPORTS  = $(SYNTH_WORK)/reports/asap7/lpc/$(SYNTH_VARIANT)
SYNTH_LOG      = $(SYNTH_WORK)/$(SYNTH_VARIANT)

.PHONY: synth
synth:
	@start=$$SECONDS; \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; \
	fi; \
	mkdir -p $(SYNTH_WORK); \
	sed 's/^\( *synth -run :fine\)$$/\1 {*}$$synth_full_args/' $(FLOW_HOME)/scripts/synth.tcl \
	  >$(SYNTH_SCRIPT_COPY); \
	if ! grep -q '^ *synth -run :fine {\*}\$$synth_full_args$$' $(SYNTH_SCRIPT_COPY); then \
	  echo "synth: the first coarse pass of the flow's synth.tcl was not found"; exit 1; \
	fi; \
	echo "synth: synthesizing $(SYNTH_TOP) in $(SYNTH_WORK), log $(SYNTH_LOG).log"; \
	$(SYNTH_FLOW) clean_synth >/dev/null && \
	$(SYNTH_FLOW) synth >$(SYNTH_LOG).log 2>&1 || { \
	  echo "synth: the flow failed, last lines of $(SYNTH_LOG).log:"; tail -n 20 $(SYNTH_LOG).log; exit 1; }; \
	echo "synth: timing the netlist at the slow corner"; \
	rm -f $(SYNTH_REPORTS)/lpc_timing.rpt*; \
	LPC_TIMING_REPORT=$(SYNTH_REPORTS)/lpc_timing.rpt $(SYNTH_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=lpc_timing >$(SYNTH_LOG).timing.log 2>&1; \
	python3 scripts/synth_report.py $(SYNTH_REPORTS)/lpc_timing.rpt $(SYNTH_REPORTS)/synth_stat.txt; \
	status=$$?; \
	echo "synth: make synth took $$((SECONDS - start)) s"; \
	exit $$status
