# Shootdown agent target and fence sequencer unit tests: make test-sda-tgt

SDA_TGT_BUILD := $(BUILD)/sda_tgt
SDA_TGT_DIR := $(VT_ROOT)/dv/sda/unit
SDA_TGT_SEEDS ?= 1 2 3

# build name, its testbench and its parameter overrides
SDA_TGT_BUILDS := seq seq_p4 tgt tgt_q2 tgt_q16
SDA_TGT_TB_seq := seq
SDA_TGT_TB_seq_p4 := seq
SDA_TGT_TB_tgt := tgt
SDA_TGT_TB_tgt_q2 := tgt
SDA_TGT_TB_tgt_q16 := tgt
SDA_TGT_G_seq :=
SDA_TGT_G_seq_p4 := -GPAGES_W=4
SDA_TGT_G_tgt :=
SDA_TGT_G_tgt_q2 := -GTQ_DEPTH=2 -GNODES=4
SDA_TGT_G_tgt_q16 := -GTQ_DEPTH=16 -GPAGES_W=4 -GNODES=40

SDA_TGT_SRC_seq := \
	$(VT_ROOT)/rtl/vt_sda_seq.v \
	$(VT_ROOT)/rtl/sva/vt_sda_seq_chk.sv \
	$(SDA_TGT_DIR)/tb_sda_seq.sv

SDA_TGT_SRC_tgt := \
	$(VT_ROOT)/rtl/vt_sda_tgt.v \
	$(VT_ROOT)/rtl/vt_sda_seq.v \
	$(VT_ROOT)/rtl/sva/vt_sda_tgt_chk.sv \
	$(VT_ROOT)/rtl/sva/vt_sda_seq_chk.sv \
	$(SDA_TGT_DIR)/tb_sda_tgt.sv

SDA_TGT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 --build-jobs 2 -I$(VT_ROOT)/rtl

define sda_tgt_tb
$(SDA_TGT_BUILD)/$(1)/Vtb: $(SDA_TGT_SRC_$(SDA_TGT_TB_$(1))) $(VT_ROOT)/rtl/vt_sda_defs.vh
	@mkdir -p $$(@D)
	verilator $(SDA_TGT_VFLAGS) --top-module tb_sda_$(SDA_TGT_TB_$(1)) $(SDA_TGT_G_$(1)) \
		--Mdir $$(@D) -o Vtb $(SDA_TGT_SRC_$(SDA_TGT_TB_$(1))) \
		> $$(@D)/build.log 2>&1 || (tail -n 40 $$(@D)/build.log; exit 1)
endef
$(foreach b,$(SDA_TGT_BUILDS),$(eval $(call sda_tgt_tb,$(b))))

.PHONY: test-sda-tgt
test-sda-tgt: $(foreach b,$(SDA_TGT_BUILDS),$(SDA_TGT_BUILD)/$(b)/Vtb)
	@pass=0; fail=0; \
	for t in $(SDA_TGT_BUILDS); do \
	  for s in $(SDA_TGT_SEEDS); do \
	    log=$(SDA_TGT_BUILD)/$$t/seed$$s.log; \
	    if $(SDA_TGT_BUILD)/$$t/Vtb +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed$$' $$log; then \
	      pass=$$((pass + 1)); echo "$$t seed $$s: passed"; \
	    else \
	      fail=$$((fail + 1)); echo "$$t seed $$s: FAILED ($$log)"; grep -m 5 -E 'ERROR|Error' $$log; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
