module jf_mutant_lbist_regs_env #(
    parameter integer NUM_CHAINS = 8,
    parameter integer CHAIN_LEN_W = 6,
    parameter integer PATTERN_W = 8
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready_o,
    prdata_o,
    pslverr_o,
    state_i,
    busy_i,
    outcome_i,
    fail_i,
    timeout_i,
    error_i,
    session_done_i,
    run_start_i,
    missed_i,
    int_fault_i,
    misr_i,
    pattern_done_i,
    start_cmd_o,
    abort_cmd_o,
    periodic_o,
    period_o,
    quiesce_timeout_o,
    shift_div_o,
    se_settle_o,
    capture_o,
    chain_len_o,
    patterns_o,
    seed_o,
    signature_o,
    chain_mask_o,
    cfg_parity_err_o,
    clear_fail_o,
    clear_timeout_o,
    clear_error_o,
    irq_o,
    observed_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MISR_W = 32;
  localparam integer WORD_SEL_W = 5;
  localparam integer XFER_W = 2;
  localparam [XFER_W-1:0] XFER_READ_WAIT = 2'd2;
  localparam integer PAR_W = 10;
  localparam integer OBSERVED_W = XFER_W + 2 + 32 + WORD_SEL_W + 1 + 32 + WORD_SEL_W + 5 + 2 +
      LB_SHIFT_DIV_W + LB_SE_SETTLE_W + LB_CAPTURE_W + CHAIN_LEN_W + PATTERN_W + LB_PRPG_W + 32 +
      NUM_CHAINS + LB_PERIOD_W + LB_TIMEOUT_W + LB_EV_W + PAR_W + 2 + 3 * LB_COUNT_W + LB_INT_W +
      1;

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready_o;
  output wire [31:0] prdata_o;
  output wire pslverr_o;
  input wire [LB_STATE_W-1:0] state_i;
  input wire busy_i;
  input wire [LB_OUTCOME_W-1:0] outcome_i;
  input wire fail_i;
  input wire timeout_i;
  input wire error_i;
  input wire session_done_i;
  input wire run_start_i;
  input wire missed_i;
  input wire [LB_INT_W-1:0] int_fault_i;
  input wire [MISR_W-1:0] misr_i;
  input wire [PATTERN_W-1:0] pattern_done_i;
  output wire start_cmd_o;
  output wire abort_cmd_o;
  output wire periodic_o;
  output wire [LB_PERIOD_W-1:0] period_o;
  output wire [LB_TIMEOUT_W-1:0] quiesce_timeout_o;
  output wire [LB_SHIFT_DIV_W-1:0] shift_div_o;
  output wire [LB_SE_SETTLE_W-1:0] se_settle_o;
  output wire [LB_CAPTURE_W-1:0] capture_o;
  output wire [CHAIN_LEN_W-1:0] chain_len_o;
  output wire [PATTERN_W-1:0] patterns_o;
  output wire [LB_PRPG_W-1:0] seed_o;
  output wire [MISR_W-1:0] signature_o;
  output wire [NUM_CHAINS-1:0] chain_mask_o;
  output wire cfg_parity_err_o;
  output wire clear_fail_o;
  output wire clear_timeout_o;
  output wire clear_error_o;
  output wire irq_o;
  output wire [OBSERVED_W-1:0] observed_o;

  // The proof starts in reset, and the register is the only one with an
  // initial value.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // driven from the registers inside the unit by the eqy script
  wire [XFER_W-1:0] peek_xfer;
  wire peek_pready;
  wire peek_pslverr;
  wire [31:0] peek_prdata;
  wire [WORD_SEL_W-1:0] peek_rd_word;
  wire peek_read_bad;
  wire [31:0] peek_wr_data;
  wire [WORD_SEL_W-1:0] peek_wr_word;
  wire peek_wr;
  wire peek_start_cmd;
  wire peek_abort_cmd;
  wire peek_wr_parity;
  wire peek_cmd_parity;
  wire peek_periodic;
  wire peek_lock;
  wire [LB_SHIFT_DIV_W-1:0] peek_shift_div;
  wire [LB_SE_SETTLE_W-1:0] peek_se_settle;
  wire [LB_CAPTURE_W-1:0] peek_capture;
  wire [CHAIN_LEN_W-1:0] peek_chain_len;
  wire [PATTERN_W-1:0] peek_patterns;
  wire [LB_PRPG_W-1:0] peek_seed;
  wire [31:0] peek_signature_lo;
  wire [NUM_CHAINS-1:0] peek_chain_mask_lo;
  wire [LB_PERIOD_W-1:0] peek_period;
  wire [LB_TIMEOUT_W-1:0] peek_quiesce_timeout;
  wire [LB_EV_W-1:0] peek_irq_enable;
  wire [PAR_W-1:0] peek_parity;
  wire peek_parity_err;
  wire peek_done;
  wire [LB_COUNT_W-1:0] peek_run_count;
  wire [LB_COUNT_W-1:0] peek_fail_count;
  wire [LB_COUNT_W-1:0] peek_missed_count;
  wire [LB_INT_W-1:0] peek_intfault;
  wire peek_irq;

  wire read_wait;

  // The read word and its error flag are read only in the wait state of a
  // read, so they are compared there alone.
  assign read_wait = peek_xfer == XFER_READ_WAIT;

  assign observed_o = {
    peek_xfer,
    peek_pready,
    peek_pslverr,
    peek_prdata,
    peek_rd_word & {WORD_SEL_W{read_wait}},
    peek_read_bad & read_wait,
    peek_wr_data,
    peek_wr_word,
    peek_wr,
    peek_start_cmd,
    peek_abort_cmd,
    peek_wr_parity,
    peek_cmd_parity,
    peek_periodic,
    peek_lock,
    peek_shift_div,
    peek_se_settle,
    peek_capture,
    peek_chain_len,
    peek_patterns,
    peek_seed,
    peek_signature_lo,
    peek_chain_mask_lo,
    peek_period,
    peek_quiesce_timeout,
    peek_irq_enable,
    peek_parity,
    peek_parity_err,
    peek_done,
    peek_run_count,
    peek_fail_count,
    peek_missed_count,
    peek_intfault,
    peek_irq
  };

  jf_lbist_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W),
      .MISR_W     (MISR_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n & started),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready_o),
      .prdata           (prdata_o),
      .pslverr          (pslverr_o),
      .state_i          (state_i),
      .busy_i           (busy_i),
      .outcome_i        (outcome_i),
      .fail_i           (fail_i),
      .timeout_i        (timeout_i),
      .error_i          (error_i),
      .session_done_i   (session_done_i),
      .run_start_i      (run_start_i),
      .missed_i         (missed_i),
      .int_fault_i      (int_fault_i),
      .misr_i           (misr_i),
      .pattern_done_i   (pattern_done_i),
      .start_cmd_o      (start_cmd_o),
      .abort_cmd_o      (abort_cmd_o),
      .periodic_o       (periodic_o),
      .period_o         (period_o),
      .quiesce_timeout_o(quiesce_timeout_o),
      .shift_div_o      (shift_div_o),
      .se_settle_o      (se_settle_o),
      .capture_o        (capture_o),
      .chain_len_o      (chain_len_o),
      .patterns_o       (patterns_o),
      .seed_o           (seed_o),
      .signature_o      (signature_o),
      .chain_mask_o     (chain_mask_o),
      .cfg_parity_err_o (cfg_parity_err_o),
      .clear_fail_o     (clear_fail_o),
      .clear_timeout_o  (clear_timeout_o),
      .clear_error_o    (clear_error_o),
      .irq_o            (irq_o)
  );

endmodule
