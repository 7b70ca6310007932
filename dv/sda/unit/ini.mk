# Shootdown agent register interface and initiator unit tests: make test-sda-ini

BUILD ?= build
VT_ROOT ?= $(CURDIR)
SDA_INI_BUILD := $(BUILD)/sda_ini
SDA_INI_DIR := $(VT_ROOT)/dv/sda/unit
SDA_INI_SEEDS ?= 1 2 3

# build name and its parameter overrides
SDA_REG_BUILDS := n64 n40p5
SDA_GEN_n64 :=
SDA_GEN_n40p5 := -GNODES=40 -GPAGES_W=5

SDA_REG_SRC := \
	$(VT_ROOT)/rtl/vt_sda_reg.v \
	$(VT_ROOT)/rtl/sva/vt_sda_reg_chk.sv \
	$(SDA_INI_DIR)/tb_sda_reg.sv

SDA_INI_SRC := \
	$(VT_ROOT)/rtl/vt_sda_ini.v \
	$(VT_ROOT)/rtl/sva/vt_sda_ini_chk.sv \
	$(SDA_INI_DIR)/tb_sda_ini.sv

SDA_INI_BUILDS := n64 n16o3 n8o2
SDA_GEN_n16o3 := -GNODES=16 -GOPS=3 -GCQ_DEPTH=2
SDA_GEN_n8o2 := -GNODES=8 -GOPS=2 -GCQ_DEPTH=2

SDA_INI_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -j 2 -I$(VT_ROOT)/rtl

$(SDA_INI_BUILD)/reg_%/Vtb_sda_reg: $(SDA_REG_SRC) $(VT_ROOT)/rtl/vt_sda_defs.vh
	@mkdir -p $(@D)
	verilator $(SDA_INI_VFLAGS) --top-module tb_sda_reg $(SDA_GEN_$*) \
		--Mdir $(@D) $(SDA_REG_SRC) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(SDA_INI_BUILD)/ini_%/Vtb_sda_ini: $(SDA_INI_SRC) $(VT_ROOT)/rtl/vt_sda_defs.vh
	@mkdir -p $(@D)
	verilator $(SDA_INI_VFLAGS) --top-module tb_sda_ini $(SDA_GEN_$*) \
		--Mdir $(@D) $(SDA_INI_SRC) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

SDA_INI_RUNS := $(foreach b,$(SDA_REG_BUILDS),reg_$(b)/Vtb_sda_reg) \
	$(foreach b,$(SDA_INI_BUILDS),ini_$(b)/Vtb_sda_ini)

.PHONY: test-sda-ini
test-sda-ini: $(addprefix $(SDA_INI_BUILD)/,$(SDA_INI_RUNS))
	@pass=0; fail=0; \
	for run in $(SDA_INI_RUNS); do \
	  for s in $(SDA_INI_SEEDS); do \
	    log=$(SDA_INI_BUILD)/$$(dirname $$run)/seed$$s.log; \
	    if $(SDA_INI_BUILD)/$$run +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed$$' $$log; then \
	      pass=$$((pass + 1)); echo "$$run seed $$s: passed"; \
	    else \
	      fail=$$((fail + 1)); echo "$$run seed $$s: FAILED ($$log)"; grep -m 5 -E 'ERROR|Error|%Warning|Assert' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
