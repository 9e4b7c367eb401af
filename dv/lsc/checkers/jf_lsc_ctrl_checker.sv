module jf_lsc_ctrl_checker (
    clk,
    rst_n,
    state,
    start_up,
    parity_bad,
    rb_seen,
    isolate_seen,
    mismatch_now,
    start,
    drained,
    restore_done,
    fatal_cause,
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
  input logic [STATE_W-1:0] state;
  input logic start_up;
  input logic parity_bad;
  input logic rb_seen;
  input logic isolate_seen;
  input logic mismatch_now;
  input logic start;
  input logic drained;
  input logic restore_done;
  input logic fatal_cause;
  input logic run;
  input logic stop;
  input logic commit;
  input logic restore;
  input logic freeze_mismatch;
  input logic mismatch;
  input logic fatal;
  input logic rb_ack;

  // previous cycles, reset like the unit so nothing spans a reset
  logic [STATE_W-1:0] state_prev;
  logic [STATE_W-1:0] state_prev2;
  logic start_up_prev;
  logic parity_bad_prev;
  logic rb_seen_prev;
  logic rb_seen_prev2;
  logic isolate_prev;
  logic mismatch_now_prev;
  logic mismatch_now_prev2;
  logic start_prev;
  logic drained_prev;
  logic restore_done_prev;
  logic fatal_cause_prev;
  logic run_prev;
  logic stop_prev;
  logic mismatch_prev;
  logic rb_ack_prev;
  logic restored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev         <= ST_STOPPED;
      state_prev2        <= ST_STOPPED;
      start_up_prev      <= 1'b0;
      parity_bad_prev    <= 1'b0;
      rb_seen_prev       <= 1'b0;
      rb_seen_prev2      <= 1'b0;
      isolate_prev       <= 1'b0;
      mismatch_now_prev  <= 1'b0;
      mismatch_now_prev2 <= 1'b0;
      start_prev         <= 1'b0;
      drained_prev       <= 1'b0;
      restore_done_prev  <= 1'b0;
      fatal_cause_prev   <= 1'b0;
      run_prev           <= 1'b0;
      stop_prev          <= 1'b0;
      mismatch_prev      <= 1'b0;
      rb_ack_prev        <= 1'b0;
      restored           <= 1'b0;
    end else begin
      state_prev         <= state;
      state_prev2        <= state_prev;
      start_up_prev      <= start_up;
      parity_bad_prev    <= parity_bad;
      rb_seen_prev       <= rb_seen;
      rb_seen_prev2      <= rb_seen_prev;
      isolate_prev       <= isolate_seen;
      mismatch_now_prev  <= mismatch_now;
      mismatch_now_prev2 <= mismatch_now_prev;
      start_prev         <= start;
      drained_prev       <= drained;
      restore_done_prev  <= restore_done;
      fatal_cause_prev   <= fatal_cause;
      run_prev           <= run;
      stop_prev          <= stop;
      mismatch_prev      <= mismatch;
      rb_ack_prev        <= rb_ack;
      // a restore pass since DRAIN was last entered
      if (state == ST_DRAIN && state_prev != ST_DRAIN) restored <= 1'b0;
      else if (state == ST_RESTORE && state_prev != ST_RESTORE) restored <= 1'b1;
    end
  end

  wire entered = state != state_prev;
  wire final_prev = state_prev inside {ST_ISOLATED, ST_FAILED};

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // handshake and fault lines
  a_ack_only_acked :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack == (state == ST_ACKED))
  else $error("rb_ack_o is %0d in state %0d", rb_ack, state);

  a_ack_falls_on_low :
  assert property (@(posedge clk) disable iff (!rst_n) rb_ack_prev && !rb_ack |->
                   !rb_seen_prev || state inside {ST_ISOLATED, ST_FAILED})
  else $error("rb_ack_o fell while rb_req_i was seen high");

  a_mismatch_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch |-> state == ST_FROZEN)
  else $error("mismatch_o high in state %0d", state);

  a_mismatch_rise_cause :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch && !mismatch_prev |->
                   state_prev == ST_FROZEN && state_prev2 == ST_RUN && mismatch_now_prev2 && !rb_seen_prev2)
  else $error("mismatch_o rose without a mismatch freeze one edge before");

  a_mismatch_rise_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev2 == ST_RUN && mismatch_now_prev2 && !rb_seen_prev2 && state_prev == ST_FROZEN &&
      state == ST_FROZEN |-> mismatch)
  else $error("mismatch_o did not rise one edge after a mismatch freeze");

  a_mismatch_holds :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch_prev && state == ST_FROZEN |-> mismatch)
  else $error("mismatch_o fell in FROZEN");

  a_fatal_failed :
  assert property (@(posedge clk) disable iff (!rst_n) fatal == (state == ST_FAILED))
  else $error("fatal_o is %0d in state %0d", fatal, state);

  // final states
  a_failed_stays :
  assert property (@(posedge clk) disable iff (!rst_n) state_prev == ST_FAILED |-> state == ST_FAILED)
  else $error("left FAILED for state %0d", state);

  a_isolated_stays :
  assert property (@(posedge clk) disable iff (!rst_n) state_prev == ST_ISOLATED |->
                   state == ST_ISOLATED || (state == ST_FAILED && parity_bad_prev))
  else $error("left ISOLATED for state %0d", state);

  a_parity_fails :
  assert property (@(posedge clk) disable iff (!rst_n) parity_bad_prev |-> state == ST_FAILED)
  else $error("state parity error did not enter FAILED");

  // every transition has its cause on the edge it happens
  a_enter_failed :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_FAILED |->
                   parity_bad_prev || (fatal_cause_prev && !final_prev))
  else $error("entered FAILED from state %0d without a cause", state_prev);

  a_enter_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_ISOLATED |->
                   isolate_prev && !final_prev && !fatal_cause_prev)
  else $error("entered ISOLATED from state %0d without pair_isolate_i", state_prev);

  a_isolate_wins :
  assert property (@(posedge clk) disable iff (!rst_n) isolate_prev && !final_prev |->
                   state inside {ST_ISOLATED, ST_FAILED})
  else $error("pair_isolate_i seen in state %0d but not isolated", state_prev);

  a_enter_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_FROZEN |->
                   state_prev == ST_RUN && (mismatch_now_prev || rb_seen_prev))
  else $error("entered FROZEN from state %0d without a cause", state_prev);

  a_enter_drain :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_DRAIN |->
                   (state_prev == ST_STOPPED && start_prev) || (state_prev == ST_FROZEN && rb_seen_prev))
  else $error("entered DRAIN from state %0d without a cause", state_prev);

  a_enter_restore :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_RESTORE |->
                   state_prev == ST_DRAIN && drained_prev && !restored)
  else
    $error(
        "entered RESTORE from state %0d, drained %0d, passes since DRAIN %0d",
        state_prev,
        drained_prev,
        restored
    );

  a_enter_acked :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_ACKED |->
                   state_prev == ST_RESTORE && restore_done_prev && !start_up_prev)
  else $error("entered ACKED from state %0d without a finished rollback pass", state_prev);

  a_enter_run :
  assert property (@(posedge clk) disable iff (!rst_n) entered && state == ST_RUN |->
                   (state_prev == ST_RESTORE && restore_done_prev && start_up_prev) ||
                   (state_prev == ST_ACKED && !rb_seen_prev))
  else $error("entered RUN from state %0d without a cause", state_prev);

  a_no_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_STOPPED |-> state_prev == ST_STOPPED)
  else $error("re-entered STOPPED from state %0d", state_prev);

  a_restore_ends :
  assert property (@(posedge clk) disable iff (!rst_n) state_prev == ST_RESTORE && restore_done_prev &&
                   !parity_bad_prev |-> state != ST_RESTORE)
  else $error("restore pass finished but RESTORE was not left");

  // sequencing outputs
  a_restore_level :
  assert property (@(posedge clk) disable iff (!rst_n) restore == (state == ST_RESTORE))
  else $error("restore_o is %0d in state %0d", restore, state);

  a_commit_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> state == ST_RUN)
  else $error("commit outside RUN");

  a_freeze_counts :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_mismatch ==
                   (state_prev == ST_RUN && mismatch_now_prev))
  else $error("freeze_mismatch_o disagrees with the mismatch checked in RUN");

  a_run_rises_with_state :
  assert property (@(posedge clk) disable iff (!rst_n) run && !run_prev |->
                   state == ST_RUN && state_prev != ST_RUN)
  else $error("run rose without entering RUN");

  a_run_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_RUN |-> run && !stop)
  else $error("RUN with run %0d and stop %0d", run, stop);

  a_run_until_stop :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> state == ST_RUN || stop)
  else $error("run high in state %0d without a stop", state);

  a_stop_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> run && state_prev == ST_RUN && state != ST_RUN)
  else $error("stop_o without leaving RUN, or with run low");

  a_stop_on_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) state_prev == ST_RUN && state != ST_RUN |-> stop)
  else $error("left RUN without stop_o");

  a_stop_lowers_run :
  assert property (@(posedge clk) disable iff (!rst_n) stop_prev |-> !run && !stop)
  else $error("run or stop high after the stop edge");

endmodule
