# Reference model self-test

VT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(VT_ROOT)/build
VMODEL_DIR := $(VT_ROOT)/dv/model
VMODEL_BUILD := $(BUILD)/model
VMODEL_SOURCES := $(VMODEL_DIR)/vt_model_pkg.sv $(VMODEL_DIR)/vt_axi_mem.sv
VMODEL_SELFTEST := $(VMODEL_DIR)/selftest/vt_model_selftest.sv

.PHONY: test-model

$(VMODEL_BUILD)/Vvt_model_selftest: $(VMODEL_SOURCES) $(VMODEL_SELFTEST) $(VT_ROOT)/rtl/vt_defs.vh
	verilator --binary --timing --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique \
	  -I$(VT_ROOT)/rtl --top-module vt_model_selftest \
	  --Mdir $(VMODEL_BUILD) -o Vvt_model_selftest \
	  $(VMODEL_SOURCES) $(VMODEL_SELFTEST)

test-model: $(VMODEL_BUILD)/Vvt_model_selftest
	$(VMODEL_BUILD)/Vvt_model_selftest +verilator+rand+reset+2
