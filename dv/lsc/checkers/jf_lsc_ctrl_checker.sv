module jf_lsc_ctrl_checker (
    clk,
    rst_n,
    rb_req,
    isolate,
    state,
    start_up,
    state_parity,
    rb_seen,
    isolate_seen,
    sync_agree,
    mismatch_now,
    chk_valid,
    chk_clean,
    start,
    drained,
    restore_done,
    ecc_fatal,
    queue_parity_err,
    replay_fatal,
    other_fatal,
    cause,
    run,
    stop,
    commit,
    restore,
    freeze_mismatch,
    mismatch,
    fatal,
    rb_ack
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic rb_req;
  input logic isolate;
  input logic [STATE_W-1:0] state;
  input logic start_up;
  input logic state_parity;
  input logic rb_seen;
  input logic isolate_seen;
  // per synchronizer bit, both chains and both held copies agree
  input logic [1:0] sync_agree;
  input logic mismatch_now;
  input logic chk_valid;
  input logic chk_clean;
  input logic start;
  input logic drained;
  input logic restore_done;
  input logic ecc_fatal;
  input logic queue_parity_err;
  input logic replay_fatal;
  // causes 4 and up, in code order
  input logic [CAUSE_HI_W-1:0] other_fatal;
  input logic [FATAL_W-1:0] cause;
  input logic run;
  input logic stop;
  input logic commit;
  input logic restore;
  input logic freeze_mismatch;
  input logic mismatch;
  input logic fatal;
  input logic rb_ack;

  // causes of this cycle
  wire parity_bad = state_parity ^ (^{state, start_up});
  wire fatal_cause = ecc_fatal || queue_parity_err || replay_fatal || |other_fatal;
  wire final_state = state == ST_ISOLATED || state == ST_FAILED;

  // a withdrawn clean check counts as a mismatch on the next edge
  wire checked_mismatch = mismatch_now || (chk_valid && !chk_clean);

  wire [FATAL_W-1:0] causes = {other_fatal, replay_fatal, parity_bad, queue_parity_err, ecc_fatal};

  // next state by the transition rules
  logic [STATE_W-1:0] next;

  always_comb begin
    next = state;
    case (state)
      ST_STOPPED: if (start) next = ST_DRAIN;
      ST_RUN: if (checked_mismatch || rb_seen) next = ST_FROZEN;
      ST_FROZEN: if (rb_seen) next = ST_DRAIN;
      ST_DRAIN: if (drained) next = ST_RESTORE;
      ST_RESTORE: if (restore_done) next = start_up ? ST_RUN : ST_ACKED;
      ST_ACKED: if (!rb_seen) next = ST_RUN;
      default: ;
    endcase
    if (!final_state && isolate_seen) next = ST_ISOLATED;
    if ((!final_state && fatal_cause) || parity_bad) next = ST_FAILED;
  end

  // earlier cycles, reset like the unit
  logic [STATE_W-1:0] next_prev;
  logic [STATE_W-1:0] state_prev;
  logic [STATE_W-1:0] state_prev2;
  logic               start_up_prev;
  logic               parity_bad_prev;
  logic               rb_seen_prev;
  logic               rb_seen_prev2;
  logic               checked_mismatch_prev;
  logic               checked_mismatch_prev2;
  logic [FATAL_W-1:0] cause_prev;
  logic [FATAL_W-1:0] causes_prev;
  logic               mismatch_out_prev;
  logic [        2:0] rb_req_history;
  logic [        2:0] isolate_history;
  logic [        1:0] sync_agree_prev;
  logic [        1:0] sync_agree_prev2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_prev              <= ST_STOPPED;
      state_prev             <= ST_STOPPED;
      state_prev2            <= ST_STOPPED;
      start_up_prev          <= 1'b0;
      parity_bad_prev        <= 1'b0;
      rb_seen_prev           <= 1'b0;
      rb_seen_prev2          <= 1'b0;
      checked_mismatch_prev  <= 1'b0;
      checked_mismatch_prev2 <= 1'b0;
      cause_prev             <= '0;
      causes_prev            <= '0;
      mismatch_out_prev      <= 1'b0;
      rb_req_history         <= '0;
      isolate_history        <= '0;
      sync_agree_prev        <= '1;
      sync_agree_prev2       <= '1;
    end else begin
      next_prev              <= next;
      state_prev             <= state;
      state_prev2            <= state_prev;
      start_up_prev          <= start_up;
      parity_bad_prev        <= parity_bad;
      rb_seen_prev           <= rb_seen;
      rb_seen_prev2          <= rb_seen_prev;
      checked_mismatch_prev  <= checked_mismatch;
      checked_mismatch_prev2 <= checked_mismatch_prev;
      cause_prev             <= cause;
      causes_prev            <= causes;
      mismatch_out_prev      <= mismatch;
      rb_req_history         <= {rb_req_history[1:0], rb_req};
      isolate_history        <= {isolate_history[1:0], isolate};
      sync_agree_prev        <= sync_agree;
      sync_agree_prev2       <= sync_agree_prev;
    end
  end

  // mismatch_o is due one edge after a freeze by a mismatch that rb_req_i did not share
  wire mismatch_due = state_prev == ST_FROZEN && state_prev2 == ST_RUN &&
      checked_mismatch_prev2 && !rb_seen_prev2;

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // transitions
  a_transition :
  assert property (@(posedge clk) disable iff (!rst_n) state == next_prev)
  else $error("state %0d went to %0d, the rules give %0d", state_prev, state, next_prev);

  a_failed_stays :
  assert property (@(posedge clk) disable iff (!rst_n) state_prev != ST_FAILED || state == ST_FAILED)
  else $error("left FAILED for state %0d", state);

  a_isolated_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev != ST_ISOLATED || state == ST_ISOLATED || (state == ST_FAILED && parity_bad_prev))
  else $error("left ISOLATED for state %0d", state);

  a_start_up_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_up == ((state == ST_DRAIN || state == ST_RESTORE) &&
                   (start_up_prev || state_prev == ST_STOPPED)))
  else $error("start-up flag %0d in state %0d after state %0d", start_up, state, state_prev);

  // outputs to Jackfish-FCU
  a_ack_in_acked :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack == (state == ST_ACKED))
  else $error("rb_ack_o is %0d in state %0d", rb_ack, state);

  a_fatal_in_failed :
  assert property (@(posedge clk) disable iff (!rst_n) fatal == (state == ST_FAILED))
  else $error("fatal_o is %0d in state %0d", fatal, state);

  a_mismatch_in_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch || state == ST_FROZEN)
  else $error("mismatch_o high in state %0d", state);

  a_mismatch_edges :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch == (state == ST_FROZEN && (mismatch_out_prev || mismatch_due)))
  else $error("mismatch_o is %0d in state %0d after state %0d", mismatch, state, state_prev);

  // run, stop, restore and commit
  a_run :
  assert property (@(posedge clk) disable iff (!rst_n) run == (state == ST_RUN || state_prev == ST_RUN))
  else $error("run is %0d in state %0d after state %0d", run, state, state_prev);

  a_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop == (state_prev == ST_RUN && state != ST_RUN))
  else $error("stop is %0d in state %0d after state %0d", stop, state, state_prev);

  a_restore :
  assert property (@(posedge clk) disable iff (!rst_n) restore == (state == ST_RESTORE))
  else $error("restore is %0d in state %0d", restore, state);

  a_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit == (chk_valid && chk_clean && state == ST_RUN))
  else
    $error(
        "commit is %0d in state %0d, check valid %0d clean %0d", commit, state, chk_valid, chk_clean
    );

  a_freeze_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      freeze_mismatch == (state_prev == ST_RUN && checked_mismatch_prev))
  else $error("freeze flag %0d after a check in state %0d", freeze_mismatch, state_prev);

  a_cause_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cause == (cause_prev | causes_prev))
  else $error("cause %b after %b with new causes %b", cause, cause_prev, causes_prev);

  // Synchronizers: a level is seen three edges after the first flops take it. A chain that
  // differs from the other (one sampling late, or a forced flop) can delay it, which the tests
  // check against the model, so the rule holds while the chains and copies agreed.
  wire [1:0] sync_settled = sync_agree & sync_agree_prev & sync_agree_prev2;

  a_rb_req_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_settled[0] || rb_seen == rb_req_history[2])
  else $error("rb_req_i seen as %0d, sampled %0d three edges back", rb_seen, rb_req_history[2]);

  a_isolate_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_settled[1] || isolate_seen == isolate_history[2])
  else
    $error(
        "pair_isolate_i seen as %0d, sampled %0d three edges back", isolate_seen, isolate_history[2]
    );

endmodule
