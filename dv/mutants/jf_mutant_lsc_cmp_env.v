module jf_mutant_lsc_cmp_env #(
    parameter integer MISC_W = 8
) (
    clk,
    rst_n,
    stop_i,
    dm_vec_i,
    dm_fire_i,
    dm_valid_i,
    dm_parity_i,
    c_vec_i,
    selftest_start_i,
    mismatch_now_o,
    group_flags_o,
    chk_valid_o,
    chk_clean_o,
    chk_req_fire_o,
    chk_req_write_o,
    chk_ret_valid_o,
    chk_ret_bus_o,
    chk_ret_wr_en_o,
    chk_ret_idx_o,
    chk_ret_data_o,
    chk_ret_pc_o,
    selftest_busy_o,
    selftest_done_o,
    selftest_pass_o,
    selftest_err_o,
    observed_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = CMP_MISC_LSB + MISC_W;
  localparam integer NUM_GROUPS = (CMP_W + GROUP_W - 1) / GROUP_W;
  localparam integer PAD_W = NUM_GROUPS * GROUP_W;
  localparam integer CTL_W = 5 + IDX_W;
  localparam integer STEP_W = 6;
  localparam integer OBSERVED_W = 2 * PAD_W + 4 + NUM_GROUPS + 2 + 2 * (CTL_W + 1 + 2 * CODE_W) +
      2 + 1 + STEP_W + 1 + 4 + STEP_W + 2;

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire [CMP_W-1:0] dm_vec_i;
  input wire dm_fire_i;
  input wire dm_valid_i;
  input wire dm_parity_i;
  input wire [CMP_W-1:0] c_vec_i;
  input wire selftest_start_i;
  output wire mismatch_now_o;
  output wire [NUM_GROUPS-1:0] group_flags_o;
  output wire chk_valid_o;
  output wire chk_clean_o;
  output wire chk_req_fire_o;
  output wire chk_req_write_o;
  output wire chk_ret_valid_o;
  output wire chk_ret_bus_o;
  output wire chk_ret_wr_en_o;
  output wire [IDX_W-1:0] chk_ret_idx_o;
  output wire [CODE_W-1:0] chk_ret_data_o;
  output wire [CODE_W-1:0] chk_ret_pc_o;
  output wire selftest_busy_o;
  output wire selftest_done_o;
  output wire selftest_pass_o;
  output wire selftest_err_o;
  output wire [OBSERVED_W-1:0] observed_o;

  // The proof starts in reset, and the register is the only one with an
  // initial value.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // driven from the registers inside the unit by the eqy script
  wire [PAD_W-1:0] peek_m;
  wire [PAD_W-1:0] peek_c;
  wire peek_fire;
  wire peek_valid;
  wire peek_parity;
  wire peek_overlap;
  wire [NUM_GROUPS-1:0] peek_group;
  wire peek_flag_valid;
  wire peek_parity_err;
  wire [CTL_W-1:0] peek_flag_ctl;
  wire peek_flag_ctl_parity;
  wire [CODE_W-1:0] peek_flag_data;
  wire [CODE_W-1:0] peek_flag_pc;
  wire peek_chk_valid;
  wire peek_chk_clean;
  wire [CTL_W-1:0] peek_chk_ctl;
  wire peek_chk_ctl_parity;
  wire [CODE_W-1:0] peek_chk_data;
  wire [CODE_W-1:0] peek_chk_pc;
  wire peek_busy;
  wire [STEP_W-1:0] peek_step;
  wire peek_pass;
  wire peek_valid_copy_n;
  wire peek_flag_valid_copy_n;
  wire peek_chk_valid_copy_n;
  wire peek_lag_err;
  wire [STEP_W+1:0] peek_selftest_copy_n;
  wire flag_valid;
  wire [CODE_W-1:0] chk_ret_data;
  wire [CODE_W-1:0] chk_ret_pc;
  wire chk_clean;

  // The controller reads the clean bit only together with chk_valid_o, so the
  // clean bit is compared only while its check is valid. The parity error of
  // the flag stage reaches a valid check only behind a valid flag stage, and
  // is compared only then.
  assign chk_clean_o = chk_clean & chk_valid_o;

  // The carried data and PC are written only by a commit, so they are
  // compared only behind a valid flag stage or check.
  assign flag_valid = peek_flag_valid | ~peek_flag_valid_copy_n;
  assign chk_ret_data_o = chk_ret_data & {CODE_W{chk_valid_o}};
  assign chk_ret_pc_o = chk_ret_pc & {CODE_W{chk_valid_o}};
  assign observed_o = {
    peek_m,
    peek_c,
    peek_fire,
    peek_valid,
    peek_parity,
    peek_overlap,
    peek_group,
    peek_flag_valid,
    peek_parity_err & peek_flag_valid,
    peek_flag_ctl,
    peek_flag_ctl_parity,
    peek_flag_data & {CODE_W{flag_valid}},
    peek_flag_pc & {CODE_W{flag_valid}},
    peek_chk_valid,
    peek_chk_clean & peek_chk_valid,
    peek_chk_ctl,
    peek_chk_ctl_parity,
    peek_chk_data & {CODE_W{chk_valid_o}},
    peek_chk_pc & {CODE_W{chk_valid_o}},
    peek_busy,
    peek_step,
    peek_pass,
    peek_valid_copy_n,
    peek_flag_valid_copy_n,
    peek_chk_valid_copy_n,
    peek_lag_err,
    peek_selftest_copy_n
  };

  jf_lsc_cmp #(
      .MISC_W(MISC_W)
  ) u_cmp (
      .clk             (clk),
      .rst_n           (rst_n & started),
      .stop_i          (stop_i),
      .dm_vec_i        (dm_vec_i),
      .dm_fire_i       (dm_fire_i),
      .dm_valid_i      (dm_valid_i),
      .dm_parity_i     (dm_parity_i),
      .c_vec_i         (c_vec_i),
      .selftest_start_i(selftest_start_i),
      .mismatch_now_o  (mismatch_now_o),
      .group_flags_o   (group_flags_o),
      .chk_valid_o     (chk_valid_o),
      .chk_clean_o     (chk_clean),
      .chk_req_fire_o  (chk_req_fire_o),
      .chk_req_write_o (chk_req_write_o),
      .chk_ret_valid_o (chk_ret_valid_o),
      .chk_ret_bus_o   (chk_ret_bus_o),
      .chk_ret_wr_en_o (chk_ret_wr_en_o),
      .chk_ret_idx_o   (chk_ret_idx_o),
      .chk_ret_data_o  (chk_ret_data),
      .chk_ret_pc_o    (chk_ret_pc),
      .selftest_busy_o (selftest_busy_o),
      .selftest_done_o (selftest_done_o),
      .selftest_pass_o (selftest_pass_o),
      .selftest_err_o  (selftest_err_o)
  );

endmodule
