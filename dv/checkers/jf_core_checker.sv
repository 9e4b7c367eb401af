module jf_core_checker (
    clk,
    rst_n,
    alarm_en_i,
    alarm_timeout_i,
    alarm_ack_i,
    rst_timeout_i,
    rst_ack_s_i,
    err_mode_i,
    err_period_i,
    err_min_i,
    err_ack_s_i,
    test_mismatch_i,
    err_out_n_o,
    rst_req_o,
    mismatch_o,
    vote_err_o,
    fatal_o,
    asserted_o,
    release_pending_o,
    ack_seen_o,
    alarm_armed_o,
    alarm_pending_o,
    rst_state_o,
    rst_done_o,
    rst_timeout_o,
    fatal_set,
    release_now,
    pin_a,
    pin_b,
    asserted_b,
    alarm_count,
    copies_equal,
    seen_replicas,
    ack_prev_replicas,
    sync_started_replicas,
    sync_filled_replicas,
    sync_ready_replicas
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VOTES = 3;

  input logic clk;
  input logic rst_n;
  input logic alarm_en_i;
  input logic [TIMER_W-1:0] alarm_timeout_i;
  input logic alarm_ack_i;
  input logic [TIMER_W-1:0] rst_timeout_i;
  input logic rst_ack_s_i;
  input logic err_mode_i;
  input logic [TIMER_W-1:0] err_period_i;
  input logic [TIMER_W-1:0] err_min_i;
  input logic err_ack_s_i;
  input logic test_mismatch_i;
  input logic err_out_n_o;
  input logic rst_req_o;
  input logic mismatch_o;
  input logic vote_err_o;
  input logic fatal_o;
  input logic asserted_o;
  input logic release_pending_o;
  input logic ack_seen_o;
  input logic alarm_armed_o;
  input logic alarm_pending_o;
  input logic [RST_STATE_W-1:0] rst_state_o;
  input logic rst_done_o;
  input logic rst_timeout_o;
  input logic fatal_set;
  input logic release_now;
  input logic pin_a;
  input logic pin_b;
  input logic asserted_b;
  input logic [TIMER_W-1:0] alarm_count;
  input logic copies_equal;
  input logic [VOTES-1:0] seen_replicas;
  input logic [VOTES-1:0] ack_prev_replicas;
  input logic [VOTES-1:0] sync_started_replicas;
  input logic [VOTES-1:0] sync_filled_replicas;
  input logic [VOTES-1:0] sync_ready_replicas;


  // reference timers, counted from what the outputs show
  logic [           31:0] cycle_q;
  logic [           31:0] arm_cycle_q;
  logic [           31:0] handshake_cycle_q;
  logic                   handshake_clean_q;
  logic [           31:0] asserted_run_q;
  logic                   armed_prev_q;
  logic                   ack_prev_q;
  logic [RST_STATE_W-1:0] rst_state_prev_q;
  logic [           31:0] pin_run_q;
  logic                   pin_run_valid_q;
  logic                   pin_prev_q;
  logic                   asserted_prev_q;
  logic                   asserted_b_prev_q;
  logic                   mismatch_prev_q;
  logic                   reloaded_q;
  logic                   settled;
  logic                   released_mode_q;
  logic [    TIMER_W-1:0] released_period_q;

  // acknowledge rises counted from the synchronized level after reset
  logic                   ack_real;
  logic                   ack_low_prev_q;
  logic                   ack_rise;
  logic                   seen_clear;
  logic                   seen_ref;
  logic                   seen_acc_q;

  logic                   rearm;
  logic                   handshake_start;
  logic                   waiting;
  logic                   complete;
  logic                   toggle_change;
  logic [           31:0] alarm_age;
  logic [           31:0] handshake_age;
  logic                   handshake_clean;
  logic [    TIMER_W-2:0] half_period;

  assign rearm = alarm_armed_o & (~armed_prev_q | ack_prev_q);
  assign waiting = (rst_state_o == RST_WAIT_LOW) | (rst_state_o == RST_REQ) |
      (rst_state_o == RST_DROP);
  assign handshake_start = waiting & (rst_state_prev_q == RST_IDLE);
  assign complete = (rst_state_o == RST_DROP) & ~rst_ack_s_i;
  assign alarm_age = rearm ? 32'd1 : cycle_q - arm_cycle_q + 32'd1;
  assign handshake_age = handshake_start ? 32'd1 : cycle_q - handshake_cycle_q + 32'd1;
  assign handshake_clean = handshake_start | handshake_clean_q;
  assign half_period = err_period_i[TIMER_W-1:1];

  // the synchronized level in cycles 0 and 1 is the synchronizer reset value
  assign ack_real = cycle_q >= 32'd3;
  assign ack_rise = err_ack_s_i & ack_low_prev_q;
  // A change in one copy alone comes from an upset and may or may not clear the
  // flag, so the reference clears only on a change in both and stays a superset.
  assign seen_clear = (asserted_o != asserted_prev_q) & (asserted_b != asserted_b_prev_q);
  assign seen_ref = seen_acc_q & ~seen_clear;

  // copies equal, and neither compared nor reloaded on the last edge
  assign settled = copies_equal & ~mismatch_o & ~mismatch_prev_q;

  // pin changes of the first copy while released
  assign toggle_change = (pin_a != pin_prev_q) & ~asserted_prev_q & ~asserted_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      arm_cycle_q <= '0;
      handshake_cycle_q <= '0;
      handshake_clean_q <= 1'b0;
      asserted_run_q <= '0;
      armed_prev_q <= 1'b0;
      ack_prev_q <= 1'b0;
      rst_state_prev_q <= RST_IDLE;
      pin_run_q <= '0;
      pin_run_valid_q <= 1'b0;
      pin_prev_q <= 1'b0;
      asserted_prev_q <= 1'b1;
      asserted_b_prev_q <= 1'b1;
      mismatch_prev_q <= 1'b0;
      reloaded_q <= 1'b0;
      released_mode_q <= 1'b0;
      released_period_q <= '0;
      ack_low_prev_q <= 1'b0;
      seen_acc_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      armed_prev_q <= alarm_armed_o;
      ack_prev_q <= alarm_ack_i;
      rst_state_prev_q <= rst_state_o;
      pin_prev_q <= pin_a;
      asserted_prev_q <= asserted_o;
      asserted_b_prev_q <= asserted_b;
      mismatch_prev_q <= mismatch_o;
      reloaded_q <= reloaded_q | mismatch_o;
      ack_low_prev_q <= ack_real & ~err_ack_s_i;
      seen_acc_q <= seen_ref | ack_rise;

      if (asserted_prev_q & ~asserted_o) begin
        released_mode_q   <= err_mode_i;
        released_period_q <= err_period_i;
      end

      if (rearm) arm_cycle_q <= cycle_q;

      if (handshake_start) begin
        handshake_cycle_q <= cycle_q;
        handshake_clean_q <= ~mismatch_o;
      end else if (mismatch_o) begin
        handshake_clean_q <= 1'b0;
      end

      if (asserted_o)
        asserted_run_q <= (asserted_run_q == '1) ? asserted_run_q : asserted_run_q + 32'd1;
      else asserted_run_q <= '0;

      if (asserted_o) begin
        pin_run_valid_q <= 1'b0;
      end else if (toggle_change) begin
        pin_run_valid_q <= err_mode_i;
        pin_run_q <= 32'd1;
      end else begin
        pin_run_q <= pin_run_q + 32'd1;
      end
    end
  end

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // pin
  a_pin_and :
  assert property (@(posedge clk) disable iff (!rst_n) err_out_n_o == (pin_a & pin_b));

  a_pin_low_after_asserted :
  assert property (@(posedge clk) disable iff (!rst_n) asserted_o |=> !pin_a);

  a_fatal_reaches_pin :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_set |-> ##3 !err_out_n_o);

  a_pin_rise_released :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(err_out_n_o) |-> !$past(asserted_o));

  a_pin_rise_release_conditions :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      err_out_n_o
  ) && $past(
      asserted_o, 2
  ) |-> !$past(
      fatal_o
  ) && !$past(
      fatal_set, 2
  ) && $past(
      ack_seen_o, 2
  ) && $past(
      release_pending_o, 2
  ) && !$past(
      mismatch_o, 2
  ));

  a_minimum_time :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      asserted_o
  ) |-> asserted_run_q >= 32'($past(
      err_min_i
  )));

  a_setting_held_released :
  assert property (@(posedge clk) disable iff (!rst_n) !asserted_o && !asserted_prev_q |->
                   err_mode_i == released_mode_q && err_period_i == released_period_q);

  a_toggle_half_period :
  assert property (@(posedge clk) disable iff (!rst_n) pin_run_valid_q && toggle_change |->
                   pin_run_q == 32'(half_period));

  // release
  a_release_needs_seen :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |->
                   ack_seen_o && release_pending_o && !fatal_set && !mismatch_o);

  a_release_pending_asserted :
  assert property (@(posedge clk) disable iff (!rst_n) release_pending_o |-> asserted_o);

  a_seen_needs_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ack_seen_o
  ) |-> $past(
      err_ack_s_i
  ) && $past(
      ack_low_prev_q
  ));

  a_release_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> seen_ref);

  a_seen_reference :
  assert property (@(posedge clk) disable iff (!rst_n) ack_seen_o |-> seen_ref);

  a_no_seen_before_filled :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_q <= 32'd4 |-> !ack_seen_o);

  a_fatal_holds_assertion :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_o && !release_now |=> asserted_o);

  // alarm
  a_alarm_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !alarm_armed_o |->
                   alarm_count == '0 && !alarm_pending_o);

  a_alarm_expires_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) alarm_armed_o && alarm_en_i && !mismatch_o &&
                   alarm_age >= 32'(alarm_timeout_i) |=> !alarm_armed_o && fatal_o);

  a_alarm_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) alarm_armed_o && alarm_en_i && !mismatch_o &&
                   !alarm_ack_i && alarm_age < 32'(alarm_timeout_i) |=> alarm_armed_o);

  // reset request handshake
  a_rst_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rst_state_o <= RST_DONE);

  // An upset in the first copy reaches rst_req_o before the reload can act, and
  // the reload may load REQ with the request low, which then waits for its timeout.
  a_rst_req_in_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !reloaded_q |->
                   rst_req_o == (rst_state_o == RST_REQ));

  a_rst_req_only_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) settled && rst_req_o |->
                   rst_state_o == RST_REQ);

  a_rst_req_rise_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_req_o) |-> !$past(rst_ack_s_i));

  a_rst_req_fall_ack_high :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rst_req_o
  ) |-> $past(
      rst_ack_s_i
  ) || rst_timeout_o);

  a_rst_done_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_done_o |-> $past(
      rst_state_o
  ) == RST_DROP && !$past(
      rst_ack_s_i
  ) && rst_state_o == RST_DONE);

  a_rst_done_timeout_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rst_done_o && rst_timeout_o));

  a_rst_timeout_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && handshake_clean && !mismatch_o &&
                   !complete && handshake_age >= 32'(rst_timeout_i) |=>
                   rst_timeout_o && rst_state_o == RST_DONE && !rst_req_o);

  a_rst_timeout_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && handshake_clean && !mismatch_o &&
                   handshake_age < 32'(rst_timeout_i) |=> !rst_timeout_o);

  // comparator and reload
  a_mismatch_suppressed :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch_o |=> !mismatch_o);

  a_copies_equal_after_reload :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mismatch_o
  ) && !$past(
      test_mismatch_i
  ) |-> copies_equal);

  a_reload_state :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch_o |=>
                   fatal_o && asserted_o && !pin_a && !release_pending_o && !alarm_armed_o);

  // voted flags
  a_vote_detect :
  assert property (@(posedge clk) disable iff (!rst_n) ((seen_replicas != '0) &&
                   (seen_replicas != '1)) || ((ack_prev_replicas != '0) &&
                   (ack_prev_replicas != '1)) || ((sync_started_replicas != '0) &&
                   (sync_started_replicas != '1)) || ((sync_filled_replicas != '0) &&
                   (sync_filled_replicas != '1)) || ((sync_ready_replicas != '0) &&
                   (sync_ready_replicas != '1)) |=> vote_err_o);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_now);
  c_reload_released :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_o && !asserted_o);
  c_alarm_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(alarm_armed_o) && fatal_o);
  c_rst_done :
  cover property (@(posedge clk) disable iff (!rst_n) rst_done_o);
  c_rst_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rst_timeout_o);
  c_rst_wait_low :
  cover property (@(posedge clk) disable iff (!rst_n) rst_state_o == RST_WAIT_LOW);
  c_ack_high_from_reset :
  cover property (@(posedge clk) disable iff (!rst_n) cycle_q == 32'd3 && err_ack_s_i);
  c_toggle :
  cover property (@(posedge clk) disable iff (!rst_n) pin_run_valid_q && toggle_change);

endmodule
