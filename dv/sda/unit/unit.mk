# Shootdown agent unit tests: make test-sda-unit

SDA_UNIT_BUILD := $(BUILD)/sda_unit
SDA_UNIT_DIR := $(VT_ROOT)/dv/sda/unit
SDA_UNIT_SEEDS ?= 1 2 3
SDA_UNIT_TBS := seq

SDA_UNIT_SRC_seq := \
	$(VT_ROOT)/rtl/vt_sda_seq.v \
	$(VT_ROOT)/rtl/sva/vt_sda_seq_chk.sv \
	$(SDA_UNIT_DIR)/tb_sda_seq.sv

SDA_UNIT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 --build-jobs 2 -I$(VT_ROOT)/rtl

define sda_unit_tb
$(SDA_UNIT_BUILD)/$(1)/Vtb_sda_$(1): $(SDA_UNIT_SRC_$(1)) $(VT_ROOT)/rtl/vt_sda_defs.vh
	@mkdir -p $$(@D)
	verilator $(SDA_UNIT_VFLAGS) --top-module tb_sda_$(1) --Mdir $$(@D) $(SDA_UNIT_SRC_$(1)) \
		> $$(@D)/build.log 2>&1 || (tail -n 40 $$(@D)/build.log; exit 1)
endef
$(foreach t,$(SDA_UNIT_TBS),$(eval $(call sda_unit_tb,$(t))))

.PHONY: test-sda-unit
test-sda-unit: $(foreach t,$(SDA_UNIT_TBS),$(SDA_UNIT_BUILD)/$(t)/Vtb_sda_$(t))
	@pass=0; fail=0; \
	for t in $(SDA_UNIT_TBS); do \
	  for s in $(SDA_UNIT_SEEDS); do \
	    log=$(SDA_UNIT_BUILD)/$$t/seed$$s.log; \
	    if $(SDA_UNIT_BUILD)/$$t/Vtb_sda_$$t +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed$$' $$log; then \
	      pass=$$((pass + 1)); echo "$$t seed $$s: passed"; \
	    else \
	      fail=$$((fail + 1)); echo "$$t seed $$s: FAILED ($$log)"; grep -m 5 -E 'ERROR|Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
