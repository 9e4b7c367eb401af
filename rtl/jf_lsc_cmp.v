module jf_lsc_cmp #(
    parameter integer MISC_W = 64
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
    selftest_err_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = CMP_MISC_LSB + MISC_W;
  localparam integer NUM_GROUPS = (CMP_W + GROUP_W - 1) / GROUP_W;
  localparam integer PAD_W = NUM_GROUPS * GROUP_W;

  // request and retire fields, covered by the input parity bit
  localparam integer CHECKED_W = CMP_MISC_LSB;

  // fire, write, retire valid, bus, write enable and index
  localparam integer CTL_W = 5 + IDX_W;

  localparam integer STEP_W = 6;
  localparam [STEP_W-1:0] STEP_FIRST_CHECK = 6'd2;
  localparam [STEP_W-1:0] STEP_PATTERNS = SELFTEST_PATTERNS[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_LAST = SELFTEST_CYCLES[STEP_W-1:0] - 6'd1;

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

  // compare input
  reg  [     PAD_W-1:0] m_q;
  reg  [     PAD_W-1:0] c_q;
  reg                   fire_q;
  reg                   valid_q;
  reg                   parity_q;
  reg                   overlap_q;

  // group flags
  reg  [NUM_GROUPS-1:0] group_q;
  reg                   flag_valid_q;
  reg                   parity_err_q;
  reg  [     CTL_W-1:0] flag_ctl_q;
  reg                   flag_ctl_parity_q;
  reg  [    CODE_W-1:0] flag_data_q;
  reg  [    CODE_W-1:0] flag_pc_q;

  // check
  reg                   chk_valid_q;
  reg                   chk_clean_q;
  reg  [     CTL_W-1:0] chk_ctl_q;
  reg                   chk_ctl_parity_q;
  reg  [    CODE_W-1:0] chk_data_q;
  reg  [    CODE_W-1:0] chk_pc_q;

  // Copies of the valid bits, and the delay line's parity error. The copies
  // are stored inverted because synthesis merges a flop with an identical
  // copy, keep or not.
  reg                   valid_copy_n_q;
  reg                   flag_valid_copy_n_q;
  reg                   chk_valid_copy_n_q;
  reg                   lag_err_q;

  // self-test and its inverted copy
  reg                   busy_q;
  reg  [    STEP_W-1:0] step_q;
  reg                   pass_q;
  reg  [    STEP_W+1:0] selftest_copy_n_q;
  reg                   busy_d;
  reg  [    STEP_W-1:0] step_d;
  reg                   pass_d;
  wire                  selftest_bad;

  wire                  load_pattern;
  wire [    STEP_W-1:0] pattern_index;
  wire [           4:0] pattern_bit;
  wire [   GROUP_W-1:0] onehot;
  wire [     PAD_W-1:0] pattern_diff;
  wire [     PAD_W-1:0] pattern_m;
  wire [     PAD_W-1:0] pattern_c;
  wire [     PAD_W-1:0] m_d;
  wire [     PAD_W-1:0] c_d;
  wire                  fire_d;
  wire                  lag_err;
  wire                  valid_d;
  wire                  path_err;
  wire                  valid_copy;
  wire                  flag_valid_copy;
  wire                  chk_valid_copy;

  wire [     PAD_W-1:0] diff;
  wire [NUM_GROUPS-1:0] group_d;
  wire [     CTL_W-1:0] ctl_d;
  wire [    CODE_W-1:0] data_code;
  wire [    CODE_W-1:0] pc_code;

  wire                  ctl_err;
  wire                  chk_ctl_err;
  wire                  chk_valid_split;
  wire                  flagged;
  wire                  chk_valid_d;
  wire                  check_step;
  wire                  expect_clean;
  wire                  step_ok;

  // Self-test patterns on a zero background: first no difference, then bit b
  // of every group, set on M's side for even b and on C's side for odd b so
  // that both input registers take part.
  assign load_pattern = selftest_start_i | (busy_q & (step_q < STEP_PATTERNS));
  assign pattern_index = selftest_start_i ? {STEP_W{1'b0}} : step_q;
  assign pattern_bit = pattern_index[4:0] - 5'd1;
  assign onehot = {{(GROUP_W - 1) {1'b0}}, 1'b1} << pattern_bit;
  assign pattern_diff = (pattern_index == {STEP_W{1'b0}}) ? {PAD_W{1'b0}} : {NUM_GROUPS{onehot}};
  assign pattern_m = pattern_bit[0] ? {PAD_W{1'b0}} : pattern_diff;
  assign pattern_c = pattern_bit[0] ? pattern_diff : {PAD_W{1'b0}};

  // Compare input, both vectors padded with zeros to whole groups. A pattern
  // that displaces a running cycle, which only an upset can cause, fails that
  // cycle's check, so the cycle is never committed unchecked.
  assign m_d = load_pattern ? pattern_m : {{(PAD_W - CMP_W) {1'b0}}, dm_vec_i};
  assign c_d = load_pattern ? pattern_c : {{(PAD_W - CMP_W) {1'b0}}, c_vec_i};
  assign fire_d = dm_fire_i & ~load_pattern;

  // A delay-line parity error makes the cycle valid, so that it is checked
  // and fails even when the upset cleared its valid bit.
  assign lag_err = ^{dm_valid_i, dm_fire_i, dm_parity_i};
  assign valid_d = (dm_valid_i | lag_err) & ~stop_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_q       <= {PAD_W{1'b0}};
      c_q       <= {PAD_W{1'b0}};
      fire_q    <= 1'b0;
      valid_q   <= 1'b0;
      parity_q  <= 1'b0;
      overlap_q <= 1'b0;
    end else begin
      m_q       <= m_d;
      c_q       <= c_d;
      fire_q    <= fire_d;
      valid_q   <= valid_d;
      parity_q  <= ^{fire_d, m_d[CHECKED_W-1:0]};
      overlap_q <= dm_valid_i & load_pattern;
    end
  end

  // valid copies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_copy_n_q      <= 1'b1;
      flag_valid_copy_n_q <= 1'b1;
      chk_valid_copy_n_q  <= 1'b1;
      lag_err_q           <= 1'b0;
    end else begin
      valid_copy_n_q      <= ~valid_d;
      flag_valid_copy_n_q <= ~((valid_q | valid_copy) & ~stop_i);
      chk_valid_copy_n_q  <= ~chk_valid_d;
      lag_err_q           <= lag_err & ~stop_i;
    end
  end

  assign valid_copy = ~valid_copy_n_q;
  assign flag_valid_copy = ~flag_valid_copy_n_q;
  assign chk_valid_copy = ~chk_valid_copy_n_q;

  // copies that differ make the cycle valid and failed
  assign path_err = lag_err_q | (valid_q ^ valid_copy);

  // group flags, parity check and encoding of the carried retire
  assign diff = m_q ^ c_q;

  genvar g;
  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      assign group_d[g] = |diff[g*GROUP_W+:GROUP_W];
    end
  endgenerate

  assign ctl_d = {
    m_q[CMP_RET_IDX_LSB+:IDX_W],
    m_q[CMP_RET_WR_EN],
    m_q[CMP_RET_BUS],
    m_q[CMP_RET_VALID],
    m_q[CMP_REQ_WRITE],
    fire_q
  };

  jf_lsc_secded_enc u_data_enc (
      .data_i(m_q[CMP_RET_DATA_LSB+:WORD_W]),
      .code_o(data_code)
  );

  jf_lsc_secded_enc u_pc_enc (
      .data_i(m_q[CMP_RET_PC_LSB+:WORD_W]),
      .code_o(pc_code)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q           <= {NUM_GROUPS{1'b0}};
      flag_valid_q      <= 1'b0;
      parity_err_q      <= 1'b0;
      flag_ctl_q        <= {CTL_W{1'b0}};
      flag_ctl_parity_q <= 1'b0;
      flag_data_q       <= {CODE_W{1'b0}};
      flag_pc_q         <= {CODE_W{1'b0}};
    end else begin
      group_q           <= group_d;
      flag_valid_q      <= (valid_q | valid_copy) & ~stop_i;
      parity_err_q      <= (^{fire_q, m_q[CHECKED_W-1:0], parity_q}) | overlap_q | path_err;
      flag_ctl_q        <= ctl_d;
      flag_ctl_parity_q <= ^ctl_d;
      flag_data_q       <= data_code;
      flag_pc_q         <= pc_code;
    end
  end

  // check, an upset in the carried control bits also reads as a mismatch
  assign ctl_err = ^{flag_ctl_q, flag_ctl_parity_q};
  assign flagged = (|group_q) | parity_err_q | ctl_err | (flag_valid_q ^ flag_valid_copy);
  assign chk_valid_d = (flag_valid_q | flag_valid_copy) & ~stop_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q <= 1'b0;
      chk_clean_q <= 1'b0;
      chk_ctl_q   <= {CTL_W{1'b0}};
      chk_ctl_parity_q <= 1'b0;
      chk_data_q  <= {CODE_W{1'b0}};
      chk_pc_q    <= {CODE_W{1'b0}};
    end else begin
      chk_valid_q <= chk_valid_d;
      chk_clean_q <= ~flagged;
      chk_ctl_q   <= flag_ctl_q;
      chk_ctl_parity_q <= flag_ctl_parity_q;
      chk_data_q  <= flag_data_q;
      chk_pc_q    <= flag_pc_q;
    end
  end

  // self-test sequence, pattern p is loaded with step p and judged two steps later
  assign check_step = busy_q & (step_q >= STEP_FIRST_CHECK);
  assign expect_clean = step_q == STEP_FIRST_CHECK;
  assign step_ok = expect_clean ? ~(|group_q) : (&group_q);

  always @* begin
    busy_d = busy_q;
    step_d = step_q;
    pass_d = pass_q;
    if (selftest_start_i) begin
      busy_d = 1'b1;
      step_d = {{(STEP_W - 1) {1'b0}}, 1'b1};
      pass_d = 1'b1;
    end else if (busy_q) begin
      busy_d = step_q != STEP_LAST;
      step_d = step_q + {{(STEP_W - 1) {1'b0}}, 1'b1};
      pass_d = pass_q & (step_ok | ~check_step);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q            <= 1'b0;
      step_q            <= {STEP_W{1'b0}};
      pass_q            <= 1'b0;
      selftest_copy_n_q <= {(STEP_W + 2) {1'b1}};
    end else begin
      busy_q            <= busy_d;
      step_q            <= step_d;
      pass_q            <= pass_d;
      selftest_copy_n_q <= ~{busy_d, step_d, pass_d};
    end
  end

  // a sequencer that disagrees with its copy never reports a result
  assign selftest_bad = ~&({busy_q, step_q, pass_q} ^ selftest_copy_n_q);

  assign mismatch_now_o = chk_valid_d & flagged;
  assign group_flags_o = group_q;
  // An upset of the carried control bits or of one valid copy after the check
  // withdraws the clean check, and the controller then freezes as for a
  // mismatch.
  assign chk_ctl_err = ^{chk_ctl_q, chk_ctl_parity_q};
  assign chk_valid_split = chk_valid_q ^ chk_valid_copy;
  assign chk_valid_o = chk_valid_q | chk_valid_copy;
  assign chk_clean_o = chk_clean_q & ~chk_ctl_err & ~chk_valid_split;
  assign chk_req_fire_o = chk_ctl_q[0];
  assign chk_req_write_o = chk_ctl_q[1];
  assign chk_ret_valid_o = chk_ctl_q[2];
  assign chk_ret_bus_o = chk_ctl_q[3];
  assign chk_ret_wr_en_o = chk_ctl_q[4];
  assign chk_ret_idx_o = chk_ctl_q[5+:IDX_W];
  assign chk_ret_data_o = chk_data_q;
  assign chk_ret_pc_o = chk_pc_q;

  // the result is taken by the register file on the edge that ends the run
  assign selftest_busy_o = busy_q;
  assign selftest_done_o = busy_q & (step_q == STEP_LAST) & ~selftest_bad;
  assign selftest_pass_o = pass_q & step_ok;
  assign selftest_err_o = selftest_bad;

endmodule
