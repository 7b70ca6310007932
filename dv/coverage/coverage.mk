# Line, branch and cover-point coverage of the top-level tests

ifndef TOP_SOURCES
$(error dv/coverage/coverage.mk must be included after dv/top.mk)
endif
ifndef SDA_SOURCES
$(error dv/coverage/coverage.mk must be included after dv/sda/sda.mk)
endif

COV_BUILD := $(BUILD)/coverage
COV_DIR := $(VT_ROOT)/dv/coverage
COV_VARIANTS ?= base d0 h0 d0h0
COV_TESTS ?=
COV_MIN ?= 90
COV_SDA_BUILDS ?= n8 n64 small
COV_SDA_TESTS ?=
COV_SDA_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

cov_make = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
cov_report = $(PYTHON) $(COV_DIR)/coverage_report.py --root $(VT_ROOT) --tool $(VERILATOR_COVERAGE) \
  --build $(TOP_BUILD) --list $(TOP_LIST) --variants "$(COV_VARIANTS)" --tests "$(COV_TESTS)"
cov_sda_runs = $(PYTHON) $(COV_DIR)/coverage_report.py --root $(VT_ROOT) --tool $(VERILATOR_COVERAGE) \
  --build $(SDA_BUILD) --list $(SDA_LIST) --variants "$(COV_SDA_BUILDS)" --tests "$(COV_SDA_TESTS)" --binary Vtb_sda

.PHONY: coverage coverage-report

# The top-level and agent builds are instrumented, and the data comes from
# the runs of make test. Runs without data, or with data older than their
# build, are run here first, so that the target also works alone.
coverage:
	@mkdir -p $(COV_BUILD)
	@if ! $(cov_report) --check-runs > $(COV_BUILD)/missing.txt; then \
	  echo "coverage: $$(grep -c . $(COV_BUILD)/missing.txt) runs without current data, running the top-level tests"; \
	  $(cov_make) test-top test-top-variants TOP_TESTS="$(COV_TESTS)" > $(COV_BUILD)/tests.log 2>&1; \
	  tail -n 1 $(COV_BUILD)/tests.log; \
	fi
	@if ! $(cov_sda_runs) --check-runs > $(COV_BUILD)/missing_sda.txt; then \
	  echo "coverage: $$(grep -c . $(COV_BUILD)/missing_sda.txt) agent runs without current data, running the agent tests"; \
	  $(cov_make) test-sda SDA_TESTS="$(COV_SDA_TESTS)" > $(COV_BUILD)/tests_sda.log 2>&1; \
	  tail -n 1 $(COV_BUILD)/tests_sda.log; \
	fi
	@$(cov_make) coverage-report

coverage-report:
	@mkdir -p $(COV_BUILD)
	@rm -rf $(COV_BUILD)/merged.dat $(COV_BUILD)/annotated $(COV_BUILD)/merged_sda.dat $(COV_BUILD)/annotated_sda
	@$(cov_report) --merged $(COV_BUILD)/merged.dat --annotate $(COV_BUILD)/annotated \
	  --exclude $(COV_DIR)/exclusions.txt --plan $(VT_ROOT)/doc/test_plan.rst \
	  --known $(dir $(TOP_LIST))known_failures.txt --min $(COV_MIN) \
	  --sda-build $(SDA_BUILD) --sda-list $(SDA_LIST) --sda-variants "$(COV_SDA_BUILDS)" --sda-tests "$(COV_SDA_TESTS)" \
	  --sda-merged $(COV_BUILD)/merged_sda.dat --sda-annotate $(COV_BUILD)/annotated_sda \
	  --sda-known $(dir $(SDA_LIST))known_failures.txt --sda-min $(COV_SDA_MIN) --out $(COV_BUILD)/report.txt
