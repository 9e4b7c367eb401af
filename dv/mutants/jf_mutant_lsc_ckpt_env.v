module jf_mutant_lsc_ckpt_env #(
    parameter integer STATE_WORDS = 16
) (
    clk,
    rst_n,
    commit_i,
    chk_ret_valid_i,
    chk_ret_wr_en_i,
    chk_ret_idx_i,
    chk_ret_data_i,
    chk_ret_pc_i,
    restore_i,
    restore_init_i,
    boot_pc_i,
    scrub_en_i,
    restore_valid_o,
    restore_pc_o,
    restore_idx_o,
    restore_data_o,
    restore_done_o,
    restore_err_o,
    ecc_corrected_o,
    ecc_fatal_o,
    observed_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = $clog2(STATE_WORDS);
  localparam integer STEP_W = 7;
  localparam integer OWED_W = 4;
  localparam integer CONTROL_W = STEP_W + 2 * ADDR_W + 6 + OWED_W;
  localparam integer OBSERVED_W = CODE_W + STEP_W + 2 * ADDR_W + 6 + OWED_W + 3 + IDX_W +
      WORD_W + CONTROL_W + 1 + (STATE_WORDS + 1) * CODE_W;

  input wire clk;
  input wire rst_n;
  input wire commit_i;
  input wire chk_ret_valid_i;
  input wire chk_ret_wr_en_i;
  input wire [IDX_W-1:0] chk_ret_idx_i;
  input wire [CODE_W-1:0] chk_ret_data_i;
  input wire [CODE_W-1:0] chk_ret_pc_i;
  input wire restore_i;
  input wire restore_init_i;
  input wire [WORD_W-1:0] boot_pc_i;
  input wire scrub_en_i;
  output wire restore_valid_o;
  output wire restore_pc_o;
  output wire [IDX_W-1:0] restore_idx_o;
  output wire [WORD_W-1:0] restore_data_o;
  output wire restore_done_o;
  output wire restore_err_o;
  output wire ecc_corrected_o;
  output wire ecc_fatal_o;
  output wire [OBSERVED_W-1:0] observed_o;

  // The proof starts in reset, and the register is the only one with an
  // initial value.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // driven from the registers inside the unit by the eqy script
  wire [CODE_W-1:0] peek_pc_code;
  wire [STEP_W-1:0] peek_step;
  wire [ADDR_W-1:0] peek_scrub_ptr;
  wire peek_initialized;
  wire peek_read_valid;
  wire peek_read_scrub;
  wire peek_read_beat;
  wire peek_read_zero;
  wire [ADDR_W-1:0] peek_read_addr;
  wire peek_read_stale;
  wire [OWED_W-1:0] peek_owed;
  wire peek_restore_valid;
  wire peek_restore_pc;
  wire [IDX_W-1:0] peek_restore_idx;
  wire [WORD_W-1:0] peek_restore_data;
  wire peek_restore_parity;
  wire [CONTROL_W-1:0] peek_control_copy_n;
  wire peek_control_err;
  wire [STATE_WORDS*CODE_W-1:0] peek_ram;
  wire [CODE_W-1:0] peek_ram_read;

  // The zero flag of a read is used only by the restore beat of the same read,
  // so it is compared there alone.
  assign observed_o = {
    peek_pc_code,
    peek_step,
    peek_scrub_ptr,
    peek_initialized,
    peek_read_valid,
    peek_read_scrub,
    peek_read_beat,
    peek_read_zero & peek_read_beat,
    peek_read_addr,
    peek_read_stale,
    peek_owed,
    peek_restore_valid,
    peek_restore_pc,
    peek_restore_idx,
    peek_restore_data,
    peek_restore_parity,
    peek_control_copy_n,
    peek_control_err,
    peek_ram,
    peek_ram_read
  };

  jf_lsc_ckpt #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ckpt (
      .clk            (clk),
      .rst_n          (rst_n & started),
      .commit_i       (commit_i),
      .chk_ret_valid_i(chk_ret_valid_i),
      .chk_ret_wr_en_i(chk_ret_wr_en_i),
      .chk_ret_idx_i  (chk_ret_idx_i),
      .chk_ret_data_i (chk_ret_data_i),
      .chk_ret_pc_i   (chk_ret_pc_i),
      .restore_i      (restore_i),
      .restore_init_i (restore_init_i),
      .boot_pc_i      (boot_pc_i),
      .scrub_en_i     (scrub_en_i),
      .restore_valid_o(restore_valid_o),
      .restore_pc_o   (restore_pc_o),
      .restore_idx_o  (restore_idx_o),
      .restore_data_o (restore_data_o),
      .restore_done_o (restore_done_o),
      .restore_err_o  (restore_err_o),
      .ecc_corrected_o(ecc_corrected_o),
      .ecc_fatal_o    (ecc_fatal_o)
  );

endmodule
