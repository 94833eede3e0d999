# Synthesis of the default build on the OpenROAD flow, timed at the slow corner

SYNTH_CORES ?= 4
SYNTH_WORK  := $(abspath $(BUILD))/synth
SYNTH_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
               WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)
SYNTH_TIMING = $(SYNTH_WORK)/reports/asap7/lpc/default/lpc_timing.rpt

.PHONY: synth
synth:
	@start=$$SECONDS; \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; \
	fi; \
	echo "synth: synthesizing the default build in $(SYNTH_WORK)"; \
	$(SYNTH_FLOW) clean_synth >/dev/null && \
	$(SYNTH_FLOW) synth >$(SYNTH_WORK).log 2>&1 || { \
	  echo "synth: the flow failed, last lines of $(SYNTH_WORK).log:"; tail -n 20 $(SYNTH_WORK).log; exit 1; }; \
	echo "synth: timing the netlist at the slow corner"; \
	rm -f $(SYNTH_TIMING)*; \
	LPC_TIMING_REPORT=$(SYNTH_TIMING) $(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) \
	  RUN_LOG_NAME_STEM=lpc_timing >$(SYNTH_WORK).timing.log 2>&1 || { \
	  echo "synth: timing failed, last lines of $(SYNTH_WORK).timing.log:"; \
	  tail -n 20 $(SYNTH_WORK).timing.log; exit 1; }; \
	python3 scripts/synth_report.py $(SYNTH_TIMING) $(dir $(SYNTH_TIMING))synth_stat.txt; \
	status=$$?; \
	echo "synth: make synth took $$((SECONDS - start)) s"; \
	exit $$status
