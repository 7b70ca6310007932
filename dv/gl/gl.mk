# Gate-level runs of the synthesized netlist (not in CI)

GL_WORK := $(abspath $(BUILD))/gl
GL_NETLIST ?= $(SYN_WORK)/results/asap7/vt_tlb/base/1_2_yosys.v
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(sort $(wildcard $(GL_CELL_DIR)/*RVT*.v)) $(GL_CELL_DIR)/empty.v
GL_MODELS := $(VT_ROOT)/dv/gl/vt_fakeram.v
GL_TEST ?= smoke
GL_SEED ?= 1
GL_MAXCYCLES ?= 200000
GL_JOBS ?= 3
IVERILOG ?= iverilog
VVP ?= vvp

# The netlist has its parameters folded in, so the testbench's DEDUP and HYP
# overrides find no parameter (PINNOTFOUND). The bound checkers are left out,
# because the internals they bind to are gone.
GL_FLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -Wno-SPECIFYIGN \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -CFLAGS -O1 --output-split 20000 --output-split-cfuncs 2000 \
  --build-jobs $(GL_JOBS) --top-module tb_top \
  +incdir+$(VT_ROOT)/rtl +incdir+$(VT_ROOT)/dv/tb

.PHONY: gl-check-flow gl-test gl-reset

gl-check-flow:
	@test -n "$(FLOW_HOME)" -a -d "$(GL_CELL_DIR)" || { echo "gl: FLOW_HOME does not point at the OpenROAD flow scripts" >&2; exit 1; }

# Reuse the netlist of make synth unless the RTL is newer.
$(GL_NETLIST): $(wildcard $(VT_ROOT)/rtl/*.v) $(wildcard $(VT_ROOT)/rtl/*.vh) \
  $(VT_ROOT)/syn/vt_ram_1rw.v $(VT_ROOT)/syn/config.mk
	$(MAKE) synth
	@test -f $@ && touch $@

$(GL_WORK)/top/Vtb_top: $(GL_NETLIST) $(GL_MODELS) $(TOP_SOURCES) $(wildcard $(VT_ROOT)/dv/tb/*.svh) | gl-check-flow
	@mkdir -p $(GL_WORK)/top
	@start=$$(date +%s); \
	VT_ROOT=$(VT_ROOT) $(VERILATOR) $(GL_FLAGS) --Mdir $(GL_WORK)/top \
	  $(GL_CELLS) $(GL_MODELS) $(GL_NETLIST) $(TOP_SOURCES) \
	  > $(GL_WORK)/top/build.log 2>&1 || { tail -n 40 $(GL_WORK)/top/build.log; exit 1; }; \
	echo "gl-test: Verilator build $$(( $$(date +%s) - start )) s"

gl-test: $(GL_WORK)/top/Vtb_top
	@log=$(GL_WORK)/$(GL_TEST)_$(GL_SEED).log; start=$$(date +%s); \
	$(GL_WORK)/top/Vtb_top +TEST=$(GL_TEST) +SEED=$(GL_SEED) +MAXCYCLES=$(GL_MAXCYCLES) \
	  +verilator+rand+reset+2 +verilator+seed+$(GL_SEED) +verilator+error+limit+100 > $$log 2>&1; \
	code=$$?; grep -A12 "^summary" $$log; \
	echo "gl-test: $(GL_TEST) seed $(GL_SEED) on $$(grep -c '_ASAP7_75t_R ' $(GL_NETLIST)) cells and $$(grep -c '^ *fakeram' $(GL_NETLIST)) RAM macros, run $$(( $$(date +%s) - start )) s ($$log)"; \
	[ $$code -eq 0 ] && grep -q "^TEST $(GL_TEST) PASSED" $$log && ! grep -q "%Error" $$log

$(GL_WORK)/reset/tb_gl_reset.vvp: $(GL_NETLIST) $(GL_MODELS) $(VT_ROOT)/dv/gl/tb_gl_reset.v | gl-check-flow
	@mkdir -p $(GL_WORK)/reset
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -o $@ -s tb_gl_reset -I $(VT_ROOT)/rtl $(GL_CELLS) $(GL_MODELS) $(GL_NETLIST) \
	  $(VT_ROOT)/dv/gl/tb_gl_reset.v > $(GL_WORK)/reset/build.log 2>&1 || { grep -v "sorry: ifnone" $(GL_WORK)/reset/build.log | tail -n 40; exit 1; }; \
	echo "gl-reset: Icarus build $$(( $$(date +%s) - start )) s"

gl-reset: $(GL_WORK)/reset/tb_gl_reset.vvp
	@log=$(GL_WORK)/reset/run.log; start=$$(date +%s); \
	$(VVP) -n $< > $$log 2>&1; code=$$?; cat $$log; \
	echo "gl-reset: run $$(( $$(date +%s) - start )) s ($$log)"; \
	[ $$code -eq 0 ] && grep -q "^GL RESET PASSED" $$log
