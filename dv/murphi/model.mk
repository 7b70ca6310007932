# Murphi models of the ordering protocol, run with Rumur (make model)

BUILD ?= build
MURPHI_DIR := dv/murphi
MURPHI_OUT := $(BUILD)/murphi
MURPHI_CC := cc -O2 -mcx16

# $(1) run name, $(2) model, $(3) sed script applied to the model's
# constants, $(4) text that the checker's output must contain, $(5) further
# rumur options
define murphi_run
	@sed -e '$(3)' $(MURPHI_DIR)/$(2).m > $(MURPHI_OUT)/$(1).m
	@rumur --quiet $(5) $(MURPHI_OUT)/$(1).m --output $(MURPHI_OUT)/$(1).c
	@$(MURPHI_CC) $(MURPHI_OUT)/$(1).c -o $(MURPHI_OUT)/$(1) -lpthread
	@$(MURPHI_OUT)/$(1) > $(MURPHI_OUT)/$(1).log 2>&1 || true
	@grep -q '$(4)' $(MURPHI_OUT)/$(1).log || \
	  { echo "$(1): FAIL, expected '$(4)' in $(MURPHI_OUT)/$(1).log"; exit 1; }
	@grep -E '^[[:space:]]*[0-9]+ states, ' $(MURPHI_OUT)/$(1).log | tail -n 1 | \
	  awk -v run='$(1)' -v ok="$$(grep -q 'No error found' $(MURPHI_OUT)/$(1).log && echo pass || echo fails)" \
	  '{ sub(/s\.$$/, "", $$NF); sub(/^in$$/, "", $$(NF-1)); printf "%-26s %-6s %10s %6s\n", run, ok, $$1, $$NF }'
endef

# constant overrides
MURPHI_ONE_SLOT := s/^  SLOTS: 2;/  SLOTS: 1;/;s/RETIRE_AHEAD_MIN: 1;/RETIRE_AHEAD_MIN: 0;/
MURPHI_NO_GSTAGE := s/GSTAGE: true;/GSTAGE: false;/
MURPHI_PLAN_EVICT := $(MURPHI_NO_GSTAGE);s/KILL_ON_EVICT: true;/KILL_ON_EVICT: false;/;s/EPOCHS: 4;/EPOCHS: 16;/;/assert !walks\[w\].retired "walk on a retired slot fills the non-leaf cache";/d;/assert !nlc\[s\].valid/d
MURPHI_FENCE_ERR := answer carries a G-stage translation that a fence removed
MURPHI_PAGES := s/GSTAGE: true;/GSTAGE: false;/;s/PAGES: 1;/PAGES: 2;/;s/  REQS: 2;/  REQS: 1;/
MURPHI_VS_ERR := answer carries a first-stage translation that a fence removed
MURPHI_ONE_REQUEST := s/  REQS: 2;/  REQS: 1;/

# A cover that is never hit counts as an error, so the run that carries it
# fails if the cut model stops reaching its case. Sed's insert takes the rest
# of the script, so it must come last.
MURPHI_CASE3_COVER := /^liveness "every request is answered"/i cover "queued miss on a reserved slot holds a G-stage result that the core changed" exists r: Req do reqs[r].state = R_QUEUED & reqs[r].desc.g_hit & reserved(reqs[r].slot) & reqs[r].desc.g != gpt end & chg = CH_G & fence.state = F_IDLE;

