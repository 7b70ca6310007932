# SymbiYosys proofs of the unit properties (make formal)

BUILD ?= build
FORMAL_DIR := dv/formal
FORMAL_OUT := $(abspath $(BUILD)/formal)

# sby file, and task where the file has several
FORMAL_RUNS := ctx fnc arr:dedup arr:tag fe:alloc fe:answer axi

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@printf '%-12s %-8s %6s\n' run result time
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run#*:}; \
	  if [ "$$task" = "$$run" ]; then task=; name=$$file; else name=$${file}_$$task; fi; \
	  start=$$(date +%s); \
	  ( cd $(FORMAL_DIR) && sby -f $$file.sby --prefix $(FORMAL_OUT)/$$file $$task ) \
	    > $(FORMAL_OUT)/$$name.log 2>&1; \
	  result=$$(cut -d' ' -f1 $(FORMAL_OUT)/$$name/status 2>/dev/null); \
	  [ -n "$$result" ] || result=ERROR; \
	  printf '%-12s %-8s %5ss\n' $$name $$result $$(( $$(date +%s) - start )); \
	  if [ "$$result" != PASS ]; then \
	    failed=1; \
	    grep -E 'failed assertion|counterexample trace' $(FORMAL_OUT)/$$name.log | sed 's/^/    /'; \
	  fi; \
	done; \
	exit $$failed
