# Lena-PMC on the OpenROAD flow, ASAP7
# Reduced builds pass their sizes through LPC_TOP_PARAMS, for example
# LPC_TOP_PARAMS="NUM_HOSTS 2 NUM_MEDIA 2 TRACKER_ENTRIES 128 SF_ENTRIES 4096"

LPC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# A unit can be synthesized alone through LPC_TOP, for example lpc_home
LPC_TOP               ?= lpc_top

export PLATFORM        = asap7
export DESIGN_NAME     = $(LPC_TOP)
export DESIGN_NICKNAME = lpc
export FLOW_VARIANT   ?= default

# Sources, the default file list in order
LPC_FILE_LIST       := $(shell grep -vE '^[[:space:]]*(//|$$)' $(LPC_ROOT)/rtl/lpc.f)
export VERILOG_FILES = $(addprefix $(LPC_ROOT)/,$(LPC_FILE_LIST))
export SDC_FILE      = $(LPC_ROOT)/syn/constraints.sdc

# Top-level parameters, empty for the default build
LPC_TOP_PARAMS           ?=
export VERILOG_TOP_PARAMS = $(LPC_TOP_PARAMS)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# The SAT-based sharing pass of Yosys ran past 25 minutes on the default
# build without finishing, so it is skipped
export SYNTH_ARGS        = -noabc -noshare
export ADDER_MAP_FILE   :=

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the wrappers in rtl/common may pick
LPC_MACROS              = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
                          fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS  = $(foreach macro,$(LPC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LPC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