.PHONY: model
model:
	@mkdir -p $(MURPHI_OUT)
	@printf '%-26s %-6s %10s %6s\n' run result states time

	@# the design
	$(call murphi_run,protocol,protocol,,No error found)
	$(call murphi_run,protocol_one_slot,protocol,$(MURPHI_ONE_SLOT),No error found)
	$(call murphi_run,protocol_pages,protocol,$(MURPHI_PAGES),No error found)
	$(call murphi_run,pipeline,pipeline,,No error found)

	@# review case 1: a walk on an evicted slot fills the non-leaf cache
	$(call murphi_run,case1_plan,protocol,$(MURPHI_NO_GSTAGE);s/KILL_ON_EVICT: true;/KILL_ON_EVICT: false;/,walk on a retired slot fills the non-leaf cache)
	@# One thread, so that the search is breadth first and stops at the short
	@# wrong answer. With several threads it can reach the epoch wrap first.
	$(call murphi_run,case1_plan_answer,protocol,$(MURPHI_PLAN_EVICT),answer carries a first-stage translation that a fence removed,--threads 1)

	@# review case 2: a new context finds every slot reserved by others
	$(call murphi_run,case2_plan,protocol,$(MURPHI_ONE_SLOT);s/RETRY_NO_SLOT: true;/RETRY_NO_SLOT: false;/,deadlock)

	@# review case 3: hfence.gvma against a request waiting on a reserved slot
	$(call murphi_run,case3_plan,protocol,s/FENCE_RESERVED: true;/FENCE_RESERVED: false;/;s/QUEUE_DROPS_DESC: true;/QUEUE_DROPS_DESC: false;/,$(MURPHI_FENCE_ERR))
	$(call murphi_run,case3_queue_drop_only,protocol,s/FENCE_RESERVED: true;/FENCE_RESERVED: false;/,$(MURPHI_FENCE_ERR))
	@# One request only. With two, this run came close to five minutes on a
	@# loaded host.
	$(call murphi_run,case3_queue_keeps_desc,protocol,s/QUEUE_DROPS_DESC: true;/QUEUE_DROPS_DESC: false;/;$(MURPHI_ONE_REQUEST);$(MURPHI_CASE3_COVER),No error found)

	@# further rules
	$(call murphi_run,gflush_after_retire,protocol,s/GFLUSH_AT_RETIRE: true;/GFLUSH_AT_RETIRE: false;/,$(MURPHI_FENCE_ERR))
	$(call murphi_run,epoch_two_values,protocol,s/EPOCHS: 4;/EPOCHS: 2;/,deadlock)
	$(call murphi_run,no_one_in_three,pipeline,s/ONE_IN_THREE: true;/ONE_IN_THREE: false;/,hit answered too late)
	$(call murphi_run,ack_before_drain,pipeline,s/ACK_AFTER_DRAIN: true;/ACK_AFTER_DRAIN: false;/,hit returns a translation that an acknowledged fence removed)
	$(call murphi_run,fill_no_epoch_check,pipeline,s/FILL_CHECKS_EPOCH: true;/FILL_CHECKS_EPOCH: false;/,No error found)
	$(call murphi_run,afence_no_cancel,pipeline,s/CANCEL_WALKS: true;/CANCEL_WALKS: false;/,hit returns a translation that an acknowledged fence removed)
	$(call murphi_run,afence_running_only,pipeline,s/CANCEL_FINISHED: true;/CANCEL_FINISHED: false;/,hit returns a translation that an acknowledged fence removed)

	@# address fences: region at the walk's level, leaf size, splinter retirement
	$(call murphi_run,afence_own_page,protocol,$(MURPHI_PAGES);s/AFENCE_BY_LEVEL: true;/AFENCE_BY_LEVEL: false;/,$(MURPHI_VS_ERR))
	$(call murphi_run,afence_fill_size,protocol,$(MURPHI_PAGES);s/AFENCE_LEAF_LEVEL: true;/AFENCE_LEAF_LEVEL: false;/,$(MURPHI_VS_ERR))
	$(call murphi_run,afence_no_splinter_retire,protocol,$(MURPHI_PAGES);s/SPLINTER_RETIRE: true;/SPLINTER_RETIRE: false;/,$(MURPHI_VS_ERR))

# shootdown agent (sda.m), two checker threads each
SDA_OPTS := --threads 2 --deadlock-detection stuck
SDA_TWO := s/NODES: 3;/NODES: 2;/;s/INITIATORS: 1;/INITIATORS: 2;/;s/CMDS: 3;/CMDS: 2;/;s/COUNT_REQUESTS: true;/COUNT_REQUESTS: false;/;s/RESETS: 0;/RESETS: 1;/;s/HANGS: 0;/HANGS: 1;/
SDA_REUSE := s/NODES: 3;/NODES: 2;/;s/COUNT_REQUESTS: true;/COUNT_REQUESTS: false;/;s/RESETS: 0;/RESETS: 1;/;s/HANGS: 0;/HANGS: 1;/
SDA_PAGES := s/NODES: 3;/NODES: 2;/;s/PAGES: 1;/PAGES: 2;/;s/CMDS: 3;/CMDS: 2;/;s/COUNT_REQUESTS: true;/COUNT_REQUESTS: false;/;s/RESETS: 0;/RESETS: 1;/;s/HANGS: 0;/HANGS: 1;/
SDA_DONE_EARLY := operation completed without error before a target applied and drained its request
SDA_STRAY := stray answer counted

