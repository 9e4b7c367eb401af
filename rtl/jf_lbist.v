module jf_lbist #(
    parameter integer NUM_CHAINS  = 32,
    parameter integer CHAIN_LEN_W = 10,
    parameter integer PATTERN_W   = 20
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // register access
    input  wire                  psel,
    input  wire                  penable,
    input  wire                  pwrite,
    input  wire [          11:0] paddr,
    input  wire [          31:0] pwdata,
    input  wire [           3:0] pstrb,
    input  wire [           2:0] pprot,
    output wire                  pready,
    output wire [          31:0] prdata,
    output wire                  pslverr,
    output wire                  irq_o,
    // circuit under test
    output wire                  cut_clk_o,
    output wire                  cut_test_mode_o,
    output wire                  cut_scan_en_o,
    output wire [NUM_CHAINS-1:0] cut_scan_in_o,
    input  wire [NUM_CHAINS-1:0] cut_scan_out_i,
    output wire                  cut_iso_o,
    output wire                  cut_rst_n_o,
    output wire                  test_req_o,
    input  wire                  test_ack_i,
    // fault lines
    output wire                  fail_o,
    output wire                  timeout_o,
    output wire                  error_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MISR_W = (NUM_CHAINS == 64) ? 64 : 32;

  wire                      rst_sync_n;
  wire                      reset_sync_err;

  wire [    LB_STATE_W-1:0] state;
  wire                      busy;
  wire [  LB_OUTCOME_W-1:0] outcome;
  wire                      session_done;
  wire                      run_start;
  wire                      missed;
  wire [      LB_INT_W-1:0] int_fault;

  wire                      start_cmd;
  wire                      abort_cmd;
  wire                      periodic;
  wire [   LB_PERIOD_W-1:0] period;
  wire [  LB_TIMEOUT_W-1:0] quiesce_timeout;
  wire [LB_SHIFT_DIV_W-1:0] shift_div;
  wire [LB_SE_SETTLE_W-1:0] se_settle;
  wire [  LB_CAPTURE_W-1:0] capture;
  wire [   CHAIN_LEN_W-1:0] chain_len;
  wire [     PATTERN_W-1:0] patterns;
  wire [     LB_PRPG_W-1:0] seed;
  wire [        MISR_W-1:0] signature;
  wire [    NUM_CHAINS-1:0] chain_mask;
  wire                      cfg_parity_err;
  wire                      clear_fail;
  wire                      clear_timeout;
  wire                      clear_error;

  wire                      seq_start;
  wire                      seq_stop;
  wire                      seq_clk_en;
  wire                      seq_done;
  wire                      prpg_step;
  wire                      prpg_load;
  wire                      sample;
  wire                      compact;
  wire                      misr_clear;
  wire [        MISR_W-1:0] misr;
  wire                      match;
  wire [     PATTERN_W-1:0] pattern_done;
  wire                      gate_en;

  jf_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n),
      .error_o(reset_sync_err)
  );

  jf_lbist_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W),
      .MISR_W     (MISR_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .state_i          (state),
      .busy_i           (busy),
      .outcome_i        (outcome),
      .fail_i           (fail_o),
      .timeout_i        (timeout_o),
      .error_i          (error_o),
      .session_done_i   (session_done),
      .run_start_i      (run_start),
      .missed_i         (missed),
      .int_fault_i      (int_fault),
      .misr_i           (misr),
      .pattern_done_i   (pattern_done),
      .start_cmd_o      (start_cmd),
      .abort_cmd_o      (abort_cmd),
      .periodic_o       (periodic),
      .period_o         (period),
      .quiesce_timeout_o(quiesce_timeout),
      .shift_div_o      (shift_div),
      .se_settle_o      (se_settle),
      .capture_o        (capture),
      .chain_len_o      (chain_len),
      .patterns_o       (patterns),
      .seed_o           (seed),
      .signature_o      (signature),
      .chain_mask_o     (chain_mask),
      .cfg_parity_err_o (cfg_parity_err),
      .clear_fail_o     (clear_fail),
      .clear_timeout_o  (clear_timeout),
      .clear_error_o    (clear_error),
      .irq_o            (irq_o)
  );

  jf_lbist_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .test_ack_i       (test_ack_i),
      .reset_sync_err_i (reset_sync_err),
      .start_cmd_i      (start_cmd),
      .abort_cmd_i      (abort_cmd),
      .periodic_i       (periodic),
      .period_i         (period),
      .quiesce_timeout_i(quiesce_timeout),
      .se_settle_i      (se_settle),
      .cfg_parity_err_i (cfg_parity_err),
      .clear_fail_i     (clear_fail),
      .clear_timeout_i  (clear_timeout),
      .clear_error_i    (clear_error),
      .match_i          (match),
      .seq_done_i       (seq_done),
      .seq_clk_en_i     (seq_clk_en),
      .seq_start_o      (seq_start),
      .seq_stop_o       (seq_stop),
      .prpg_load_o      (prpg_load),
      .misr_clear_o     (misr_clear),
      .gate_en_o        (gate_en),
      .cut_test_mode_o  (cut_test_mode_o),
      .cut_iso_o        (cut_iso_o),
      .cut_rst_n_o      (cut_rst_n_o),
      .test_req_o       (test_req_o),
      .state_o          (state),
      .busy_o           (busy),
      .outcome_o        (outcome),
      .fail_o           (fail_o),
      .timeout_o        (timeout_o),
      .error_o          (error_o),
      .session_done_o   (session_done),
      .run_start_o      (run_start),
      .missed_o         (missed),
      .int_fault_o      (int_fault)
  );

  jf_lbist_seq #(
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .shift_div_i   (shift_div),
      .se_settle_i   (se_settle),
      .capture_i     (capture),
      .chain_len_i   (chain_len),
      .patterns_i    (patterns),
      .start_i       (seq_start),
      .stop_i        (seq_stop),
      .clk_en_o      (seq_clk_en),
      .scan_en_o     (cut_scan_en_o),
      .prpg_step_o   (prpg_step),
      .sample_o      (sample),
      .compact_o     (compact),
      .done_o        (seq_done),
      .pattern_done_o(pattern_done)
  );

  jf_lbist_prpg #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_prpg (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .seed_i   (seed),
      .load_i   (prpg_load),
      .step_i   (prpg_step),
      .scan_in_o(cut_scan_in_o)
  );

  jf_lbist_misr #(
      .NUM_CHAINS(NUM_CHAINS),
      .MISR_W    (MISR_W)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .scan_out_i (cut_scan_out_i),
      .sample_i   (sample),
      .mask_i     (chain_mask),
      .clear_i    (misr_clear),
      .compact_i  (compact),
      .signature_i(signature),
      .misr_o     (misr),
      .match_o    (match)
  );

  // the scan-mode force of the gate is not used, the CUT is tested from here
  jf_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (cut_clk_o)
  );

endmodule
