# Top-level testbench: build and run, one binary per build variant

TOP_BUILD := $(BUILD)/top
TOP_LIST ?= $(VT_ROOT)/dv/tests/top.list
TOP_TESTS ?=
VERILATOR ?= verilator
TOP_JOBS ?= $(shell nproc)

TOP_SOURCES := \
  $(VT_ROOT)/dv/model/vt_model_pkg.sv \
  $(VT_ROOT)/dv/tb/vt_tb_pkg.sv \
  $(VT_ROOT)/dv/tb/vt_test_pkg.sv \
  $(VT_ROOT)/dv/tb/vt_corner_pkg.sv \
  $(VT_ROOT)/dv/model/vt_axi_mem.sv \
  $(VT_ROOT)/dv/tb/vt_l1_model.sv \
  $(VT_ROOT)/dv/tb/vt_core_model.sv \
  $(VT_ROOT)/dv/tb/tb_top.sv

# checkers of the TLB; the shootdown agent's bind to modules outside it
TOP_CHECKERS = $(filter-out $(VT_ROOT)/rtl/sva/vt_sda_%,$(wildcard $(VT_ROOT)/rtl/sva/*.sv))

TOP_DEPS = $(TOP_SOURCES) $(wildcard $(VT_ROOT)/dv/tb/*.svh) $(wildcard $(VT_ROOT)/rtl/*.v) \
  $(wildcard $(VT_ROOT)/rtl/*.vh) $(TOP_CHECKERS) $(VT_ROOT)/rtl/vt_tlb.f \
  $(VT_ROOT)/dv/coverage/rtl_only.vlt $(VT_ROOT)/dv/coverage/vt_cov_reset.sv $(VT_ROOT)/dv/top.mk

# Every top-level build carries the line and branch counters of the RTL, so
# that make coverage reads the data of the test runs and no test runs twice.
# Without -fno-split Verilator moves the counter of a straight-line
# combinational block into a block of its own that only runs at time zero,
# and vt_cov_reset.sv would then clear its only count.
TOP_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -CFLAGS -O1 --output-split 20000 --output-split-cfuncs 2000 \
  --coverage-line --coverage-user -fno-split \
  --build-jobs $(TOP_JOBS) --top-module tb_top +incdir+rtl +incdir+dv/tb

# Verilator runs in the tree with relative names, so the generated code does
# not depend on where the tree is. The default build is the one that mutant
# copies rebuild, and there every .cpp file is compiled alone and DFG is off,
# because DFG numbers its temporaries across the whole model and a one-line
# change would then touch the model's header and every file with it. A copy
# so recompiles through ccache mostly the few files its line changes. The
# other builds keep Verilator's grouping and DFG, which build and run faster.
TOP_INPUTS = dv/coverage/rtl_only.vlt -f rtl/vt_tlb.f \
  $(patsubst $(VT_ROOT)/%,%,$(TOP_CHECKERS) $(TOP_SOURCES)) \
  dv/coverage/vt_cov_reset.sv

# variant name, then its -G settings and build options
TOP_VARIANTS := base d0 h0 d0h0
TOP_G_base := --output-groups 0 -fno-dfg
TOP_G_d0 := -GDEDUP=0
TOP_G_h0 := -GHYP=0
TOP_G_d0h0 := -GDEDUP=0 -GHYP=0

define top_variant
$(TOP_BUILD)/$(1)/Vtb_top: $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)/$(1)
	cd $(VT_ROOT) && VT_ROOT=. $(VERILATOR) $(TOP_FLAGS) $(TOP_G_$(1)) --Mdir $(abspath $(TOP_BUILD)/$(1)) \
	  $(TOP_INPUTS) > $(abspath $(TOP_BUILD)/$(1))/build.log 2>&1 || { tail -n 40 $(TOP_BUILD)/$(1)/build.log; exit 1; }
endef
$(foreach v,$(TOP_VARIANTS),$(eval $(call top_variant,$(v))))

.PHONY: test-top test-top-d0 test-top-h0 test-top-d0h0 test-top-variants top-build dedup-compare

top-build: $(foreach v,$(TOP_VARIANTS),$(TOP_BUILD)/$(v)/Vtb_top)

# default build, full list
test-top: $(TOP_BUILD)/base/Vtb_top
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(TOP_BUILD) base $(TOP_LIST) $(TOP_TESTS)

test-top-d0: $(TOP_BUILD)/d0/Vtb_top
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(TOP_BUILD) d0 $(TOP_LIST) $(TOP_TESTS)

test-top-h0: $(TOP_BUILD)/h0/Vtb_top
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(TOP_BUILD) h0 $(TOP_LIST) $(TOP_TESTS)

test-top-d0h0: $(TOP_BUILD)/d0h0/Vtb_top
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(TOP_BUILD) d0h0 $(TOP_LIST) $(TOP_TESTS)

# the three reduced builds in one run, with one closing line
test-top-variants: $(TOP_BUILD)/d0/Vtb_top $(TOP_BUILD)/h0/Vtb_top $(TOP_BUILD)/d0h0/Vtb_top
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(TOP_BUILD) d0,h0,d0h0 $(TOP_LIST) $(TOP_TESTS)

# walk counts of the dedup workload in the default and DEDUP=0 builds
dedup-compare: $(TOP_BUILD)/base/Vtb_top $(TOP_BUILD)/d0/Vtb_top
	@bash $(VT_ROOT)/dv/tests/dedup_compare.sh $(TOP_BUILD)
