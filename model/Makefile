BUILD := ../build/model
RUMUR := rumur
CC := cc
CFLAGS := -O2 -mcx16
TIME_LIMIT := 300

# configurations: model, constants to override, deadlock mode
coherence_MODEL := mhn_message
coherence_SET := LINE_COUNT=1 TRACKER_COUNT=6 RESERVED=2 SHARED=0 CHAIN_DEPTH=7 \
  VT_REFUSAL=false REQUEST_BUDGET=5
coherence_DEADLOCK := stuck

capacity_MODEL := mhn_message
capacity_SET :=
capacity_DEADLOCK := stuck

pipeline_MODEL := mhn_pipeline
pipeline_SET :=
pipeline_DEADLOCK := off

CHECKS := coherence capacity pipeline

# each replay turns one rule off and must end in the named error
replay_dr1_MODEL := mhn_message
replay_dr1_SET := $(coherence_SET) ANSWER_AT_ONCE=false
replay_dr1_EXPECT := deadlock

replay_dr2_MODEL := mhn_message
replay_dr2_SET := $(coherence_SET) WB_STAND_IN=false
replay_dr2_EXPECT := deadlock

replay_dr5_MODEL := mhn_message
replay_dr5_SET := $(coherence_SET) INV_NAMED=false
replay_dr5_EXPECT := unexpected InvAck|single writer or many readers|every cached copy is recorded

replay_sr1_MODEL := mhn_message
replay_sr1_SET := RESERVED=0 TRACKER_COUNT=1 CHAIN_DEPTH=2 REFUSED_WB_RESEND=false
replay_sr1_EXPECT := deadlock

replay_sr3_MODEL := mhn_message
replay_sr3_SET := $(coherence_SET) EXCLUSIVE_IN_M=false
replay_sr3_EXPECT := every copy holds the newest store|atomic reads a stale line

replay_sr5_MODEL := mhn_message
replay_sr5_SET := SLOT_AT_HEAD=false
replay_sr5_EXPECT := deadlock|every copy holds the newest store|single writer or many readers

replay_credit_order_MODEL := mhn_message
replay_credit_order_SET := RETRY_BEFORE_CREDIT=false
replay_credit_order_EXPECT := credit grant without retry

replay_dr4_allocation_MODEL := mhn_pipeline
replay_dr4_allocation_SET := FORWARD_ALLOCATION=false
replay_dr4_allocation_EXPECT := second active transaction on a line|chains in accept order|no orphaned waiter

replay_dr4_retirement_MODEL := mhn_pipeline
replay_dr4_retirement_SET := FORWARD_RETIREMENT=false
replay_dr4_retirement_EXPECT := no orphaned waiter

replay_dr4_classification_MODEL := mhn_pipeline
replay_dr4_classification_SET := FORWARD_CLASSIFICATION=false
replay_dr4_classification_EXPECT := no writeback waits behind its own invalidate

replay_dr4_dispatch_MODEL := mhn_pipeline
replay_dr4_dispatch_SET := FORWARD_DISPATCH=false
replay_dr4_dispatch_EXPECT := no writeback waits behind its own invalidate

replay_slot_forward_MODEL := mhn_pipeline
replay_slot_forward_SET := FORWARD_SLOT=false
replay_slot_forward_EXPECT := no orphaned waiter

replay_slot_retirement_MODEL := mhn_pipeline
replay_slot_retirement_SET := S2_SEES_RETIREMENT=false
replay_slot_retirement_EXPECT := no orphaned waiter

replay_decision_bypass_MODEL := mhn_pipeline
replay_decision_bypass_SET := BYPASS_DECISION=false
replay_decision_bypass_EXPECT := no source for the row

replay_drain_capture_MODEL := mhn_pipeline
replay_drain_capture_SET := CAPTURE_DRAIN=false
replay_drain_capture_EXPECT := no source for the row

replay_sr5_pipeline_MODEL := mhn_pipeline
replay_sr5_pipeline_SET := SLOT_AT_HEAD=false
replay_sr5_pipeline_EXPECT := chains in accept order|every waiter becomes active|second active transaction on a line

REPLAYS := replay_dr1 replay_dr2 replay_dr5 replay_sr1 replay_sr3 replay_sr5 \
  replay_credit_order replay_dr4_allocation replay_dr4_retirement \
  replay_dr4_classification replay_dr4_dispatch replay_slot_forward \
  replay_slot_retirement replay_decision_bypass replay_drain_capture \
  replay_sr5_pipeline

# constants are replaced by name, and covers keep only the lines tagged with
# the configuration, so a check reports every cover it cannot reach
settings = $(foreach s,$(1),-e 's/^  $(word 1,$(subst =, ,$(s))): .*;/  $(word 1,$(subst =, ,$(s))): $(word 2,$(subst =, ,$(s)));/')

.PHONY: all replay clean rumur $(CHECKS) $(REPLAYS)
.SECONDARY:

all: $(CHECKS)

replay: $(REPLAYS)

rumur:
	@command -v $(RUMUR) > /dev/null || \
	  { apt-get update && apt-get install -y rumur; }

# replays run on one thread, so they always report the same first error
$(BUILD)/%: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection $(or $($*_DEADLOCK),stuck) \
	  $(if $(filter $*,$(REPLAYS)),--threads 1) $< -o $@.c
	$(CC) $(CFLAGS) -o $@ $@.c -lpthread

.SECONDEXPANSION:

$(BUILD)/%.m: $$($$*_MODEL).m | rumur
	@mkdir -p $(BUILD)
	sed $(call settings,$($*_SET)) \
	  $(if $(filter $*,$(CHECKS)),-e '/^ *cover /{/-- .*\<$*\>/!d}',-e '/^ *cover /d') \
	  $< > $@

$(CHECKS): $(BUILD)/$$@
	@cd $(BUILD) && { timeout $(TIME_LIMIT) ./$@ > $@.log 2>&1; echo $$? > $@.status; }
	@status=$$(cat $(BUILD)/$@.status); \
	  grep -q "State Space Explored" $(BUILD)/$@.log || { echo "$@: run did not finish"; exit 1; }; \
	  test $$status -eq 0 || { grep -E "failed|error|not hit|deadlock" $(BUILD)/$@.log | head -20; \
	    echo "$@: FAILED, see $(BUILD)/$@.log"; exit 1; }; \
	  echo "$@: passed, $$(grep -E 'states, .* rules fired' $(BUILD)/$@.log | sed 's/^\s*//')"

$(REPLAYS): $(BUILD)/$$@
	@cd $(BUILD) && { timeout $(TIME_LIMIT) ./$@ > $@.log 2>&1; echo $$? > $@.status; }
	@grep -q "State Space Explored" $(BUILD)/$@.log || { echo "$@: run did not finish"; exit 1; }
	@grep -A2 "error trace for" $(BUILD)/$@.log | grep -qE "$($@_EXPECT)" || \
	  { echo "$@: expected error not found"; exit 1; }
	@echo "$@: counterexample found, $$(grep -m1 -A2 'error trace for' $(BUILD)/$@.log | tail -1 | sed 's/^\s*//')"

clean:
	rm -rf $(BUILD)
