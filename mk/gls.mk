# Gate-level runs, outside CI

GLS_WORK          := $(BUILD)/gls

# Reduced build, reset check only
GLS_NETLIST       ?= $(BUILD)/synth/results/asap7/lpc/reduced/1_2_yosys.v

# Test netlist sizes
GLS_TEST_SIZES    := NUM_HOSTS 2 NUM_MEDIA 2 TRACKER_ENTRIES 128 SF_ENTRIES 4096 \
                     EXTENT_SHIFT 14 MEDIA_EXTENTS 16
GLS_TEST_BUILD    ?= $(BUILD)/gls_synth
GLS_TEST_NETLIST  ?= $(GLS_TEST_BUILD)/synth/results/asap7/lpc/default/1_2_yosys.v
GLS_TEST_PARAMS   := $(foreach pair,$(shell printf '%s=%s\n' $(GLS_TEST_SIZES)),-G$(pair))
# Media address width
GLS_TEST_RESET_PARAMS := -Ptb_gls_reset.AXI_ADDR_W=18

# Checks, mixed units and test
GLS_STEPS         ?= cells ring models capacity reset test_reset mixed test
GLS_UNITS         ?=
GLS_TEST          ?= private_write
GLS_SEED          ?= 2
GLS_TIMEOUT       ?= 14400
GLS_JOBS          ?= 2
GLS_MIXED_RUNS    ?= 2
GLS_VERILATOR_OPT ?=

.PHONY: gls
gls:
	@GLS_WORK=$(GLS_WORK) GLS_NETLIST=$(GLS_NETLIST) GLS_TEST_NETLIST=$(GLS_TEST_NETLIST) \
	  GLS_TEST_PARAMS="$(GLS_TEST_PARAMS)" GLS_TEST_RESET_PARAMS="$(GLS_TEST_RESET_PARAMS)" \
	  GLS_TEST=$(GLS_TEST) GLS_SEED=$(GLS_SEED) GLS_TIMEOUT=$(GLS_TIMEOUT) GLS_JOBS=$(GLS_JOBS) \
	  GLS_MIXED_RUNS=$(GLS_MIXED_RUNS) \
	  GLS_STEPS="$(GLS_STEPS)" GLS_UNITS="$(GLS_UNITS)" GLS_VERILATOR_OPT="$(GLS_VERILATOR_OPT)" \
	  GLS_NETLIST_HINT="make synth SYNTH_BUILD=reduced" \
	  GLS_TEST_NETLIST_HINT='make synth BUILD=$(GLS_TEST_BUILD) LPC_TOP_PARAMS="$(GLS_TEST_SIZES)"' \
	  scripts/gls.sh
