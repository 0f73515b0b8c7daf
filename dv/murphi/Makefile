# Model checking of the spill ordering protocol (rumur, outside CI).
BUILD ?= ../../build/murphi
RUN   := ./run.sh

MSG  := spill_msg.m
PIPE := spill_pipe.m

# Configuration edits
STALL_FIX := 's/^  FWL_STALL: 1;/  FWL_STALL: 0;/'
SKIP_FIX  := 's/^  SKIP_END: 0;/  SKIP_END: 1;/'
FIXED     := $(STALL_FIX) $(SKIP_FIX)

SPEC_RUNS    := pipe_spec
FIXED_RUNS   := msg_fixed msg_fixed_release pipe_four_frames
WITNESS_RUNS := msg_drain_committed msg_skip_to_next_block msg_bready_stall \
                pipe_open_at_eof pipe_no_eof_guard \
                msg_exit_ignores_open msg_writer1_ignores_lock msg_no_failed_list

.PHONY: all spec fixed witness $(SPEC_RUNS) $(FIXED_RUNS) $(WITNESS_RUNS)

all: witness fixed spec

spec: $(SPEC_RUNS)
fixed: $(FIXED_RUNS)
witness: $(WITNESS_RUNS)

# THE SPECIFICATION
# The message model of the first specification failed liveness, which the
# witness msg_skip_to_next_block keeps showing. The design takes the fixes, so
# the fixed runs below are the message model of the specification.
pipe_spec:
	$(RUN) $(PIPE) $@ $(BUILD) pass

# WITH THE FIXES THE DESIGN TAKES
msg_fixed:
	$(RUN) $(MSG) $@ $(BUILD) pass $(FIXED)
msg_fixed_release:
	$(RUN) $(MSG) $@ $(BUILD) pass $(FIXED) 's/^  FWL_RELEASE: 0;/  FWL_RELEASE: 1;/'
pipe_four_frames:
	$(RUN) $(PIPE) $@ $(BUILD) pass 's/^  NF: 3;/  NF: 4;/' 's/^  MAXC: 6;/  MAXC: 8;/'

# COUNTEREXAMPLES EACH PROPERTY MUST FIND
msg_drain_committed:
	$(RUN) $(MSG) $@ $(BUILD) "class order broken" $(FIXED) 's/^  DRAIN_RULE: 1;/  DRAIN_RULE: 0;/'
msg_skip_to_next_block:
	$(RUN) $(MSG) $@ $(BUILD) "liveness property" $(STALL_FIX)
msg_bready_stall:
	$(RUN) $(MSG) $@ $(BUILD) "liveness property" $(SKIP_FIX)
pipe_open_at_eof:
	$(RUN) $(PIPE) $@ $(BUILD) "stays in spill mode" 's/^  OPEN_EOF: 1;/  OPEN_EOF: 0;/'
pipe_no_eof_guard:
	$(RUN) $(PIPE) $@ $(BUILD) "stays in spill mode" 's/^  EOF_GUARD: 1;/  EOF_GUARD: 0;/'
msg_exit_ignores_open:
	$(RUN) $(MSG) $@ $(BUILD) "stays in spill mode" $(FIXED) 's/spill\[c\] & sent\[c\] = ret\[c\] & !ring_open\[c\]/spill[c] \& sent[c] = ret[c]/'
msg_writer1_ignores_lock:
	$(RUN) $(MSG) $@ $(BUILD) "one writer per class tail" $(FIXED) 's/^      elsif w0_holds(c) then/      elsif false then/'
msg_no_failed_list:
	$(RUN) $(MSG) $@ $(BUILD) "stale ring data read as a record" $(FIXED) 's/unp_bad := tag\[unp\].bad | in_fwl(c, tag\[unp\].blk);/unp_bad := tag[unp].bad;/'
