# System testbench: two shootdown agents in front of two Veldt-TLB instances

SYS_BUILD := $(BUILD)/sys
SYS_LIST ?= $(VT_ROOT)/dv/sys/sys.list
SYS_TESTS ?=
SYS_JOBS ?= 2

SYS_SOURCES := \
  $(VT_ROOT)/dv/model/vt_model_pkg.sv \
  $(VT_ROOT)/dv/tb/vt_tb_pkg.sv \
  $(VT_ROOT)/dv/sys/vt_sys_pkg.sv \
  $(VT_ROOT)/dv/model/vt_axi_mem.sv \
  $(VT_ROOT)/dv/tb/vt_l1_model.sv \
  $(VT_ROOT)/dv/sys/vt_sys_hart.sv \
  $(VT_ROOT)/dv/sys/vt_sys_flush.sv \
  $(VT_ROOT)/dv/sys/vt_sys_drain.sv \
  $(VT_ROOT)/dv/sys/vt_sys_fabric.sv \
  $(VT_ROOT)/dv/sys/tb_sys.sv

# every checker of both blocks
SYS_CHECKERS = $(wildcard $(VT_ROOT)/rtl/sva/*.sv)

SYS_DEPS = $(SYS_SOURCES) $(VT_ROOT)/dv/sys/vt_sys_tests.svh $(wildcard $(VT_ROOT)/rtl/*.v) \
  $(wildcard $(VT_ROOT)/rtl/*.vh) $(SYS_CHECKERS) $(VT_ROOT)/rtl/vt_tlb.f $(VT_ROOT)/rtl/vt_sda.f

# Warnings are lint's job; the testbench build only has to succeed.
SYS_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -CFLAGS -O1 --output-split 20000 --output-split-cfuncs 2000 \
  --build-jobs $(SYS_JOBS) --top-module tb_sys \
  +incdir+$(VT_ROOT)/rtl +incdir+$(VT_ROOT)/dv/tb +incdir+$(VT_ROOT)/dv/sys

$(SYS_BUILD)/Vtb_sys: $(SYS_DEPS)
	@mkdir -p $(SYS_BUILD)
	VT_ROOT=$(VT_ROOT) $(VERILATOR) $(SYS_FLAGS) --Mdir $(SYS_BUILD) \
	  -f $(VT_ROOT)/rtl/vt_tlb.f -f $(VT_ROOT)/rtl/vt_sda.f $(SYS_CHECKERS) $(SYS_SOURCES) \
	  > $(SYS_BUILD)/build.log 2>&1 || { tail -n 40 $(SYS_BUILD)/build.log; exit 1; }

.PHONY: test-sys sys-build

sys-build: $(SYS_BUILD)/Vtb_sys

test-sys: $(SYS_BUILD)/Vtb_sys
	@bash $(VT_ROOT)/dv/sys/run_sys.sh $(SYS_BUILD) $(SYS_LIST) $(SYS_TESTS)
