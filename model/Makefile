# ===========================================================================
# Makefile
# Model-check the rollback and I/O-log protocol
# ===========================================================================

BUILD   ?= build
RUMUR   ?= rumur
CC      ?= cc
MCFLAGS := -O2 -mcx16 -pthread
LIMIT   := 300
THREADS := 2

MODELS  := ksl_messages ksl_pipeline

# A finished pipeline program toggles a spare bit, so a state that no cycle
# changes is a deadlock there.
ksl_messages_DEADLOCK := stuck
ksl_pipeline_DEADLOCK := stuttering

# ---------------------------------------------------------------------------
# Rule variants that must fail, as name, model, edit, expected message
# ---------------------------------------------------------------------------

VARIANTS := answer_order answer_order_cycle write_commit commit_replay \
            normal_read_hold committed_store committed_store_cycle \
            committed_read_cycle load_behind_store \
            load_behind_store_cycle store_behind_load_cycle fetch_wait_all \
            fetch_wait_all_liveness fetch_age log_depth late_log_response \
            late_log_response_frozen lost_log_response_frozen

answer_order_MODEL            := ksl_messages
answer_order_EDIT             := s/^  FIX_ANS_ORDER  : true;/  FIX_ANS_ORDER  : false;/
answer_order_EXPECT           := same-ID response order broken

answer_order_cycle_MODEL      := ksl_pipeline
answer_order_cycle_EDIT       := s/^  FIX_ANS_ORDER  : true;/  FIX_ANS_ORDER  : false;/
answer_order_cycle_EXPECT     := same-ID response order broken

write_commit_MODEL            := ksl_messages
write_commit_EDIT             := s/^  FIX_WRITE_CMC  : true;/  FIX_WRITE_CMC  : false;/
write_commit_EXPECT           := normal read returned wrong data

commit_replay_MODEL           := ksl_messages
commit_replay_EDIT            := s/^  FIX_COMMIT_RP  : true;/  FIX_COMMIT_RP  : false;/
commit_replay_EXPECT          := committed entry not yet replayed

normal_read_hold_MODEL        := ksl_messages
normal_read_hold_EDIT         := s/^  FIX_NRD_HOLD   : true;/  FIX_NRD_HOLD   : false;/
normal_read_hold_EXPECT       := failsafe only for departure or escalation

committed_store_MODEL         := ksl_messages
committed_store_EDIT          := s/^  KEEP_COMMITTED : true;/  KEEP_COMMITTED : false;/
committed_store_EXPECT        := normal read returned wrong data

committed_store_cycle_MODEL   := ksl_pipeline
committed_store_cycle_EDIT    := s/^  KEEP_COMMITTED : true;/  KEEP_COMMITTED : false;/
committed_store_cycle_EXPECT  := exactly once at the end

committed_read_cycle_MODEL    := ksl_pipeline
committed_read_cycle_EDIT     := s/^  KEEP_HELD_READ : true;/  KEEP_HELD_READ : false;/
committed_read_cycle_EXPECT   := exactly once at the end

load_behind_store_MODEL       := ksl_messages
load_behind_store_EDIT        := s/^  LOAD_BEHIND_ST : true;/  LOAD_BEHIND_ST : false;/
load_behind_store_EXPECT      := normal read returned wrong data

load_behind_store_cycle_MODEL := ksl_pipeline
load_behind_store_cycle_EDIT  := s/^  LOAD_BEHIND_ST : true;/  LOAD_BEHIND_ST : false;/
load_behind_store_cycle_EXPECT := normal read returned wrong data

store_behind_load_cycle_MODEL := ksl_pipeline
store_behind_load_cycle_EDIT  := s/^  STORE_BEHIND_LD: true;/  STORE_BEHIND_LD: false;/
store_behind_load_cycle_EXPECT := deadlock

fetch_wait_all_MODEL          := ksl_pipeline
fetch_wait_all_EDIT           := s/^  FETCH_CHECKED  : true;/  FETCH_CHECKED  : false;/
fetch_wait_all_EXPECT         := deadlock

