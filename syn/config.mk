# Veldt-TLB on ASAP7, stock OpenROAD flow
export PLATFORM = asap7
export DESIGN_NAME = vt_tlb
export DESIGN_NICKNAME = vt_tlb

export VT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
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

# Layout runs at reduced sizes, because the full design is over the
# 40,000-cell budget of the flow here. make synth uses the full size.
ifeq ($(VT_SIZE),reduced)
export VERILOG_TOP_PARAMS = SETS 64 SP_ENTRIES 8 SLOTS 8 GTLB_ENTRIES 16 NLC_ENTRIES 8 ID_W 2
export DESIGN_NICKNAME = vt_tlb_reduced
endif

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
