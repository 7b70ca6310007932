# SymbiYosys proofs of the unit properties (make formal)

BUILD ?= build
FORMAL_DIR := dv/formal
FORMAL_OUT := $(abspath $(BUILD)/formal)
FORMAL_JOBS ?= 3

# sby file, and task where the file has several, longest first
FORMAL_RUNS := arr:tag fe:answer arr:dedup axi ptw:fill ptw:time ptw:walk fe:alloc fe:free ctx fnc spa:dedup spa:tag spa:nested rsp sdaseq sdatgt ini
FORMAL_NAMES := $(subst :,_,$(FORMAL_RUNS))

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_NAMES:%=$(FORMAL_OUT)/%.result)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(FORMAL_NAMES:%=$(FORMAL_OUT)/%.result) || true
	@printf '%-12s %-8s %6s\n' run result time
	@failed=0; \
	for name in $(FORMAL_NAMES); do \
	  line=$$(cat $(FORMAL_OUT)/$$name.result 2>/dev/null); \
	  [ -n "$$line" ] || line="ERROR ?"; \
	  set -- $$line; \
	  printf '%-12s %-8s %5ss\n' $$name $$1 $$2; \
	  if [ "$$1" != PASS ]; then \
	    failed=1; \
	    grep -E 'failed assertion|counterexample trace|cover statement' $(FORMAL_OUT)/$$name.log | sed 's/^/    /'; \
	  fi; \
	done; \
	exit $$failed

# One run, with a work folder of its own so that runs of one file do not
# share a status database. The result line holds the status and seconds.
# Each run is a session of its own, because Linux with autogroup scheduling
# splits the processor between sessions first, and a proof that shares one
# session with a busy build gets a small part of its share.
$(FORMAL_OUT)/%.result:
	@name=$*; file=$${name%%_*}; task=$${name#*_}; \
	[ "$$task" != "$$name" ] || task=; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR) && setsid -w sby -f $$file.sby -d $(FORMAL_OUT)/$$name $$task ) \
	  > $(FORMAL_OUT)/$$name.log 2>&1; \
	result=$$(cut -d' ' -f1 $(FORMAL_OUT)/$$name/status 2>/dev/null); \
	echo "$${result:-ERROR} $$(( $$(date +%s) - start ))" > $@

# Equivalence of the mutants that no port can show: make mutants runs these
# proofs with the rest of the table, and make mutants-eqy runs them alone
# (EQY_MUTANTS="<ids>", every one by default).

EQY_MUTANTS ?=

.PHONY: mutants-eqy
mutants-eqy:
	@$(PYTHON) scripts/mutants.py prove --build $(BUILD) --ids "$(EQY_MUTANTS)"