# The same edit with deadlock detection off must fail the liveness property.
fetch_wait_all_liveness_MODEL    := ksl_pipeline
fetch_wait_all_liveness_EDIT     := $(fetch_wait_all_EDIT)
fetch_wait_all_liveness_DEADLOCK := off
fetch_wait_all_liveness_EXPECT   := progress measure rises" violated

fetch_age_MODEL               := ksl_pipeline
fetch_age_EDIT                := s/^  FETCH_AGE: 5;/  FETCH_AGE: 4;/
fetch_age_EXPECT              := fetch missed a retired store

log_depth_MODEL               := ksl_pipeline
log_depth_EDIT                := s/^  LOGN     : 3;/  LOGN     : 2;/;s/^  LOG_BP   : true;/  LOG_BP   : false;/
log_depth_EXPECT              := I/O log overflow

late_log_response_MODEL       := ksl_pipeline
late_log_response_EDIT        := s/^  DROP_LATE_RESP : true;/  DROP_LATE_RESP : false;/
late_log_response_EXPECT      := log response for an entry that has left

# An edit of the condition, not of a switch: only while frozen does the log
# take the response of a read that has committed.
late_log_response_frozen_MODEL  := ksl_pipeline
late_log_response_frozen_EDIT   := s/(DROP_LATE_RESP -> s >= cm)/(DROP_LATE_RESP -> s >= cm | frozen)/
late_log_response_frozen_EXPECT := log response for an entry that has left

# The opposite edit: a frozen gate drops the response of a logged read that
# has not committed.
lost_log_response_frozen_MODEL  := ksl_pipeline
lost_log_response_frozen_EDIT   := s/(DROP_LATE_RESP -> s >= cm)/(DROP_LATE_RESP -> s >= cm \& !frozen)/
lost_log_response_frozen_EXPECT := device read data lost in a freeze

# ---------------------------------------------------------------------------
# Targets
# ---------------------------------------------------------------------------

.PHONY: all check counterexamples clean
.SECONDARY:

all: check counterexamples

check: $(MODELS:%=$(BUILD)/%.pass)

counterexamples: $(VARIANTS:%=$(BUILD)/fail_%.pass)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --threads $(THREADS) --deadlock-detection $($*_DEADLOCK) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(MCFLAGS) -o $@ $<

# A time-out or any error fails the run.
$(BUILD)/%.pass: $(BUILD)/%.bin
	@rm -f $@
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; \
	  status=$$?; \
	  grep 'states, ' $(BUILD)/$*.log; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	    echo "$*: FAILED (exit $$status), see $(BUILD)/$*.log"; exit 1; fi
	@echo "$*: passed" > $@
	@cat $@

# Each variant must stop on its own counterexample within the limit.
.SECONDEXPANSION:
$(BUILD)/fail_%.m: $$($$*_MODEL).m | $(BUILD)
	sed '$($*_EDIT)' $< > $@
	@if cmp -s $< $@; then echo "fail_$*: edit did not apply"; rm -f $@; exit 1; fi

# One thread, so the first counterexample is always the same one.
$(BUILD)/fail_%.c: $(BUILD)/fail_%.m
	$(RUMUR) --threads 1 --deadlock-detection $(or $($*_DEADLOCK),$($($*_MODEL)_DEADLOCK)) --output $@ $<

$(BUILD)/fail_%.pass: $(BUILD)/fail_%.bin
	@rm -f $@
	timeout $(LIMIT) $< > $(BUILD)/fail_$*.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] || [ $$status -eq 124 ] || \
	     ! grep -qF '$($*_EXPECT)' $(BUILD)/fail_$*.log; then \
	    echo "fail_$*: expected counterexample not found (exit $$status)"; exit 1; fi
	@echo "fail_$*: counterexample found as expected" > $@
	@cat $@

clean:
	rm -rf $(BUILD)