.PHONY: model-sda
model: model-sda
model-sda:
	@mkdir -p $(MURPHI_OUT)
	@printf '%-26s %-6s %10s %6s\n' run result states time

	@# the design
	$(call murphi_run,sda,sda,,No error found,$(SDA_OPTS))
	$(call murphi_run,sda_reset,sda,s/RESETS: 0;/RESETS: 1;/,No error found,$(SDA_OPTS))
	$(call murphi_run,sda_two,sda,$(SDA_TWO),No error found,$(SDA_OPTS))
	$(call murphi_run,sda_reuse,sda,$(SDA_REUSE),No error found,$(SDA_OPTS))
	$(call murphi_run,sda_pages,sda,$(SDA_PAGES),No error found,$(SDA_OPTS))
	$(call murphi_run,sda_hung_only,sda,$(SDA_TWO);s/ANY_TIMEOUT: true;/ANY_TIMEOUT: false;/,No error found,$(SDA_OPTS))

	@# generation rules (review case S1)
	$(call murphi_run,sda_no_gen_match,sda,$(SDA_TWO);s/GEN_MATCH: true;/GEN_MATCH: false;/,$(SDA_STRAY),$(SDA_OPTS))
	$(call murphi_run,sda_no_gen_match_done,sda,$(SDA_TWO);s/GEN_MATCH: true;/GEN_MATCH: false;/;/"$(SDA_STRAY)";/d,$(SDA_DONE_EARLY),$(SDA_OPTS))
	$(call murphi_run,sda_no_gen_after_timeout,sda,$(SDA_TWO);s/GEN_AFTER_TIMEOUT: true;/GEN_AFTER_TIMEOUT: false;/,$(SDA_STRAY),$(SDA_OPTS))
	$(call murphi_run,sda_no_gen_after_reset,sda,$(SDA_TWO);s/GEN_AFTER_RESET: true;/GEN_AFTER_RESET: false;/,$(SDA_STRAY),$(SDA_OPTS))
	$(call murphi_run,sda_gen_from_register,sda,$(SDA_TWO);s/OP_KEEPS_GEN: true;/OP_KEEPS_GEN: false;/;s/ANY_TIMEOUT: true;/ANY_TIMEOUT: false;/,deadlock,$(SDA_OPTS))
	$(call murphi_run,sda_counter_match,sda,$(SDA_TWO);s/MATCH_SOURCE: true;/MATCH_SOURCE: false;/,No error found,$(SDA_OPTS))

	@# target time-out (review case S4) and what it must wait for
	$(call murphi_run,sda_no_target_timeout,sda,$(SDA_TWO);s/TARGET_TIMEOUT: true;/TARGET_TIMEOUT: false;/,deadlock,$(SDA_OPTS))
	$(call murphi_run,sda_timeout_no_tlb_wait,sda,$(SDA_REUSE);s/TIMEOUT_WAITS_TLB: true;/TIMEOUT_WAITS_TLB: false;/,$(SDA_DONE_EARLY),$(SDA_OPTS))
	$(call murphi_run,sda_timeout_keeps_l1,sda,$(SDA_REUSE);s/TIMEOUT_DROPS_L1: true;/TIMEOUT_DROPS_L1: false;/,$(SDA_DONE_EARLY),$(SDA_OPTS))

	@# apply and drain
	$(call murphi_run,sda_apply_at_tlb_ack,sda,$(SDA_TWO);s/APPLY_AFTER_L1: true;/APPLY_AFTER_L1: false;/,$(SDA_DONE_EARLY),$(SDA_OPTS))
	$(call murphi_run,sda_drain_no_record,sda,$(SDA_TWO);s/DRAIN_RECORDS: true;/DRAIN_RECORDS: false;/,$(SDA_DONE_EARLY),$(SDA_OPTS))
	$(call murphi_run,sda_drain_pointer_wraps,sda,$(SDA_REUSE);s/DRAIN_CLAMP: true;/DRAIN_CLAMP: false;/,$(SDA_DONE_EARLY),$(SDA_OPTS))
	$(call murphi_run,sda_agent_only_reset,sda,$(SDA_TWO);s/AGENT_ONLY_RESET: false;/AGENT_ONLY_RESET: true;/,$(SDA_DONE_EARLY),$(SDA_OPTS))
