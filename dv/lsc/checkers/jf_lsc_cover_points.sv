module jf_lsc_cover_points (
    clk,
    rst_n,
    state,
    cause,
    rb_seen,
    isolate_seen,
    mismatch,
    in_hold,
    replay_go,
    replay_fill,
    scrub_read,
    scrub_single,
    scrub_stale,
    commit_word,
    store_full,
    write_waiting,
    same_word_hold,
    write_passed,
    stray_response,
    syndrome_capture,
    syndrome_clear
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [STATE_W-1:0] state;
  input logic [FATAL_W-1:0] cause;
  input logic rb_seen;
  input logic isolate_seen;
  input logic mismatch;
  input logic in_hold;
  input logic replay_go;
  input logic replay_fill;
  input logic scrub_read;
  input logic scrub_single;
  input logic scrub_stale;
  input logic commit_word;
  input logic store_full;
  input logic write_waiting;
  input logic same_word_hold;
  input logic write_passed;
  input logic stray_response;
  input logic syndrome_capture;
  input logic syndrome_clear;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // previous state, and whether the pair has restarted from a rollback
  logic out_of_reset;
  logic [STATE_W-1:0] state_prev;
  logic [FATAL_W-1:0] cause_prev;
  logic restarted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      state_prev <= ST_STOPPED;
      cause_prev <= '0;
      restarted <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      state_prev   <= state;
      cause_prev   <= cause;
      if (state_prev == ST_ACKED && state == ST_RUN) restarted <= 1'b1;
    end
  end

  // A state is entered on its first cycle. STOPPED is entered only from
  // reset, so the first cycle after reset counts as its entry.
  logic [7:0] entered;

  always_comb begin
    entered = '0;
    if (!out_of_reset || state != state_prev) entered[state] = 1'b1;
  end

  logic moved;
  logic [FATAL_W-1:0] cause_new;

  assign moved = out_of_reset && state != state_prev;
  assign cause_new = cause & ~cause_prev;

  // every recovery state entered
  cp_enter_stopped :
  cover property (entered[ST_STOPPED]);

  cp_enter_run :
  cover property (entered[ST_RUN]);

  cp_enter_frozen :
  cover property (entered[ST_FROZEN]);

  cp_enter_drain :
  cover property (entered[ST_DRAIN]);

  cp_enter_restore :
  cover property (entered[ST_RESTORE]);

  cp_enter_acked :
  cover property (entered[ST_ACKED]);

  cp_enter_isolated :
  cover property (entered[ST_ISOLATED]);

  cp_enter_failed :
  cover property (entered[ST_FAILED]);

  // every fatal cause recorded
  cp_cause_ecc :
  cover property (cause_new[CAUSE_ECC]);

  cp_cause_queue_parity :
  cover property (cause_new[CAUSE_QUEUE_PARITY]);

  cp_cause_state_parity :
  cover property (cause_new[CAUSE_STATE_PARITY]);

  cp_cause_replay :
  cover property (cause_new[CAUSE_REPLAY]);

  cp_cause_reset_sync :
  cover property (cause_new[CAUSE_RESET_SYNC]);

  cp_cause_queue_control :
  cover property (cause_new[CAUSE_QUEUE_CONTROL]);

  cp_cause_request_parity :
  cover property (cause_new[CAUSE_REQUEST_PARITY]);

  cp_cause_port_parity :
  cover property (cause_new[CAUSE_PORT_PARITY]);

  cp_cause_read_parity :
  cover property (cause_new[CAUSE_READ_PARITY]);

  cp_cause_config_parity :
  cover property (cause_new[CAUSE_CONFIG_PARITY]);

  cp_cause_restore_parity :
  cover property (cause_new[CAUSE_RESTORE_PARITY]);

  cp_cause_control_parity :
  cover property (cause_new[CAUSE_CONTROL_PARITY]);

  // transitions, named by the state left and the state entered
  cp_stopped_drain :
  cover property (moved && state_prev == ST_STOPPED && state == ST_DRAIN);

  cp_run_frozen_mismatch :
  cover property (state == ST_RUN && mismatch && !rb_seen && !isolate_seen);

  cp_run_frozen_request :
  cover property (state == ST_RUN && rb_seen && !mismatch && !isolate_seen);

  // a mismatch checked on the edge rb_req_i is seen
  cp_run_frozen_both :
  cover property (state == ST_RUN && rb_seen && mismatch && !isolate_seen);

  cp_recurrence :
  cover property (restarted && state == ST_RUN && mismatch);

  cp_frozen_drain :
  cover property (moved && state_prev == ST_FROZEN && state == ST_DRAIN);

  cp_drain_restore :
  cover property (moved && state_prev == ST_DRAIN && state == ST_RESTORE);

  // a drain that waits for the bus
  cp_drain_wait :
  cover property (out_of_reset && state_prev == ST_DRAIN && state == ST_DRAIN);

  // a device read that issued before the stop, answered during the drain
  cp_drain_replay_fill :
  cover property (state == ST_DRAIN && replay_fill);

  cp_restore_run :
  cover property (moved && state_prev == ST_RESTORE && state == ST_RUN);

  cp_restore_acked :
  cover property (moved && state_prev == ST_RESTORE && state == ST_ACKED);

  cp_acked_run :
  cover property (moved && state_prev == ST_ACKED && state == ST_RUN);

  cp_stopped_isolated :
  cover property (moved && state_prev == ST_STOPPED && state == ST_ISOLATED);

  cp_run_isolated :
  cover property (moved && state_prev == ST_RUN && state == ST_ISOLATED);

  cp_frozen_isolated :
  cover property (moved && state_prev == ST_FROZEN && state == ST_ISOLATED);

  cp_drain_isolated :
  cover property (moved && state_prev == ST_DRAIN && state == ST_ISOLATED);

  cp_restore_isolated :
  cover property (moved && state_prev == ST_RESTORE && state == ST_ISOLATED);

  cp_acked_isolated :
  cover property (moved && state_prev == ST_ACKED && state == ST_ISOLATED);

  // only a state parity error leaves ISOLATED
  cp_isolated_failed :
  cover property (moved && state_prev == ST_ISOLATED && state == ST_FAILED);

  // other causes are recorded in ISOLATED but change no state
  cp_isolated_cause :
  cover property (state_prev == ST_ISOLATED && state == ST_ISOLATED && |cause_new);

  // the rollback handshake is ignored in STOPPED and ISOLATED
  cp_stopped_request :
  cover property (state == ST_STOPPED && rb_seen);

  cp_isolated_request :
  cover property (state == ST_ISOLATED && rb_seen);

  // device read replay and the zero hold after the restart
  cp_replay_answer :
  cover property (replay_go);

  cp_hold_in_run :
  cover property (state == ST_RUN && in_hold);

  // scrub write-back cancelled by a commit of its word on the read edge, and
  // by a commit of any word on the write-back edge
  cp_scrub_cancel_same_word :
  cover property (scrub_read && scrub_single && scrub_stale);

  cp_scrub_cancel_commit :
  cover property (scrub_read && scrub_single && !scrub_stale && commit_word);

  // store queue and same-word hold
  cp_store_full :
  cover property (store_full);

  cp_store_full_write_waiting :
  cover property (store_full && write_waiting);

  cp_same_word_hold :
  cover property (same_word_hold);

  cp_same_word_hold_full :
  cover property (same_word_hold && store_full);

  // a cleared write that lost the port to a read
  cp_write_passed :
  cover property (write_passed);

  // a system response with no read outstanding
  cp_stray_response :
  cover property (stray_response);

  // a SYNDROME clear on the edge a mismatch is captured
  cp_syndrome_clear_capture :
  cover property (syndrome_capture && syndrome_clear);

endmodule

bind jf_lsc jf_lsc_cover_points u_cover_points (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .state           (state),
    .cause           (cause),
    .rb_seen         (u_ctrl.rb_seen),
    .isolate_seen    (u_ctrl.isolate_seen),
    .mismatch        (u_ctrl.mismatch),
    .in_hold         (in_hold),
    .replay_go       (u_bus.replay_go),
    .replay_fill     (u_bus.u_reads.fill),
    .scrub_read      (u_ckpt.read_scrub_q),
    .scrub_single    (u_ckpt.word_single),
    .scrub_stale     (u_ckpt.read_stale_q),
    .commit_word     (u_ckpt.commit_word),
    .store_full      (u_bus.store_count_q == u_bus.COUNT_FULL),
    .write_waiting   (u_bus.buf_valid && u_bus.buf_write),
    .same_word_hold  (u_bus.buf_hold),
    .write_passed    (u_bus.write_first_q),
    .stray_response  (sys_rsp_valid_i && !u_bus.u_reads.take),
    .syndrome_capture(u_regs.capture),
    .syndrome_clear  (u_regs.clear_syndrome)
);
