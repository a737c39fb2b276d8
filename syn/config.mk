# OpenROAD flow configuration of wf_home and of each unit alone (DESIGN_NAME), one variant per run
# (WF_VARIANT = sf or md). syn/synth.mk builds wf_home from the units' own netlists.
# The flow ignores VARIANT on a unit that has no such parameter.
# WF_CONFIG = small takes the small configuration's file list from rtl/cfg/ and adds _small to the
# nickname, so its results sit beside those of the full size.
WF_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
WF_VARIANT ?= sf
export WF_CONFIG ?= full

WF_FLIST_full   = rtl/wf_$(WF_VARIANT).f
WF_FLIST_small  = rtl/cfg/wf_$(WF_VARIANT)_small.f
WF_SUFFIX_full  =
WF_SUFFIX_small = _small

export DESIGN_NAME       ?= wf_home
export DESIGN_NICKNAME    = $(DESIGN_NAME)_$(WF_VARIANT)$(WF_SUFFIX_$(WF_CONFIG))
export PLATFORM           = asap7
export VERILOG_FILES     := $(addprefix $(WF_ROOT)/,$(shell grep -v -e '^[[:space:]]*\#' -e '^[[:space:]]*//' -e '^[[:space:]]*$$' $(WF_ROOT)/$(WF_FLIST_$(WF_CONFIG))))

# wf_home sets the register block's number of error sources, so a run of wf_regs alone reads
# that value from wf_home to match the slice's ports
WF_NUM_ERR_SRC := $(shell sed -n 's/^ *localparam int unsigned NUM_ERR_SRC = \([0-9]*\);.*/\1/p' \
                    $(WF_ROOT)/rtl/wf_home.sv)
ifeq ($(WF_NUM_ERR_SRC),)
$(error no NUM_ERR_SRC localparam found in rtl/wf_home.sv)
endif
WF_TOP_PARAMS_wf_regs     = NUM_ERR_SRC $(WF_NUM_ERR_SRC)
export VERILOG_TOP_PARAMS = VARIANT wf_pkg::VAR_$(shell echo $(WF_VARIANT) | tr a-z A-Z) \
                            $(WF_TOP_PARAMS_$(DESIGN_NAME))

export SDC_FILE           = $(WF_ROOT)/syn/wf_home.sdc

export SYNTH_HDL_FRONTEND = slang
export ADDER_MAP_FILE    :=

# We turn FSM extraction off because it enumerates every input of a state register and stalls for many
# minutes on the 64-way slot pick in the memory read tracker.
export SYNTH_ARGS         = -noabc -nofsm

# The pending-write table keeps its lines in flops, because every lookup, read and write
# compares all entries at once. At 128 entries its line array (5,376 bits) passes the flow's
# 4,096-bit limit for register arrays, which is meant to catch RAMs left out of the macros.
export SYNTH_MEMORY_MAX_BITS = 8192
export SYNTH_HIERARCHICAL = 0

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
# The data buffer's 20 register-file macros split the rows so finely at 35% that detailed
# placement finds no legal site for some clock buffers after clock-tree synthesis
WF_UTILIZATION_wf_data_buf = 25
export CORE_UTILIZATION ?= $(or $(WF_UTILIZATION_$(DESIGN_NAME)),35)
export PLACE_DENSITY    ?= 0.45

# Hold is repaired on estimated parasitics, and the extracted ones after routing can take a few
# ps back, so we repair hold to 2 ps above zero. At 5 ps the repair ran into the flow's buffer
# limit, because about a thousand register paths of wf_fab_egress sit within 5 ps of zero with
# the 50 ps clock uncertainty.
export HOLD_SLACK_MARGIN ?= 2

# A 2 ps margin still left wf_fab_egress paths short at BC after extraction, so the routed
# design is extracted, hold is repaired once more on those parasitics, and the detailed router
# runs again, up to WF_ROUTE_HOLD_PASSES times while a hold check stays negative. Each pass
# reroutes the whole unit and costs about as much as the first routing. In wf_evict each reroute
# took back about the margin on the output evc_dir_free, and three passes at 2 ps ended 0.9 ps
# short at BC, so that unit repairs to 5 ps on up to four passes.
WF_ROUTE_HOLD_MARGIN_wf_evict = 5
WF_ROUTE_HOLD_PASSES_wf_evict = 4
export WF_ROUTE_HOLD_MARGIN  ?= $(or $(WF_ROUTE_HOLD_MARGIN_$(DESIGN_NAME)),$(HOLD_SLACK_MARGIN))
export WF_ROUTE_HOLD_PASSES  ?= $(or $(WF_ROUTE_HOLD_PASSES_$(DESIGN_NAME)),3)
export POST_DETAIL_ROUTE_TCL  = $(WF_ROOT)/syn/route_hold.tcl
