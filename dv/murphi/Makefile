BUILD ?= ../../build/murphi
RUN   := ./run.sh

MSG  := spill_msg.m
PIPE := spill_pipe.m

# Configuration edits
STALL_FIX := 's/^  FWL_FULL: 0;/  FWL_FULL: 1;/'
SKIP_FIX  := 's/^  SKIP_END: 0;/  SKIP_END: 1;/'
FIXED     := $(STALL_FIX) $(SKIP_FIX)

SPEC_RUNS    := pipe_spec pipe_near
FIXED_RUNS   := msg_fixed msg_fixed_range msg_fixed_release
WITNESS_RUNS := msg_drain_committed msg_skip_to_next_block msg_bready_stall \
                pipe_open_at_eof pipe_no_eof_guard pipe_join_stored_only pipe_no_epoch_gate \
                pipe_exit_before_join pipe_lock_to_append pipe_boundary_prev \
                msg_exit_ignores_open msg_writer1_ignores_lock msg_no_failed_list

.PHONY: all spec fixed witness pipe_four_frames $(SPEC_RUNS) $(FIXED_RUNS) $(WITNESS_RUNS)

all: witness fixed spec

spec: $(SPEC_RUNS)
fixed: $(FIXED_RUNS)
witness: $(WITNESS_RUNS)

# THE SPECIFICATION
# The message model without the fixes fails liveness (msg_skip_to_next_block
# keeps that case). The design takes the fixes, so the fixed runs below are the
# message model of the specification.
pipe_spec:
	$(RUN) $(PIPE) $@ $(BUILD) pass
# The hand-over is allowed in any state of the ring, so order does not depend
# on the caught-up bit, which only keeps the side run short.
pipe_near:
	$(RUN) $(PIPE) $@ $(BUILD) pass 's/^  NEAR: 0;/  NEAR: 1;/'

# WITH THE FIXES THE DESIGN TAKES
msg_fixed:
	$(RUN) $(MSG) $@ $(BUILD) pass $(FIXED)
msg_fixed_range:
	$(RUN) $(MSG) $@ $(BUILD) pass $(FIXED) 's/^  FWL_CAP: 1;/  FWL_CAP: 0;/'
msg_fixed_release:
	$(RUN) $(MSG) $@ $(BUILD) pass $(FIXED) 's/^  FWL_RELEASE: 0;/  FWL_RELEASE: 1;/'
# Four frames fit only without idle cycles inside a frame, which a join with a
# side-run frame open needs, so that cover goes too. It runs near the time
# limit on a loaded machine and is left out of the default runs.
FOUR_FRAMES := 's/^  NF: 3;/  NF: 4;/' 's/^  MAXC: 6;/  MAXC: 8;/' 's/^  GAPS: 1;/  GAPS: 0;/' \
               '/cover "join with a side-run frame open"/d'
pipe_four_frames:
	$(RUN) $(PIPE) $@ $(BUILD) pass $(FOUR_FRAMES)

# COUNTEREXAMPLES EACH PROPERTY MUST FIND
msg_drain_committed:
	$(RUN) $(MSG) $@ $(BUILD) "class order broken" $(FIXED) 's/^  DRAIN_RULE: 1;/  DRAIN_RULE: 0;/'
msg_skip_to_next_block:
	$(RUN) $(MSG) $@ $(BUILD) "liveness property" $(STALL_FIX)
msg_bready_stall:
	$(RUN) $(MSG) $@ $(BUILD) "liveness property" $(SKIP_FIX)
pipe_open_at_eof:
	$(RUN) $(PIPE) $@ $(BUILD) "finds its class tail held by writer" 's/^  OPEN_EOF: 1;/  OPEN_EOF: 0;/'
pipe_no_eof_guard:
	$(RUN) $(PIPE) $@ $(BUILD) "finds its class tail held by writer" 's/^  EOF_GUARD: 1;/  EOF_GUARD: 0;/'
pipe_join_stored_only:
	$(RUN) $(PIPE) $@ $(BUILD) "outside the epoch of the class list" 's/^  JOIN_INPUT: 1;/  JOIN_INPUT: 0;/'
pipe_no_epoch_gate:
	$(RUN) $(PIPE) $@ $(BUILD) "outside the epoch of the class list" 's/^  GATE_EPOCH: 1;/  GATE_EPOCH: 0;/'
pipe_exit_before_join:
	$(RUN) $(PIPE) $@ $(BUILD) "at most one hand-over in progress" $(FOUR_FRAMES) 's/^  EXIT_JOINED: 1;/  EXIT_JOINED: 0;/'
pipe_lock_to_append:
	$(RUN) $(PIPE) $@ $(BUILD) "finds its class tail held by writer" 's/^  LOCK_APPEND: 0;/  LOCK_APPEND: 1;/'
pipe_boundary_prev:
	$(RUN) $(PIPE) $@ $(BUILD) "outside the epoch of the class list" 's/^  BOUNDARY: 1;/  BOUNDARY: 0;/'
msg_exit_ignores_open:
	$(RUN) $(MSG) $@ $(BUILD) "stays in spill mode" $(FIXED) 's/spill\[c\] & sent\[c\] = ret\[c\] & !ring_open\[c\]/spill[c] \& sent[c] = ret[c]/'
msg_writer1_ignores_lock:
	$(RUN) $(MSG) $@ $(BUILD) "one writer per class tail" $(FIXED) 's/^      elsif w0_holds(c) then/      elsif false then/'
msg_no_failed_list:
	$(RUN) $(MSG) $@ $(BUILD) "stale ring data read as a record" $(FIXED) 's/unp_bad := tag\[unp\].bad | in_fwl(c, tag\[unp\].blk);/unp_bad := tag[unp].bad;/'
