# Lena-PMC on the OpenROAD flow, ASAP7

LPC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Unit synthesized alone
LPC_TOP               ?= lpc_top

export PLATFORM        = asap7
export DESIGN_NAME     = $(LPC_TOP)
export DESIGN_NICKNAME = lpc
export FLOW_VARIANT   ?= default

# Sources in file list order
LPC_FILE_LIST       := $(shell grep -vE '^[[:space:]]*(//|$$)' $(LPC_ROOT)/rtl/lpc.f)
export VERILOG_FILES = $(addprefix $(LPC_ROOT)/,$(LPC_FILE_LIST))
export SDC_FILE      = $(LPC_ROOT)/syn/constraints.sdc

# Top-level parameters, empty for the default build
# A reduced build passes its sizes here, for example
# LPC_TOP_PARAMS="NUM_HOSTS 2 NUM_MEDIA 2 TRACKER_ENTRIES 128 SF_ENTRIES 4096".
LPC_TOP_PARAMS           ?=
export VERILOG_TOP_PARAMS = $(LPC_TOP_PARAMS)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# Slang names every instance as a module of its own unless its instance
# cache is on, so the cache is turned on to let the eight homes, the four
# host ports and the crossbar rows and columns each elaborate to one module
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false
# Rename the modules that slang names after their first instance back to
# their source names, which SYNTH_KEEP_MODULES and the area table use
export SYNTH_CANONICALIZE_TCL = $(LPC_ROOT)/syn/canonicalize.tcl
# The SAT-based sharing pass of Yosys ran past 25 minutes on the default
# build without finishing, so it is skipped (-noshare). The quick abc of
# synth's fine pass is skipped, because abc maps once at the end with the
# clock period (-noabc). The flow's hierarchical branch leaves SYNTH_ARGS off its first
# coarse pass, so make synth runs a copy of the flow's synth.tcl that
# passes them to that pass too.
export SYNTH_ARGS        = -noabc -noshare
# Leave adders to abc rather than the platform's adder map, which the
# flow's ASAP7 setup names but the clock period does not need
export ADDER_MAP_FILE   :=

# Keep the hierarchy, so each distinct module is synthesized once and the
# eight homes share one netlist. The listed units stay as modules for the
# area table and every other module is flattened into its parent, which a
# minimum keep size above any unit's size (in NAND2 equivalents) enforces.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
LPC_KEEP_HOME   = lpc_home lpc_firewall lpc_home_arb lpc_home_quota lpc_home_rbuf_quota \
                  lpc_home_level lpc_snoop_filter lpc_bi_engine lpc_tracker lpc_home_pipe \
                  lpc_media_dispatch lpc_data_buf lpc_home_rsp \
                  lpc_tracker_cam lpc_tracker_rsp lpc_tracker_count lpc_tracker_events \
                  lpc_media_queues lpc_media_side lpc_media_read \
                  lpc_media_write lpc_media_records
LPC_KEEP_HOST   = lpc_host_port lpc_tag_table lpc_addr_decode lpc_qos_regulator
LPC_KEEP_XBAR   = lpc_req_xbar lpc_rsp_xbar lpc_req_xbar_row lpc_rsp_xbar_column
LPC_KEEP_COMMON = lpc_reset_sync
LPC_KEEP_CONFIG = lpc_config lpc_regs lpc_regs_dec lpc_regs_qos lpc_regs_ras \
                  lpc_mailbox lpc_capacity lpc_sanitize lpc_scrub lpc_ras
# A unit synthesized alone keeps the units below it. The lists name modules
# of the default features, and Yosys stops on a listed module that a build
# leaves out.
# A module with two parameter sets in one build (the tracker banks) keeps
# one module per set, numbered by syn/canonicalize.tcl, which cannot be
# named in SYNTH_KEEP_MODULES
ifneq ($(filter $(LPC_TOP),lpc_top lpc_home),)
export LPC_KEEP_VARIANTS = lpc_tracker_bank
endif
ifeq ($(LPC_TOP),lpc_top)
export SYNTH_KEEP_MODULES = $(LPC_KEEP_HOME) $(LPC_KEEP_HOST) $(LPC_KEEP_XBAR) \
                            $(LPC_KEEP_CONFIG) $(LPC_KEEP_COMMON)
