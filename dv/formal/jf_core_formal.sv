module jf_core_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        fatal_req_i,
    input logic        int_occ_i,
    input logic        nospare_i,
    input logic        internal_i,
    input logic        alarm_en_i,
    input logic [23:0] alarm_timeout_i,
    input logic        alarm_ack_i,
    input logic        rst_req_en_i,
    input logic [23:0] rst_timeout_i,
    input logic        rst_ack_s_i,
    input logic        err_mode_i,
    input logic [23:0] err_period_i,
    input logic [23:0] err_min_i,
    input logic        release_i,
    input logic        err_ack_s_i,
    input logic        test_mismatch_i
);

  `include "jf_defs.vh"

  // small timers keep the reachable state shallow
  localparam int MIN_MAX = 4;
  localparam int ALARM_MAX = 4;
  localparam int RST_MAX = 4;
  localparam int PERIOD_MAX = 6;
  localparam int RUN_W = 32;

  logic                   err_out_n_o;
  logic                   rst_req_o;
  logic                   mismatch_o;
  logic                   vote_err_o;
  logic                   fatal_o;
  logic                   asserted_o;
  logic                   release_pending_o;
  logic                   ack_seen_o;
  logic                   alarm_armed_o;
  logic                   alarm_pending_o;
  logic [RST_STATE_W-1:0] rst_state_o;
  logic                   rst_done_o;
  logic                   rst_timeout_o;

  jf_core u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fatal_req_i      (fatal_req_i),
      .int_occ_i        (int_occ_i),
      .nospare_i        (nospare_i),
      .internal_i       (internal_i),
      .alarm_en_i       (alarm_en_i),
      .alarm_timeout_i  (alarm_timeout_i),
      .alarm_ack_i      (alarm_ack_i),
      .rst_req_en_i     (rst_req_en_i),
      .rst_timeout_i    (rst_timeout_i),
      .rst_ack_s_i      (rst_ack_s_i),
      .err_mode_i       (err_mode_i),
      .err_period_i     (err_period_i),
      .err_min_i        (err_min_i),
      .release_i        (release_i),
      .err_ack_s_i      (err_ack_s_i),
      .test_mismatch_i  (test_mismatch_i),
      .err_out_n_o      (err_out_n_o),
      .rst_req_o        (rst_req_o),
      .mismatch_o       (mismatch_o),
      .vote_err_o       (vote_err_o),
      .fatal_o          (fatal_o),
      .asserted_o       (asserted_o),
      .release_pending_o(release_pending_o),
      .ack_seen_o       (ack_seen_o),
      .alarm_armed_o    (alarm_armed_o),
      .alarm_pending_o  (alarm_pending_o),
      .rst_state_o      (rst_state_o),
      .rst_done_o       (rst_done_o),
      .rst_timeout_o    (rst_timeout_o)
  );

  function automatic logic [RUN_W-1:0] saturate_inc(input logic [RUN_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  // legal configuration, free to change on any cycle
  always @* begin
    assume (rst_n == !first);
    assume (alarm_timeout_i >= 1 && alarm_timeout_i <= ALARM_MAX);
    assume (rst_timeout_i >= 1 && rst_timeout_i <= RST_MAX);
    assume (err_period_i >= 2 && err_period_i <= PERIOD_MAX && !err_period_i[0]);
    assume (err_min_i <= MIN_MAX);
  end

  // a fatal condition as presented to the first copy
  logic fatal_cond;
  assign fatal_cond = fatal_req_i | nospare_i | internal_i | u_dut.u_reaction_a.expire;

  // history
  logic               asserted_prev;
  logic               asserted_prev2;
  logic               err_out_prev;
  logic               ack_prev;
  logic               relp_prev;
  logic               relp_prev2;
  logic               mismatch_prev;
  logic               mismatch_prev2;
  logic               test_mismatch_prev;
  logic [        2:0] fatal_hist;
  logic [TIMER_W-1:0] min_prev;
  logic [TIMER_W-1:0] min_prev2;
  logic               rst_req_prev;
  logic               rst_ack_prev;

  // reference acknowledge tracking, from the port and the asserted state only
  logic               seen_acc_q;
  logic               seen_ref;
  logic               seen_prev;
  logic               seen_prev2;
  logic               ack_rise;
  logic               start_now;
  logic               release_edge;
  logic               pin_rise;

  // consecutive cycles asserted and consecutive cycles with the pin low
  logic [  RUN_W-1:0] run_q;
  logic [  RUN_W-1:0] run_now;
  logic [  RUN_W-1:0] low_q;
  logic [  RUN_W-1:0] low_now;

  // acknowledge seen high while the reset request was up
  logic               rst_flag_q;
  logic               rst_flag;
  logic               rst_req_rise;

  // a reload has happened since reset
  logic               reloaded_q;

  assign ack_rise = err_ack_s_i & ~ack_prev;
  assign start_now = asserted_o & ~asserted_prev;
  assign seen_ref = ~start_now & seen_acc_q;
  assign release_edge = asserted_prev & ~asserted_o;
  assign pin_rise = err_out_n_o & ~err_out_prev;
  assign run_now = asserted_o ? saturate_inc(run_q) : '0;
  assign low_now = err_out_n_o ? '0 : saturate_inc(low_q);
  assign rst_req_rise = rst_req_o & ~rst_req_prev;
  assign rst_flag = ~rst_req_rise & rst_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asserted_prev      <= 1'b1;
      asserted_prev2     <= 1'b1;
      err_out_prev       <= 1'b0;
      ack_prev           <= 1'b0;
      relp_prev          <= 1'b0;
      relp_prev2         <= 1'b0;
      mismatch_prev      <= 1'b0;
      mismatch_prev2     <= 1'b0;
      test_mismatch_prev <= 1'b0;
      fatal_hist         <= '0;
      min_prev           <= '0;
      min_prev2          <= '0;
      rst_req_prev       <= 1'b0;
      rst_ack_prev       <= 1'b0;
      seen_acc_q         <= 1'b0;
      seen_prev          <= 1'b0;
      seen_prev2         <= 1'b0;
      run_q              <= '0;
      low_q              <= '0;
      rst_flag_q         <= 1'b0;
      reloaded_q         <= 1'b0;
    end else begin
      asserted_prev      <= asserted_o;
      asserted_prev2     <= asserted_prev;
      err_out_prev       <= err_out_n_o;
      ack_prev           <= err_ack_s_i;
      relp_prev          <= release_pending_o;
      relp_prev2         <= relp_prev;
      mismatch_prev      <= mismatch_o;
      mismatch_prev2     <= mismatch_prev;
      test_mismatch_prev <= test_mismatch_i;
      fatal_hist         <= {fatal_hist[1:0], fatal_cond};
      min_prev           <= err_min_i;
      min_prev2          <= min_prev;
      rst_req_prev       <= rst_req_o;
      rst_ack_prev       <= rst_ack_s_i;
      seen_acc_q         <= seen_ref | ack_rise;
      seen_prev          <= seen_ref;
      seen_prev2         <= seen_prev;
      run_q              <= run_now;
      low_q              <= low_now;
      rst_flag_q         <= rst_flag | (rst_req_o & rst_ack_s_i);
      reloaded_q         <= reloaded_q | mismatch_o;
    end
  end

  always @* begin
    if (rst_n) begin
      // release of the asserted state
      if (release_edge) begin
        p_release_no_fatal : assert (!fatal_hist[0] && !mismatch_prev);
        p_release_after_ack_rise : assert (seen_prev);
        p_release_requested : assert (relp_prev);
        p_release_min_time : assert (run_q >= RUN_W'(min_prev));
      end

      // the pin
      p_pin_high_released : assert (!err_out_n_o || !asserted_prev);
      if (pin_rise && asserted_prev2) begin
        p_pin_rise_no_fatal : assert (!fatal_hist[1] && !mismatch_prev2);
        p_pin_rise_after_ack_rise : assert (seen_prev2);
        p_pin_rise_requested : assert (relp_prev2);
        p_pin_low_min_time : assert (low_q >= RUN_W'(min_prev2));
      end
      p_fatal_reaches_pin : assert (!fatal_hist[2] || !err_out_n_o);
      p_reload_drives_pin : assert (!mismatch_prev || !err_out_n_o);

      // comparator reload
      if (mismatch_prev && !test_mismatch_prev) begin
        p_copies_equal_after_reload : assert (u_dut.state_a == u_dut.state_b);
      end

      // reset request, four-phase order
      p_rst_req_rise_ack_low : assert (!rst_req_rise || !rst_ack_prev);
      p_rst_req_fall_ack_high :
      assert (!(rst_req_prev && !rst_req_o) || rst_ack_prev || rst_timeout_o);
      p_rst_done_after_ack : assert (!rst_done_o || (rst_flag && !rst_ack_prev));

      // invariants that make the properties inductive
      p_rst_req_state : assert (rst_req_o == (rst_state_o == RST_REQ));
      p_rst_drop_flag : assert (rst_state_o != RST_DROP || rst_flag);
      p_seen_replicas : assert (&u_dut.seen_q || ~|u_dut.seen_q);
      p_ack_replicas : assert (u_dut.ack_prev_q == {3{ack_prev}});
      p_seen_reference : assert (!u_dut.seen_vote || seen_ref);
      p_min_count_run : assert (!asserted_o || run_now >= RUN_W'(u_dut.u_errout_a.min_count_q));
      p_low_run : assert (!asserted_prev || low_now >= run_q);
    end
  end

  // reachability of the interesting cases
  always @* begin
    if (rst_n) begin
      c_release : cover (release_edge);
      c_pin_rise_after_min : cover (pin_rise && asserted_prev2 && min_prev2 == MIN_MAX);
      c_release_after_reload : cover (release_edge && reloaded_q);
      c_reload_equal : cover (mismatch_prev && !test_mismatch_prev);
      c_rst_done : cover (rst_done_o);
      c_rst_timeout : cover (rst_timeout_o);
      c_alarm_expiry : cover (u_dut.u_reaction_a.expire && release_pending_o);
    end
  end

endmodule
