# Main array unit test: make test-arr

BUILD ?= build
VT_ROOT ?= $(CURDIR)
ARR_BUILD := $(BUILD)/arr
ARR_DIR := $(VT_ROOT)/dv/unit/arr
ARR_SEEDS ?= 1 2 3
ARR_BUILDS := d1h1 d0h1 d1h0 d0h0
SPA_BUILDS := d1h1 d0h1

ARR_SRC := \
	$(VT_ROOT)/rtl/vt_arr.v \
	$(VT_ROOT)/rtl/vt_ram_1rw.v \
	$(VT_ROOT)/rtl/sva/vt_arr_chk.sv \
	$(ARR_DIR)/tb_arr.sv

SPA_SRC := \
	$(VT_ROOT)/rtl/vt_spa.v \
	$(VT_ROOT)/rtl/sva/vt_spa_chk.sv \
	$(ARR_DIR)/tb_spa.sv

# Verilator runs in the tree with relative names, one .cpp file per compile
# and without DFG, so that ccache serves a mutant copy every file its line
# leaves alone (see dv/top.mk).
ARR_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -Irtl --output-split 20000 --output-groups 0 -fno-dfg

# d<DEDUP>h<HYP>
$(ARR_BUILD)/d%/Vtb_arr: $(ARR_SRC) $(ARR_DIR)/arr.mk
	@mkdir -p $(@D)
	cd $(VT_ROOT) && verilator $(ARR_VFLAGS) --build-jobs $(TOP_JOBS) --top-module tb_arr \
		-GDEDUP=$(word 1,$(subst h, ,$*)) -GHYP=$(word 2,$(subst h, ,$*)) \
		--Mdir $(abspath $(@D)) $(ARR_SRC:$(VT_ROOT)/%=%) > $(abspath $(@D))/build.log 2>&1 \
		|| (cat $(abspath $(@D))/build.log; exit 1)

$(ARR_BUILD)/spa_d%/Vtb_spa: $(SPA_SRC) $(ARR_DIR)/arr.mk
	@mkdir -p $(@D)
	cd $(VT_ROOT) && verilator $(ARR_VFLAGS) --build-jobs $(TOP_JOBS) --top-module tb_spa \
		-GDEDUP=$(word 1,$(subst h, ,$*)) -GHYP=$(word 2,$(subst h, ,$*)) \
		--Mdir $(abspath $(@D)) $(SPA_SRC:$(VT_ROOT)/%=%) > $(abspath $(@D))/build.log 2>&1 \
		|| (cat $(abspath $(@D))/build.log; exit 1)

.PHONY: test-arr
test-arr: $(foreach b,$(ARR_BUILDS),$(ARR_BUILD)/$(b)/Vtb_arr) \
	$(foreach b,$(SPA_BUILDS),$(ARR_BUILD)/spa_$(b)/Vtb_spa)
	@pass=0; fail=0; \
	for run in $(foreach b,$(ARR_BUILDS),$(b)/Vtb_arr) $(foreach b,$(SPA_BUILDS),spa_$(b)/Vtb_spa); do \
	  for s in $(ARR_SEEDS); do \
	    log=$(ARR_BUILD)/$$(dirname $$run)/seed$$s.log; \
	    if $(ARR_BUILD)/$$run +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed$$' $$log; then \
	      pass=$$((pass + 1)); echo "$$run seed $$s: passed"; \
	    else \
	      fail=$$((fail + 1)); echo "$$run seed $$s: FAILED ($$log)"; grep -m 5 -E 'ERROR|Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
