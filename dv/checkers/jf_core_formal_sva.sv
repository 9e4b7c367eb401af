module jf_core_formal_sva (
    clk,
    rst_n,
    fatal_req_i,
    int_occ_i,
    nospare_i,
    internal_i,
    alarm_en_i,
    alarm_timeout_i,
    alarm_ack_i,
    rst_ack_s_i,
    err_mode_i,
    err_period_i,
    err_min_i,
    release_i,
    err_ack_s_i,
    test_mismatch_i,
    err_out_n_o,
    rst_req_o,
    mismatch_o,
    asserted_o,
    release_pending_o,
    ack_seen_o,
    alarm_armed_o,
    rst_state_o,
    rst_done_o,
    rst_timeout_o,
    expire,
    fatal_set_a,
    fatal_set_b,
    copies_differ,
    vote_disagree
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RUN_W = 32;

  input logic clk;
  input logic rst_n;
  input logic fatal_req_i;
  input logic int_occ_i;
  input logic nospare_i;
  input logic internal_i;
  input logic alarm_en_i;
  input logic [TIMER_W-1:0] alarm_timeout_i;
  input logic alarm_ack_i;
  input logic rst_ack_s_i;
  input logic err_mode_i;
  input logic [TIMER_W-1:0] err_period_i;
  input logic [TIMER_W-1:0] err_min_i;
  input logic release_i;
  input logic err_ack_s_i;
  input logic test_mismatch_i;
  input logic err_out_n_o;
  input logic rst_req_o;
  input logic mismatch_o;
  input logic asserted_o;
  input logic release_pending_o;
  input logic ack_seen_o;
  input logic alarm_armed_o;
  input logic [RST_STATE_W-1:0] rst_state_o;
  input logic rst_done_o;
  input logic rst_timeout_o;
  input logic expire;
  input logic fatal_set_a;
  input logic fatal_set_b;
  input logic copies_differ;
  input logic vote_disagree;

  function automatic logic [RUN_W-1:0] saturate_inc(input logic [RUN_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // An upset in the core shows at once as a copy difference or a split vote.
  // The properties describe fault-free operation, so they stop there until
  // reset. A self-test flip and the cycle after a detection are not upsets.
  logic test_mismatch_prev;
  logic upset_now;
  logic upset_q;
  logic upset;

  assign upset_now = vote_disagree | (copies_differ & ~test_mismatch_prev & ~mismatch_o);
  assign upset = upset_q | upset_now;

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

  // acknowledge reference: the previous level reads 1 on the first three edges
  // after reset, so only a rise sampled after reset counts
  logic [2:0] ack_fill;
  logic       ack_level_prev;
  logic       ack_rise;
  logic       seen_acc_q;
  logic       seen_ref;
  logic       asserted_prev;
  logic       asserted_prev2;
  logic       start_now;
  logic       release_edge;

  assign ack_rise = err_ack_s_i & ~ack_level_prev;
  assign start_now = asserted_o & ~asserted_prev;
  assign release_edge = asserted_prev & ~asserted_o;
  assign seen_ref = ~start_now & ~release_edge & seen_acc_q;

  // release request reference
  logic req_acc_q;
  logic req_ref;
  logic fatal_any;
  logic fatal_cond;

  assign req_ref = ~release_edge & req_acc_q;
  assign fatal_any = fatal_set_a | fatal_set_b;
  assign fatal_cond = fatal_req_i | nospare_i | internal_i | ref_expire;

  // history
  logic               pin_prev;
  logic               mode_prev;
  logic [TIMER_W-1:0] period_prev;
  logic               mismatch_prev;
  logic               mismatch_prev2;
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
  logic [  RUN_W-1:0] run_q;
  logic [  RUN_W-1:0] run_now;
  logic [  RUN_W-1:0] low_q;
  logic [  RUN_W-1:0] low_now;
  logic [  RUN_W-1:0] level_q;
  logic [  RUN_W-1:0] level_now;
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
      test_mismatch_prev <= 1'b0;
      upset_q            <= 1'b0;
      ref_armed          <= 1'b0;
      ref_pending        <= 1'b0;
      ref_age            <= '0;
      ref_steady_q       <= 1'b0;
      timeout_prev       <= '0;
      ack_fill           <= '0;
      ack_level_prev     <= 1'b1;
      seen_acc_q         <= 1'b0;
      asserted_prev      <= 1'b1;
      asserted_prev2     <= 1'b1;
      req_acc_q          <= 1'b0;
      pin_prev           <= 1'b0;
      mode_prev          <= 1'b0;
      period_prev        <= '0;
      mismatch_prev      <= 1'b0;
      mismatch_prev2     <= 1'b0;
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
      run_q              <= '0;
      low_q              <= '0;
      level_q            <= '0;
      rst_flag_q         <= 1'b0;
    end else begin
      test_mismatch_prev <= test_mismatch_i;
      upset_q            <= upset;
      if (upset_now && !upset_q)
        $display("%m: upset detected at %0t, checks off until reset", $time);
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
      ack_fill       <= {ack_fill[1:0], 1'b1};
      ack_level_prev <= err_ack_s_i | ~ack_fill[2];
      seen_acc_q     <= seen_ref | ack_rise;
      asserted_prev  <= asserted_o;
      asserted_prev2 <= asserted_prev;
      req_acc_q      <= ~fatal_any & ~mismatch_o & (req_ref | (release_i & asserted_o));
      pin_prev       <= err_out_n_o;
      mode_prev      <= err_mode_i;
      period_prev    <= err_period_i;
      mismatch_prev  <= mismatch_o;
      mismatch_prev2 <= mismatch_prev;
      fatal_hist     <= {fatal_hist[1:0], fatal_cond};
      fatal_any_hist <= {fatal_any_hist[1:0], fatal_any};
      min_prev       <= err_min_i;
      min_prev2      <= min_prev;
      seen_prev      <= seen_ref;
      seen_prev2     <= seen_prev;
      req_prev       <= req_ref;
      req_prev2      <= req_prev;
      rst_req_prev   <= rst_req_o;
      rst_ack_prev   <= rst_ack_s_i;
      run_q          <= run_now;
      low_q          <= low_now;
      level_q        <= level_now;
      rst_flag_q     <= rst_flag | (rst_req_o & rst_ack_s_i);
    end
  end

  logic               pin_rise;
  logic               pin_fall;
  logic               after_assertion;
  logic               toggling_span;
  logic [TIMER_W-1:0] half_prev;

  assign pin_rise = err_out_n_o & ~pin_prev;
  assign pin_fall = ~err_out_n_o & pin_prev;
  assign after_assertion = pin_rise && asserted_prev2;
  assign toggling_span = !asserted_prev && !asserted_prev2 && mode_prev && !mismatch_prev;
  assign half_prev = {1'b0, period_prev[TIMER_W-1:1]};

  default clocking cb @(posedge clk);
  endclocking

  // the disable condition reads the asynchronous reset as a plain level
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // release of the first copy
  a_release_requested :
  assert property (upset || !release_edge || req_prev);

  a_release_after_ack_rise :
  assert property (upset || !release_edge || seen_prev);

  a_release_min_time :
  assert property (upset || !release_edge || run_q >= RUN_W'(min_prev));

  a_release_no_fatal :
  assert property (upset || !release_edge || (!fatal_hist[0] && !mismatch_prev));

  // the pin
  a_pin_high_released :
  assert property (upset || !err_out_n_o || !asserted_prev);

  a_pin_rise_requested :
  assert property (upset || !after_assertion || req_prev2);

  a_pin_rise_after_ack_rise :
  assert property (upset || !after_assertion || seen_prev2);

  a_pin_low_min_time :
  assert property (upset || !after_assertion || low_q >= RUN_W'(min_prev2));

  a_pin_rise_no_fatal :
  assert property (upset || !after_assertion || (!fatal_hist[1] && !mismatch_prev2));

  // a fatal condition at E3 holds the pin low at E6, and in static mode a
  // released pin falls only then or after a reload
  a_fatal_reaches_pin :
  assert property (upset || !fatal_hist[2] || !err_out_n_o);

  a_reload_drives_pin :
  assert property (upset || !mismatch_prev || !err_out_n_o);

  a_pin_fall_cause :
  assert property (upset || !(pin_fall && !mode_prev) || fatal_any_hist[2] || mismatch_prev);

  // pin settings stay fixed while released, and released phases last half the period
  a_setting_fixed_released :
  assert property (upset || asserted_prev || (err_mode_i == mode_prev && err_period_i == period_prev));

  a_toggle_phase :
  assert property (upset || !(toggling_span && err_out_n_o != pin_prev) ||
                   level_q == RUN_W'(half_prev));

  a_toggle_phase_bound :
  assert property (upset || !toggling_span || level_now <= RUN_W'(half_prev));

  // alarm expiry at exactly the programmed count
  a_alarm_expire :
  assert property (upset || expire == ref_expire);

  a_alarm_armed :
  assert property (upset || alarm_armed_o == ref_armed);

  a_alarm_on_count :
  assert property (upset || !(ref_armed && ref_steady) ||
                   ref_expire == (ref_age == RUN_W'(alarm_timeout_i)));

  a_alarm_age_bound :
  assert property (upset || !(ref_armed && ref_steady) || ref_age <= RUN_W'(alarm_timeout_i));

  // the acknowledge flag and the release request against their references
  a_seen_reference :
  assert property (upset || !ack_seen_o || seen_ref);

  a_request_reference :
  assert property (upset || !release_pending_o || req_ref);

  // A reload leaves the copies equal. The detection that would mask this
  // failure as an upset is left out here.
  a_copies_equal_after_reload :
  assert property (upset_q || vote_disagree || !(mismatch_prev && !test_mismatch_prev) ||
                   !copies_differ);

  // reset request, four-phase order
  a_rst_req_rise_ack_low :
  assert property (upset || !rst_req_rise || !rst_ack_prev);

  a_rst_req_fall_ack_high :
  assert property (upset || !(rst_req_prev && !rst_req_o) || rst_ack_prev || rst_timeout_o);

  a_rst_done_after_ack :
  assert property (upset || !rst_done_o || (rst_flag && !rst_ack_prev));

  a_rst_drop_after_ack :
  assert property (upset || rst_state_o != RST_DROP || rst_flag);

endmodule
