# Shootdown agent top-level testbench: build and run, one binary per build

SDA_BUILD := $(BUILD)/sda
SDA_LIST ?= $(VT_ROOT)/dv/sda/sda.list
SDA_TESTS ?=
SDA_JOBS ?= 2
SDA_RTL ?= -f $(VT_ROOT)/rtl/vt_sda.f
SDA_CHECKERS ?= $(wildcard $(VT_ROOT)/rtl/sva/vt_sda*_chk.sv)

SDA_SOURCES := \
  $(VT_ROOT)/dv/sda/vt_sda_ref_pkg.sv \
  $(VT_ROOT)/dv/sda/vt_sda_tb_pkg.sv \
  $(VT_ROOT)/dv/sda/vt_sda_env_pkg.sv \
  $(VT_ROOT)/dv/sda/vt_sda_test_pkg.sv \
  $(VT_ROOT)/dv/sda/tb_sda.sv

# Line and branch counters of the RTL, as in the top-level builds, so that
# make coverage reads the data that the runs of make test-sda leave
SDA_COV_INPUTS := $(VT_ROOT)/dv/coverage/rtl_only.vlt $(VT_ROOT)/dv/coverage/vt_cov_reset_sda.sv

SDA_DEPS = $(SDA_SOURCES) $(filter-out -f,$(SDA_RTL)) $(wildcard $(VT_ROOT)/dv/sda/*.svh) $(wildcard $(VT_ROOT)/rtl/vt_sda*.v) \
  $(VT_ROOT)/rtl/vt_sda_defs.vh $(VT_ROOT)/rtl/vt_sda.f $(SDA_CHECKERS) $(SDA_COV_INPUTS) $(VT_ROOT)/dv/sda/sda.mk

SDA_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --timescale 1ns/1ps \
  -CFLAGS -O1 --build-jobs $(SDA_JOBS) --top-module tb_sda \
  --coverage-line --coverage-user -fno-split \
  +incdir+$(VT_ROOT)/rtl +incdir+$(VT_ROOT)/dv/sda

# build name, then its -G settings: eight agents on NODES 8, nine agents
# spread over NODES 64, and four agents with the smallest queues
SDA_BUILDS := n8 n64 small
SDA_G_n8 := -GNODES=8 -GAGENTS=8
SDA_G_n64 := -GNODES=64 -GAGENTS=9
SDA_G_small := -GNODES=4 -GAGENTS=4 -GOPS=2 -GCQ_DEPTH=2 -GTQ_DEPTH=2 -GPAGES_W=4 \
  -GRANGE_MAX_RESET=8

define sda_build
$(SDA_BUILD)/$(1)/Vtb_sda: $(SDA_DEPS)
	@mkdir -p $(SDA_BUILD)/$(1)
	VT_ROOT=$(VT_ROOT) nice $(VERILATOR) $(SDA_FLAGS) $(SDA_G_$(1)) --Mdir $(SDA_BUILD)/$(1) \
	  $(VT_ROOT)/dv/coverage/rtl_only.vlt $(SDA_RTL) $(SDA_CHECKERS) $(SDA_SOURCES) \
	  $(VT_ROOT)/dv/coverage/vt_cov_reset_sda.sv > $(SDA_BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $(SDA_BUILD)/$(1)/build.log; exit 1; }
endef
$(foreach b,$(SDA_BUILDS),$(eval $(call sda_build,$(b))))

.PHONY: test-sda sda-build

sda-build: $(foreach b,$(SDA_BUILDS),$(SDA_BUILD)/$(b)/Vtb_sda)

test-sda: sda-build
	@TOP_JOBS=$(SDA_JOBS) bash $(VT_ROOT)/dv/sda/run_sda.sh $(SDA_BUILD) n8,n64,small $(SDA_LIST) $(SDA_TESTS)
