# System testbench: shootdown agents in front of Veldt-TLB instances, built
# with two nodes and with four

SYS_BUILD := $(BUILD)/sys
SYS4_BUILD := $(BUILD)/sys4
SYS_LIST ?= $(VT_ROOT)/dv/sys/sys.list
SYS4_LIST ?= $(VT_ROOT)/dv/sys/sys4.list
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

SYS_DEPS = $(SYS_SOURCES) $(wildcard $(VT_ROOT)/dv/sys/*.svh) $(wildcard $(VT_ROOT)/rtl/*.v) \
  $(wildcard $(VT_ROOT)/rtl/*.vh) $(SYS_CHECKERS) $(VT_ROOT)/rtl/vt_tlb.f $(VT_ROOT)/rtl/vt_sda.f

# Warnings are lint's job; the testbench build only has to succeed. The
# C++ is compiled in twelve groups whatever the job count, because one group
# of the whole design needs more than 2 GB in the compiler.
SYS_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -CFLAGS -O1 --output-split 20000 --output-split-cfuncs 2000 --output-groups 12 \
  --build-jobs $(SYS_JOBS) --top-module tb_sys \
  +incdir+$(VT_ROOT)/rtl +incdir+$(VT_ROOT)/dv/tb +incdir+$(VT_ROOT)/dv/sys

# build dir, node count
define sys_build
	@mkdir -p $(1)
	VT_ROOT=$(VT_ROOT) $(VERILATOR) $(SYS_FLAGS) -GNODES=$(2) --Mdir $(1) \
	  -f $(VT_ROOT)/rtl/vt_tlb.f -f $(VT_ROOT)/rtl/vt_sda.f $(SYS_CHECKERS) $(SYS_SOURCES) \
	  > $(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; exit 1; }
endef

$(SYS_BUILD)/Vtb_sys: $(SYS_DEPS)
	$(call sys_build,$(SYS_BUILD),2)

$(SYS4_BUILD)/Vtb_sys: $(SYS_DEPS)
	$(call sys_build,$(SYS4_BUILD),4)

.PHONY: test-sys sys-build

sys-build: $(SYS_BUILD)/Vtb_sys $(SYS4_BUILD)/Vtb_sys

# both lists run, and the target fails if either does
test-sys: $(SYS_BUILD)/Vtb_sys $(SYS4_BUILD)/Vtb_sys
	@status=0; log=$(SYS_BUILD)/lists.log; : > $$log; \
	echo "two nodes:"; bash $(VT_ROOT)/dv/sys/run_sys.sh $(SYS_BUILD) two $(SYS_LIST) $(SYS_TESTS) | tee -a $$log; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	echo "four nodes:"; bash $(VT_ROOT)/dv/sys/run_sys.sh $(SYS4_BUILD) four $(SYS4_LIST) $(SYS_TESTS) | tee -a $$log; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	awk '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3 } END { print p " passed, " f " failed" }' $$log; \
	exit $$status