else ifeq ($(LPC_TOP),lpc_home)
export SYNTH_KEEP_MODULES = $(LPC_KEEP_HOME)
else ifeq ($(LPC_TOP),lpc_config)
export SYNTH_KEEP_MODULES = $(LPC_KEEP_CONFIG)
else
export SYNTH_KEEP_MODULES = $(LPC_TOP)
endif

# Corners, slow for setup and fast for hold
# Every step of the flow times both corners, so that placement, CTS and
# routing repair setup at the slow corner and hold at the fast one. Each
# corner also reads the liberty files of the RAM macros, which the platform
# lists of each corner leave out.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(LPC_MACRO_LIBS) $(call lpc_block_libs,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(LPC_MACRO_LIBS) $(call lpc_block_libs,BC)

# Macros the wrappers use
LPC_MACROS              = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
                          fakeram7_256x32 fakeram7_2048x39
LPC_MACRO_LIBS          = $(foreach macro,$(LPC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Laid-out units placed as macros in a parent unit
# make pnr names them in LPC_BLOCKS and their layouts in LPC_BLOCK_DIR. Each
# one is read from the abstract (LEF and a liberty file per corner) of its
# own layout, and synthesis leaves it as a black box. Their liberty files
# stay out of ADDITIONAL_LIBS, because Yosys then checks the parameters of
# the instance against the liberty cell, which has none.
LPC_BLOCKS             ?=
LPC_BLOCK_DIR          ?=
lpc_block_libs          = $(foreach block,$(LPC_BLOCKS),$(LPC_BLOCK_DIR)/$(block)/$(block)_$(1).lib)
export ADDITIONAL_LEFS  = $(foreach macro,$(LPC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
                          $(foreach block,$(LPC_BLOCKS),$(LPC_BLOCK_DIR)/$(block)/$(block).lef)
export ADDITIONAL_LIBS  = $(LPC_MACRO_LIBS)
export SYNTH_BLACKBOXES = $(LPC_BLOCKS)
export ADDITIONAL_GDS   = $(foreach block,$(LPC_BLOCKS),$(LPC_BLOCK_DIR)/$(block)/6_final.gds)
# The fakeram and fakeregfile macros have a LEF and a liberty file but no
# GDS, so the final merge leaves their cells empty
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
# A core at 40% utilization leaves room for the buffers and hold cells that
# the repair steps add. syn/pnr_floorplan.tcl lowers the utilization of a
# unit whose ports need more core edge than its cells give.
export CORE_UTILIZATION ?= 40
# The RAM macros of lpc_data_buf have all their pins on one edge in M4, and
# global routing ran out of M4 to M6 tracks beside them where the flow's
# macro placer put them. That unit places them by hand in two columns along
# the sides of a tall core (syn/pnr_data_buf_macros.tcl), and its hold
# repair may use the platform's hold buffers (syn/pnr_hold_buffers.tcl).
ifeq ($(LPC_TOP),lpc_data_buf)
export CORE_UTILIZATION     = 26
export CORE_ASPECT_RATIO    = 4.7
export MACRO_PLACEMENT_TCL  = $(LPC_ROOT)/syn/pnr_data_buf_macros.tcl
export PRE_CTS_TCL          = $(LPC_ROOT)/syn/pnr_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LPC_ROOT)/syn/pnr_hold_buffers.tcl
endif
# The tag table's 4,096 flops with three decoders and a 4,096-way read
# multiplexer left over 4,000 router violations after three detail routing
# passes at 40% utilization. At 30% the first pass still left 17,489, most
# of them M2 end-of-line keep-outs between abutted cells, while global
# routing used 17% of the tracks. Its cells are therefore spread out with
# padding and a lower placement density.
ifeq ($(LPC_TOP),lpc_tag_table)
export CORE_UTILIZATION                   = 30
export PLACE_DENSITY                      = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
export PLACE_DENSITY    ?= 0.60
export PRE_FLOORPLAN_TCL = $(LPC_ROOT)/syn/pnr_floorplan.tcl
export LPC_PIN_TRACKS    = 3
export LPC_MIN_CORE_SIDE = 10
# Keep 2 um around every macro for the power straps and the pin escapes
export MACRO_PLACE_HALO  = 2 2

# Timing repair
# CTS and global routing repair hold on estimated parasitics, and the final
# figure comes from extracted ones, so hold is repaired to 10 ps above zero
# to keep the extracted hold slack at the fast corner from going negative.
export HOLD_SLACK_MARGIN = 10
