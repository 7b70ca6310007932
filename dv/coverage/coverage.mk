# Line and branch coverage of the top-level tests

ifndef TOP_SOURCES
$(error dv/coverage/coverage.mk must be included after dv/top.mk)
endif

COV_BUILD := $(BUILD)/coverage
COV_DIR := $(VT_ROOT)/dv/coverage
COV_VARIANTS ?= base d0 h0 d0h0
COV_TESTS ?=
COV_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Without -fno-split Verilator moves the counter of a straight-line
# combinational block into a block of its own that only runs at time zero,
# and vt_cov_reset.sv would then clear its only count.
COV_FLAGS = $(TOP_FLAGS) --coverage-line --coverage-user -fno-split $(COV_DIR)/rtl_only.vlt

cov_comma := ,
cov_space := $(subst ,, )
cov_make = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# Each variant is built under obj/ and called through run_variant.sh, which
# gives every run its own data file.
define cov_variant
$(COV_BUILD)/obj/$(1)/Vtb_top: $(TOP_DEPS) $(COV_DIR)/rtl_only.vlt $(COV_DIR)/vt_cov_reset.sv
	@mkdir -p $(COV_BUILD)/obj/$(1)
	@echo "coverage: building $(1)"
	@VT_ROOT=$(VT_ROOT) $(VERILATOR) $(COV_FLAGS) $(TOP_G_$(1)) --Mdir $(COV_BUILD)/obj/$(1) \
	  -f $(VT_ROOT)/rtl/vt_tlb.f $(TOP_CHECKERS) $(TOP_SOURCES) \
	  $(COV_DIR)/vt_cov_reset.sv > $(COV_BUILD)/obj/$(1)/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/obj/$(1)/build.log; exit 1; }

$(COV_BUILD)/$(1)/Vtb_top: $(COV_BUILD)/obj/$(1)/Vtb_top $(COV_DIR)/run_variant.sh
	@mkdir -p $(COV_BUILD)/$(1)
	@cp $(COV_DIR)/run_variant.sh $$@
endef
$(foreach v,$(COV_VARIANTS),$(eval $(call cov_variant,$(v))))

.PHONY: coverage coverage-build coverage-report

coverage-build:
	@$(cov_make) -j $(words $(COV_VARIANTS)) \
	  $(foreach v,$(COV_VARIANTS),$(COV_BUILD)/$(v)/Vtb_top)

# The report also runs after a failed test so that the figures are still
# seen, and the target fails afterwards.
coverage: coverage-build
	@rm -rf $(COV_BUILD)/data $(COV_BUILD)/logs
	@bash $(VT_ROOT)/dv/tests/run_top.sh $(COV_BUILD) $(subst $(cov_space),$(cov_comma),$(COV_VARIANTS)) \
	  $(TOP_LIST) $(COV_TESTS) | tee $(COV_BUILD)/tests.log; tests=$${PIPESTATUS[0]}; \
	$(cov_make) coverage-report; report=$$?; \
	[ $$tests -eq 0 ] || echo "coverage: failed tests, see $(COV_BUILD)/tests.log" >&2; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]

coverage-report:
	@rm -rf $(COV_BUILD)/merged.dat $(COV_BUILD)/annotated
	@$(PYTHON) $(COV_DIR)/coverage_report.py --root $(VT_ROOT) --tool $(VERILATOR_COVERAGE) \
	  --data $(COV_BUILD)/data --merged $(COV_BUILD)/merged.dat --annotate $(COV_BUILD)/annotated \
	  --exclude $(COV_DIR)/exclusions.txt --plan $(VT_ROOT)/doc/test_plan.rst \
	  --logs $(COV_BUILD)/logs --min $(COV_MIN) --out $(COV_BUILD)/report.txt
