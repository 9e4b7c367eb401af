module jf_core_formal #(
    parameter bit FREE_RESET = 1'b0
) (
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
    input logic        err_ack_i,
    input logic        test_mismatch_i
);

  `include "jf_defs.vh"

  // small timers keep the reachable state shallow
  localparam int MIN_MAX = 4;
  localparam int ALARM_MAX = 4;
  localparam int RST_MAX = 4;
  localparam int PERIOD_MAX = 6;
  localparam int RUN_W = 8;

  logic                   err_ack_s;
  logic                   err_out_n_o;
  logic                   rst_req_o;
  logic                   mismatch_o;
  logic                   vote_err_o;
  logic                   fatal_o;
  logic                   asserted_o;
  logic                   release_o;
  logic                   release_pending_o;
  logic                   ack_seen_o;
  logic                   alarm_armed_o;
  logic                   alarm_pending_o;
  logic [RST_STATE_W-1:0] rst_state_o;
  logic                   rst_done_o;
  logic                   rst_timeout_o;

  // the acknowledge enters through the synchronizer of the top level
  logic                   ack_sync_error;

  jf_ack_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_i    (err_ack_i),
      .level_o(err_ack_s),
      .error_o(ack_sync_error)
  );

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
      .err_ack_s_i      (err_ack_s),
      .test_mismatch_i  (test_mismatch_i),
      .err_out_n_o      (err_out_n_o),
      .rst_req_o        (rst_req_o),
      .mismatch_o       (mismatch_o),
      .vote_err_o       (vote_err_o),
      .fatal_o          (fatal_o),
      .asserted_o       (asserted_o),
      .release_o        (release_o),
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

  // reset in the first step only, or with FREE_RESET also in any later step
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  logic asserted_prev;
  logic asserted_prev2;
  logic mode_prev;
  logic [TIMER_W-1:0] period_prev;

  // Mode and period change only into a cycle that follows an asserted one,
  // which is what the register file enforces for ERR_CFG and ERR_PERIOD.
  always @* begin
    if (FREE_RESET) begin
      assume (!first || !rst_n);
    end else begin
      assume (rst_n == !first);
    end
    assume (alarm_timeout_i >= 1 && alarm_timeout_i <= ALARM_MAX);
    assume (rst_timeout_i >= 1 && rst_timeout_i <= RST_MAX);
    assume (err_period_i >= 2 && err_period_i <= PERIOD_MAX && !err_period_i[0]);
    assume (err_min_i <= MIN_MAX);
    if (rst_n && !asserted_prev) begin
      assume (err_mode_i == mode_prev && err_period_i == period_prev);
    end
  end

  // alarm reference: armed, pending and the cycles since the alarm was armed
  logic               ref_armed;
  logic               ref_pending;
  logic [  RUN_W-1:0] ref_age;
  logic               ref_expire;
  logic               ref_steady_q;
  logic               ref_steady;
  logic [TIMER_W-1:0] timeout_prev;

  assign ref_expire = ref_armed && ref_age >= RUN_W'(alarm_timeout_i);
  assign ref_steady = (ref_age == RUN_W'(1)) || (ref_steady_q && alarm_timeout_i == timeout_prev);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_armed    <= 1'b0;
      ref_pending  <= 1'b0;
      ref_age      <= '0;
      ref_steady_q <= 1'b0;
      timeout_prev <= '0;
    end else begin
      timeout_prev <= alarm_timeout_i;
      ref_steady_q <= ref_steady;
      if (mismatch_o || !alarm_en_i || ref_expire) begin
        ref_armed   <= 1'b0;
        ref_pending <= 1'b0;
        ref_age     <= '0;
      end else if (ref_armed && alarm_ack_i) begin
        if (ref_pending || int_occ_i) begin
          ref_pending <= 1'b0;
          ref_age     <= RUN_W'(1);
        end else begin
          ref_armed <= 1'b0;
          ref_age   <= '0;
        end
      end else if (ref_armed) begin
        ref_age <= saturate_inc(ref_age);
        if (int_occ_i) ref_pending <= 1'b1;
      end else if (int_occ_i) begin
        ref_armed <= 1'b1;
        ref_age   <= RUN_W'(1);
      end
    end
  end

  // every fatal condition, and those of either copy
  logic fatal_cond;
  logic fatal_any;
  assign fatal_cond = fatal_req_i | nospare_i | internal_i | ref_expire;
  assign fatal_any  = u_dut.fatal_set_a | u_dut.fatal_set_b;

  // acknowledge reference from the port: a rise counts only when the port
  // was sampled low after reset, and it is counted four edges later
  logic ack_port_prev;
  logic ack_rise_port;
  logic [2:0] ack_rise_delay;
  logic ack_rise;
  logic [2:0] ack_fill;
  logic ack_level_prev;
  logic ack_s_prev;
  logic seen_acc_q;
  logic seen_ref;
  logic start_now;
  logic release_edge;

  assign ack_rise_port = err_ack_i & ~ack_port_prev;
  assign ack_rise = ack_rise_delay[2];
  assign start_now = asserted_o & ~asserted_prev;
  assign release_edge = asserted_prev & ~asserted_o;
  assign seen_ref = ~start_now & ~release_edge & seen_acc_q;

  // release request reference: a write while asserted, cancelled by any
  // fatal condition, a reload or the release
  logic req_acc_q;
  logic req_ref;
  assign req_ref = ~release_edge & req_acc_q;

  // history
  logic               pin_prev;
  logic               mismatch_prev;
  logic               mismatch_prev2;
  logic               test_mismatch_prev;
  logic [        2:0] fatal_hist;
  logic [        2:0] fatal_any_hist;
  logic [TIMER_W-1:0] min_prev;
  logic [TIMER_W-1:0] min_prev2;
  logic               seen_prev;
  logic               seen_prev2;
  logic               req_prev;
  logic               req_prev2;
  logic               rst_req_prev;
  logic               rst_ack_prev;
  logic               reloaded_q;

  // consecutive cycles asserted, with the pin low, and at one pin level
  logic [  RUN_W-1:0] run_q;
  logic [  RUN_W-1:0] run_now;
  logic [  RUN_W-1:0] low_q;
  logic [  RUN_W-1:0] low_now;
  logic [  RUN_W-1:0] level_q;
  logic [  RUN_W-1:0] level_now;

  // acknowledge seen high while the reset request was up
  logic               rst_flag_q;
  logic               rst_flag;
  logic               rst_req_rise;

  assign run_now = asserted_o ? saturate_inc(run_q) : '0;
  assign low_now = err_out_n_o ? '0 : saturate_inc(low_q);
  assign level_now = (err_out_n_o != pin_prev) ? RUN_W'(1) : saturate_inc(level_q);
  assign rst_req_rise = rst_req_o & ~rst_req_prev;
  assign rst_flag = ~rst_req_rise & rst_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asserted_prev      <= 1'b1;
      asserted_prev2     <= 1'b1;
      mode_prev          <= 1'b0;
      period_prev        <= '0;
      ack_port_prev      <= 1'b1;
      ack_rise_delay     <= '0;
      ack_fill           <= '0;
      ack_level_prev     <= 1'b1;
      ack_s_prev         <= 1'b0;
      seen_acc_q         <= 1'b0;
      req_acc_q          <= 1'b0;
      pin_prev           <= 1'b0;
      mismatch_prev      <= 1'b0;
      mismatch_prev2     <= 1'b0;
      test_mismatch_prev <= 1'b0;
      fatal_hist         <= '0;
      fatal_any_hist     <= '0;
      min_prev           <= '0;
      min_prev2          <= '0;
      seen_prev          <= 1'b0;
      seen_prev2         <= 1'b0;
      req_prev           <= 1'b0;
      req_prev2          <= 1'b0;
      rst_req_prev       <= 1'b0;
      rst_ack_prev       <= 1'b0;
      reloaded_q         <= 1'b0;
      run_q              <= '0;
      low_q              <= '0;
      level_q            <= '0;
      rst_flag_q         <= 1'b0;
    end else begin
      asserted_prev      <= asserted_o;
      asserted_prev2     <= asserted_prev;
      mode_prev          <= err_mode_i;
      period_prev        <= err_period_i;
      ack_port_prev      <= err_ack_i;
      ack_rise_delay     <= {ack_rise_delay[1:0], ack_rise_port};
      ack_fill           <= {ack_fill[1:0], 1'b1};
      ack_level_prev     <= err_ack_s | ~ack_fill[2];
      ack_s_prev         <= err_ack_s;
      seen_acc_q         <= seen_ref | ack_rise;
      req_acc_q          <= ~fatal_any & ~mismatch_o & (req_ref | (release_i & asserted_o));
      pin_prev           <= err_out_n_o;
      mismatch_prev      <= mismatch_o;
      mismatch_prev2     <= mismatch_prev;
      test_mismatch_prev <= test_mismatch_i;
      fatal_hist         <= {fatal_hist[1:0], fatal_cond};
      fatal_any_hist     <= {fatal_any_hist[1:0], fatal_any};
      min_prev           <= err_min_i;
      min_prev2          <= min_prev;
      seen_prev          <= seen_ref;
      seen_prev2         <= seen_prev;
      req_prev           <= req_ref;
      req_prev2          <= req_prev;
      rst_req_prev       <= rst_req_o;
      rst_ack_prev       <= rst_ack_s_i;
      reloaded_q         <= reloaded_q | mismatch_o;
      run_q              <= run_now;
      low_q              <= low_now;
      level_q            <= level_now;
      rst_flag_q         <= rst_flag | (rst_req_o & rst_ack_s_i);
    end
  end

  logic pin_rise;
  logic pin_fall;
  logic after_assertion;
  logic toggling_span;
  logic [TIMER_W-1:0] half_prev;

  assign pin_rise = err_out_n_o & ~pin_prev;
  assign pin_fall = ~err_out_n_o & pin_prev;
  assign after_assertion = pin_rise && asserted_prev2;
  assign toggling_span = !asserted_prev && !asserted_prev2 && mode_prev && !mismatch_prev;
  assign half_prev = {1'b0, period_prev[TIMER_W-1:1]};

  always @* begin
    if (rst_n) begin
      // release of the first copy
      if (release_edge) begin
        p_release_requested : assert (req_prev);
        p_release_after_ack_rise : assert (seen_prev);
        p_release_min_time : assert (run_q >= RUN_W'(min_prev));
        p_release_no_fatal : assert (!fatal_hist[0] && !mismatch_prev);
      end

      // the pin
      p_pin_high_released : assert (!err_out_n_o || !asserted_prev);
      if (after_assertion) begin
        p_pin_rise_requested : assert (req_prev2);
        p_pin_rise_after_ack_rise : assert (seen_prev2);
        p_pin_low_min_time : assert (low_q >= RUN_W'(min_prev2));
        p_pin_rise_no_fatal : assert (!fatal_hist[1] && !mismatch_prev2);
      end

      // a fatal condition presented at E3 holds the pin low at E6, and in
      // static mode a released pin falls only then or after a reload
      p_fatal_reaches_pin : assert (!fatal_hist[2] || !err_out_n_o);
      p_reload_drives_pin : assert (!mismatch_prev || !err_out_n_o);
      if (pin_fall && !mode_prev) begin
        p_pin_fall_cause : assert (fatal_any_hist[2] || mismatch_prev);
      end

      // released phases in toggling mode last exactly half the period
      if (toggling_span && err_out_n_o != pin_prev) begin
        p_toggle_phase : assert (level_q == RUN_W'(half_prev));
      end
      if (toggling_span) begin
        p_toggle_phase_bound : assert (level_now <= RUN_W'(half_prev));
      end

      // alarm expiry at exactly the programmed count
      p_alarm_expire : assert (u_dut.u_reaction_a.expire == ref_expire);
      p_alarm_armed : assert (alarm_armed_o == ref_armed);
      if (ref_armed && ref_steady) begin
        p_alarm_on_count : assert (ref_expire == (ref_age == RUN_W'(alarm_timeout_i)));
        p_alarm_age_bound : assert (ref_age <= RUN_W'(alarm_timeout_i));
      end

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
      p_sync_pipeline : assert (u_ack_sync.u_chain_a.stage1_q == (ack_port_prev & ack_fill[0]));
      p_sync_chains :
      assert (u_ack_sync.u_chain_a.stage1_q == u_ack_sync.u_chain_b.stage1_q &&
              u_ack_sync.u_chain_a.stage2_q == u_ack_sync.u_chain_b.stage2_q &&
              u_ack_sync.held_a_q == u_ack_sync.held_b_q);
      p_sync_quiet : assert (!ack_sync_error);
      p_seen_replicas : assert (&u_dut.seen_q || ~|u_dut.seen_q);
      p_ack_replicas : assert (u_dut.ack_prev_q == {3{ack_level_prev}});
      p_fill_replicas :
      assert (u_dut.sync_started_q == {3{ack_fill[0]}} && u_dut.sync_filled_q == {3{ack_fill[1]}} &&
              u_dut.sync_ready_q == {3{ack_fill[2]}});
      p_rise_counted : assert ((err_ack_s & ~ack_level_prev) == ack_rise);
      p_seen_reference : assert (!u_dut.seen_vote || seen_ref);
      p_request_reference : assert (!release_pending_o || req_ref);
      p_alarm_pending : assert (alarm_pending_o == ref_pending);
      p_alarm_age_max : assert (!ref_armed || ref_age <= RUN_W'(ALARM_MAX));
      p_alarm_count : assert (!ref_armed || u_dut.u_reaction_a.alarm_count_q == TIMER_W'(ref_age));
      p_fatal_copies : assert (u_dut.fatal_set_a == u_dut.fatal_set_b || mismatch_o);
      p_min_count_run :
      assert (!asserted_o || run_now == '1 || TIMER_W'(run_now) >= u_dut.u_errout_a.min_count_q);
      p_low_run : assert (!asserted_prev || low_now >= run_q);
      if (!asserted_o && !asserted_prev && mode_prev) begin
        p_toggle_count :
        assert (u_dut.u_errout_a.toggle_count_q == ((u_dut.u_errout_a.phase_q == err_out_n_o) ?
            TIMER_W'(level_now) : '0));
      end
    end
  end

  // a reset after the first step, kept through later resets
  logic reset_again = 1'b0;
  always @(posedge clk) reset_again <= reset_again | (!first && !rst_n);

  // reachability of the interesting cases
  always @* begin
    if (rst_n) begin
      c_release : cover (release_edge);
      c_pin_rise_after_min : cover (after_assertion && min_prev2 == MIN_MAX);
      c_release_after_reload : cover (release_edge && reloaded_q);
      c_reload_equal : cover (mismatch_prev && !test_mismatch_prev);
      c_rst_done : cover (rst_done_o);
      c_rst_timeout : cover (rst_timeout_o);
      c_alarm_expiry : cover (ref_expire && ref_age == RUN_W'(ALARM_MAX));
      c_alarm_rearm_expiry : cover (ref_expire && ref_steady && alarm_ack_i);
      c_toggle_phase : cover (toggling_span && err_out_n_o != pin_prev && half_prev == 3);
      c_fatal_pin_fall : cover (pin_fall && !mode_prev && fatal_hist[2]);
      c_release_after_reset : cover (release_edge && reset_again);
    end
  end

endmodule
