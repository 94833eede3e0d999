# Synthesis and timing on ASAP7

SYNTH_CORES   ?= 4

# Unit synthesized alone, or lpc_top
SYNTH_TOP     ?= lpc_top

# Build sizes, default or reduced
SYNTH_BUILD   ?= default

SYNTH_WORK    := $(abspath $(BUILD))/synth
SYNTH_SCRIPT_COPY = $(SYNTH_WORK)/synth.tcl

# Reduced build sizes
PNR_UNITS_FILE = syn/pnr_units
reduced_params = $(shell awk -v name=$(1) '($$1 == "unit" || $$1 == "build") && $$2 == name \
                   { $$1 = $$2 = ""; print; found = 1 } END { if (!found) print "MISSING" }' \
                   $(PNR_UNITS_FILE))

ifeq ($(SYNTH_BUILD),default)
SYNTH_VARIANT  = $(if $(filter lpc_top,$(SYNTH_TOP)),default,$(SYNTH_TOP))
SYNTH_PARAMS   = $(LPC_TOP_PARAMS)
else ifeq ($(SYNTH_BUILD),reduced)
SYNTH_VARIANT  = $(if $(filter lpc_top,$(SYNTH_TOP)),reduced,reduced_$(SYNTH_TOP))
SYNTH_PARAMS   = $(strip $(call reduced_params,$(SYNTH_TOP)))
else
$(error SYNTH_BUILD must be default or reduced)
endif

# Reduced build netlist
SYNTH_REDUCED_NETLIST = $(SYNTH_WORK)/results/asap7/lpc/reduced/1_2_yosys.v

SYNTH_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
                 WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES) LPC_TOP=$(SYNTH_TOP) \
                 LPC_TOP_PARAMS="$(SYNTH_PARAMS)" FLOW_VARIANT=$(SYNTH_VARIANT) \
                 SYNTH_SCRIPT=$(SYNTH_SCRIPT_COPY)

# Copy the flow's synth.tcl with SYNTH_ARGS on its first coarse pass. The
# copy is rewritten only when it changes, because the flow reruns synthesis
# when its script is newer than its results.
define synth_script_copy
	mkdir -p $(dir $(1)); \
	sed 's/^\( *synth -run :fine\)$$/\1 {*}$$synth_full_args/' $(FLOW_HOME)/scripts/synth.tcl \
	  >$(1).new; \
	if ! grep -q '^ *synth -run :fine {\*}\$$synth_full_args$$' $(1).new; then \
	  echo "the first coarse pass of the flow's synth.tcl was not found"; exit 1; \
	fi; \
	cmp -s $(1).new $(1) && rm $(1).new || mv $(1).new $(1)
endef
SYNTH_REPORTS  = $(SYNTH_WORK)/reports/asap7/lpc/$(SYNTH_VARIANT)
SYNTH_LOG      = $(SYNTH_WORK)/$(SYNTH_VARIANT)

.PHONY: synth
synth:
	@start=$$SECONDS; \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; \
	fi; \
	case "$(SYNTH_PARAMS)" in *MISSING*) \
	  echo "synth: $(SYNTH_TOP) has no line in $(PNR_UNITS_FILE)"; exit 1;; esac; \
	$(call synth_script_copy,$(SYNTH_SCRIPT_COPY)); \
	echo "synth: synthesizing $(SYNTH_TOP) ($(SYNTH_BUILD) build) in $(SYNTH_WORK), log $(SYNTH_LOG).log"; \
	$(SYNTH_FLOW) clean_synth >/dev/null && \
	$(SYNTH_FLOW) synth >$(SYNTH_LOG).log 2>&1 || { \
	  echo "synth: the flow failed, last lines of $(SYNTH_LOG).log:"; tail -n 20 $(SYNTH_LOG).log; exit 1; }; \
	echo "synth: timing the netlist at the slow corner"; \
	rm -f $(SYNTH_REPORTS)/lpc_timing.rpt*; \
	status=0; \
	LPC_TIMING_REPORT=$(SYNTH_REPORTS)/lpc_timing.rpt $(SYNTH_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=lpc_timing >$(SYNTH_LOG).timing.log 2>&1 || { \
	  echo "synth: the timing step failed, last lines of $(SYNTH_LOG).timing.log:"; \
	  tail -n 20 $(SYNTH_LOG).timing.log; status=1; }; \
	python3 scripts/synth_report.py $(SYNTH_REPORTS)/lpc_timing.rpt $(SYNTH_REPORTS)/synth_stat.txt || \
	  status=1; \
	echo "synth: make synth took $$((SECONDS - start)) s"; \
	exit $$status
