# Veldt-TLB on ASAP7, stock OpenROAD flow
export PLATFORM = asap7

# VT_UNIT picks the top (the whole block by default, or one unit for layout).
# A unit is laid out at its entry in the size table below unless VT_SIZE=full.
VT_UNIT ?= vt_tlb
VT_SIZE ?= chosen

# layout sizes
VT_PARAMS_vt_gtlb = GTLB_ENTRIES 32
# At 16 and 8 entries the walker's detailed routing ran out of the machine's
# 24 GB, so its caches are small here. vt_nlc (full size) and vt_gtlb (32
# entries) are laid out alone.
VT_PARAMS_vt_ptw = GTLB_ENTRIES 4 NLC_ENTRIES 4

ifneq ($(VT_SIZE),full)
export VERILOG_TOP_PARAMS = $(VT_PARAMS_$(VT_UNIT))
endif

export DESIGN_NAME = $(VT_UNIT)
export DESIGN_NICKNAME = $(VT_UNIT)$(if $(strip $(VERILOG_TOP_PARAMS)),_reduced)

# taken once, because the flow includes more files after this one
ifeq ($(VT_ROOT),)
export VT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export VERILOG_FILES = $(filter-out %/vt_ram_1rw.v,$(sort $(wildcard $(VT_ROOT)/rtl/vt_*.v))) \
                       $(VT_ROOT)/syn/vt_ram_1rw.v
export VERILOG_INCLUDE_DIRS = $(VT_ROOT)/rtl
export SDC_FILE = $(VT_ROOT)/syn/vt_tlb.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The units with many ports for their logic get a larger die, so that their
# pins take at most about a third of the edge slots and can be routed.
VT_UTIL_vt_rsp = 8
VT_UTIL_vt_ctx = 15
VT_UTIL_vt_fnc = 15
VT_UTIL_vt_spa = 20
VT_UTIL_vt_ptw = 18
# The walk caches are flop arrays whose every entry feeds a wide compare, so
# they get more room as well: at 40% and 0.55 their detailed routing was
# still clearing thousands of violations after an hour.
VT_UTIL_vt_nlc = 25
VT_UTIL_vt_gtlb = 25
VT_DENS_vt_nlc = 0.40
VT_DENS_vt_gtlb = 0.40
# vt_sda keeps the defaults, because its 670 pins at NODES 64 take about a
# tenth of the edge slots at 40%.
export CORE_UTILIZATION = $(or $(VT_UTIL_$(VT_UNIT)),40)
export PLACE_DENSITY = $(or $(VT_DENS_$(VT_UNIT)),0.55)

# Hold is repaired with 10 ps to spare, because the repair sees estimated
# wires and the final check sees extracted ones. The main array takes 25,
# because with 10 one input path ended 1.5 ps short at the fast corner after
# extraction.
VT_HOLD_vt_arr = 25
export HOLD_SLACK_MARGIN = $(or $(VT_HOLD_$(VT_UNIT)),10)

ifeq ($(VT_UNIT),vt_arr)
export PRE_CTS_TCL = $(VT_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(VT_ROOT)/syn/hold_buffers.tcl
endif

# slack per corner after the final extraction
export POST_FINAL_REPORT_TCL = $(VT_ROOT)/syn/corner_slack.tcl
