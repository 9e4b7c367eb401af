module jf_mutant_lbist_ctrl_env #(
    parameter integer COUNT_WHEN_READ = 0
) (
    clk,
    rst_n,
    test_ack_i,
    reset_sync_err_i,
    start_cmd_i,
    abort_cmd_i,
    periodic_i,
    period_i,
    quiesce_timeout_i,
    se_settle_i,
    cfg_parity_err_i,
    clear_fail_i,
    clear_timeout_i,
    clear_error_i,
    match_i,
    seq_done_i,
    seq_clk_en_i,
    seq_start_o,
    seq_stop_o,
    prpg_load_o,
    misr_clear_o,
    gate_en_o,
    cut_test_mode_o,
    cut_iso_o,
    cut_rst_n_o,
    test_req_o,
    state_o,
    busy_o,
    outcome_o,
    fail_o,
    timeout_o,
    error_o,
    session_done_o,
    run_start_o,
    missed_o,
    int_fault_o,
    observed_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OBSERVED_W = LB_STATE_W + 3 + LB_SE_SETTLE_W + LB_TIMEOUT_W + LB_HB_W +
      LB_HB_COUNT_W + LB_PERIOD_W + 13 + LB_OUTCOME_W + LB_INT_W + 5 + 4;

  input wire clk;
  input wire rst_n;
  input wire test_ack_i;
  input wire reset_sync_err_i;
  input wire start_cmd_i;
  input wire abort_cmd_i;
  input wire periodic_i;
  input wire [LB_PERIOD_W-1:0] period_i;
  input wire [LB_TIMEOUT_W-1:0] quiesce_timeout_i;
  input wire [LB_SE_SETTLE_W-1:0] se_settle_i;
  input wire cfg_parity_err_i;
  input wire clear_fail_i;
  input wire clear_timeout_i;
  input wire clear_error_i;
  input wire match_i;
  input wire seq_done_i;
  input wire seq_clk_en_i;
  output wire seq_start_o;
  output wire seq_stop_o;
  output wire prpg_load_o;
  output wire misr_clear_o;
  output wire gate_en_o;
  output wire cut_test_mode_o;
  output wire cut_iso_o;
  output wire cut_rst_n_o;
  output wire test_req_o;
  output wire [LB_STATE_W-1:0] state_o;
  output wire busy_o;
  output wire [LB_OUTCOME_W-1:0] outcome_o;
  output wire fail_o;
  output wire timeout_o;
  output wire error_o;
  output wire session_done_o;
  output wire run_start_o;
  output wire missed_o;
  output wire [LB_INT_W-1:0] int_fault_o;
  output wire [OBSERVED_W-1:0] observed_o;

  // The proof starts in reset, and these registers are the only ones with an
  // initial value. PERIODIC and PERIOD hold their reset values until the
  // first edge out of reset, as the register file holds them. A mutated reset
  // value differs until that edge, so the registers are compared from the
  // cycle after it.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire unit_rst_n = rst_n & started;

  // out of reset for a whole cycle, so the registers have been clocked
  reg  live_q = 1'b0;
  always @(posedge clk) live_q <= unit_rst_n;

  wire live = unit_rst_n & live_q;

  // driven from the registers inside the unit by the eqy script
  wire [LB_STATE_W-1:0] peek_state;
  wire peek_state_parity;
  wire [LB_SE_SETTLE_W-1:0] peek_count;
  wire peek_aborted;
  wire [LB_TIMEOUT_W-1:0] peek_elapsed;
  wire peek_req;
  wire [LB_HB_W-1:0] peek_hb;
  wire [LB_HB_COUNT_W-1:0] peek_hb_count;
  wire peek_timer_on;
  wire [LB_PERIOD_W-1:0] peek_remaining;
  wire peek_at_one;
  wire peek_gate;
  wire peek_test_mode;
  wire peek_iso;
  wire peek_cut_rst_n;
  wire peek_load;
  wire [LB_OUTCOME_W-1:0] peek_outcome;
  wire peek_fail;
  wire peek_timeout;
  wire peek_error;
  wire peek_session_done;
  wire peek_run_start;
  wire peek_missed;
  wire [LB_INT_W-1:0] peek_int_fault;
  wire [4:0] peek_ack_held;
  wire [3:0] peek_ack_chains;

  wire [OBSERVED_W-1:0] registers;
  wire count_read;

  // The remaining count is reloaded on every edge while the timer is off, so
  // it is compared only while the timer runs.
  assign observed_o = registers & {OBSERVED_W{live}};

  // With COUNT_WHEN_READ set, the settle count is compared only in SETUP and
  // COMPARE, the two states that read it, because it runs down in every other.
  assign count_read = (COUNT_WHEN_READ == 0) | (peek_state == LB_ST_SETUP) |
      (peek_state == LB_ST_COMPARE);

  assign registers = {
    peek_state,
    peek_state_parity,
    peek_count & {LB_SE_SETTLE_W{count_read}},
    peek_aborted,
    peek_elapsed,
    peek_req,
    peek_hb,
    peek_hb_count,
    peek_timer_on,
    peek_remaining & {LB_PERIOD_W{peek_timer_on}},
    peek_at_one,
    peek_gate,
    peek_test_mode,
    peek_iso,
    peek_cut_rst_n,
    peek_load,
    peek_outcome,
    peek_fail,
    peek_timeout,
    peek_error,
    peek_session_done,
    peek_run_start,
    peek_missed,
    peek_int_fault,
    peek_ack_held,
    peek_ack_chains
  };

  jf_lbist_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .test_ack_i       (test_ack_i),
      .reset_sync_err_i (reset_sync_err_i),
      .start_cmd_i      (start_cmd_i),
      .abort_cmd_i      (abort_cmd_i),
      .periodic_i       (periodic_i & live),
      .period_i         (period_i & {LB_PERIOD_W{live}}),
      .quiesce_timeout_i(quiesce_timeout_i),
      .se_settle_i      (se_settle_i),
      .cfg_parity_err_i (cfg_parity_err_i),
      .clear_fail_i     (clear_fail_i),
      .clear_timeout_i  (clear_timeout_i),
      .clear_error_i    (clear_error_i),
      .match_i          (match_i),
      .seq_done_i       (seq_done_i),
      .seq_clk_en_i     (seq_clk_en_i),
      .seq_start_o      (seq_start_o),
      .seq_stop_o       (seq_stop_o),
      .prpg_load_o      (prpg_load_o),
      .misr_clear_o     (misr_clear_o),
      .gate_en_o        (gate_en_o),
      .cut_test_mode_o  (cut_test_mode_o),
      .cut_iso_o        (cut_iso_o),
      .cut_rst_n_o      (cut_rst_n_o),
      .test_req_o       (test_req_o),
      .state_o          (state_o),
      .busy_o           (busy_o),
      .outcome_o        (outcome_o),
      .fail_o           (fail_o),
      .timeout_o        (timeout_o),
      .error_o          (error_o),
      .session_done_o   (session_done_o),
      .run_start_o      (run_start_o),
      .missed_o         (missed_o),
      .int_fault_o      (int_fault_o)
  );

endmodule
