# Walker unit test: make test-ptw

BUILD ?= build
VT_ROOT ?= $(CURDIR)
PTW_BUILD := $(BUILD)/ptw
PTW_DIR := $(VT_ROOT)/dv/unit/ptw
PTW_SEED ?= 1

PTW_SRC := \
	$(VT_ROOT)/rtl/vt_gtlb.v \
	$(VT_ROOT)/rtl/vt_nlc.v \
	$(VT_ROOT)/rtl/vt_ptw_cache.v \
	$(VT_ROOT)/rtl/vt_ptw_step.v \
	$(VT_ROOT)/rtl/vt_ptw.v \
	$(VT_ROOT)/rtl/vt_axi.v \
	$(VT_ROOT)/rtl/sva/vt_gtlb_chk.sv \
	$(VT_ROOT)/rtl/sva/vt_nlc_chk.sv \
	$(VT_ROOT)/rtl/sva/vt_ptw_chk.sv \
	$(VT_ROOT)/rtl/sva/vt_axi_chk.sv \
	$(PTW_DIR)/ptw_ref_pkg.sv \
	$(PTW_DIR)/tb_ptw.sv

# relative names and one .cpp file per compile, for ccache (see arr.mk)
PTW_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 --output-split 20000 --output-groups 0 -fno-dfg \
	-Irtl --top-module tb_ptw

$(PTW_BUILD)/hyp%/Vtb_ptw: $(PTW_SRC) $(wildcard $(VT_ROOT)/rtl/*.vh) $(PTW_DIR)/ptw.mk
	@mkdir -p $(PTW_BUILD)/hyp$*
	cd $(VT_ROOT) && verilator $(PTW_VFLAGS) --build-jobs $(TOP_JOBS) -GHYP=$* --Mdir $(abspath $(PTW_BUILD))/hyp$* \
		$(PTW_SRC:$(VT_ROOT)/%=%) > $(abspath $(PTW_BUILD))/hyp$*/build.log 2>&1 \
		|| (cat $(abspath $(PTW_BUILD))/hyp$*/build.log; exit 1)

.PHONY: test-ptw
test-ptw: $(PTW_BUILD)/hyp1/Vtb_ptw $(PTW_BUILD)/hyp0/Vtb_ptw
	@$(PTW_BUILD)/hyp1/Vtb_ptw +verilator+rand+reset+2 +verilator+seed+$(PTW_SEED) +seed=$(PTW_SEED) \
		| tee $(PTW_BUILD)/hyp1.log
	@$(PTW_BUILD)/hyp0/Vtb_ptw +verilator+rand+reset+2 +verilator+seed+$(PTW_SEED) +seed=$(PTW_SEED) \
		| tee $(PTW_BUILD)/hyp0.log
	@cat $(PTW_BUILD)/hyp1.log $(PTW_BUILD)/hyp0.log | awk \
		'/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
		END { if (n != 2) f++; printf "%d passed, %d failed\n", p, f; exit (f != 0) }'
