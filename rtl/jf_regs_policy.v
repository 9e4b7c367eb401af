module jf_regs_policy #(
    parameter integer NUM_FAULTS = 256
) (
    clk,
    rst_n,
    wr_data_i,
    index_i,
    we_policy_i,
    we_inject_i,
    inject_o,
    filter_o,
    level_mode_o,
    enable_o,
    severity_o,
    pair_o,
    profile_o,
    policy_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_WORDS = (NUM_FAULTS + 31) / 32;
  localparam integer ADDR_INDEX_W = 9;

  // policy reset: fatal, level mode, no filter, pair 0, profile 0
  localparam [POL_W-1:0] POLICY_RESET = {
    1'b1, {FILTER_W{1'b0}}, {PROFILE_W{1'b0}}, {PAIR_W{1'b0}}, SEV_FATAL
  };

  input wire clk;
  input wire rst_n;
  input wire [31:0] wr_data_i;
  input wire [ADDR_INDEX_W-1:0] index_i;
  input wire we_policy_i;
  input wire we_inject_i;
  output wire [NUM_FAULTS-1:0] inject_o;
  output wire [NUM_FAULTS*FILTER_W-1:0] filter_o;
  output wire [NUM_FAULTS-1:0] level_mode_o;
  output wire [NUM_FAULTS-1:0] enable_o;
  output wire [NUM_FAULTS*SEV_W-1:0] severity_o;
  output wire [NUM_FAULTS*PAIR_W-1:0] pair_o;
  output wire [NUM_FAULTS*PROFILE_W-1:0] profile_o;
  output wire [NUM_FAULTS*POL_W-1:0] policy_o;
  output wire parity_bad_o;

  wire [POL_W-1:0] policy_d;
  wire [NUM_FAULTS-1:0] policy_bad;
  wire [NUM_WORDS-1:0] inject_bad;

  // register fields to packed order
  assign policy_d = {
    wr_data_i[POL_MODE_BIT],
    wr_data_i[POL_FILTER_LSB+:FILTER_W],
    wr_data_i[POL_PROFILE_LSB+:PROFILE_W],
    wr_data_i[POL_PAIR_LSB+:PAIR_W],
    wr_data_i[POL_SEV_LSB+:SEV_W]
  };

  genvar i;
  genvar k;
  generate
    for (i = 0; i < NUM_FAULTS; i = i + 1) begin : g_policy
      wire [POL_W-1:0] policy;

      jf_regs_word #(
          .WIDTH(POL_W),
          .RESET(POLICY_RESET)
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .we_i  (we_policy_i & (index_i == i)),
          .d_i   (policy_d),
          .flip_i(1'b0),
          .q_o   (policy),
          .bad_o (policy_bad[i])
      );

      assign policy_o[i*POL_W+:POL_W] = policy;
      assign severity_o[i*SEV_W+:SEV_W] = policy[PK_SEV_LSB+:SEV_W];
      assign pair_o[i*PAIR_W+:PAIR_W] = policy[PK_PAIR_LSB+:PAIR_W];
      assign profile_o[i*PROFILE_W+:PROFILE_W] = policy[PK_PROFILE_LSB+:PROFILE_W];
      assign filter_o[i*FILTER_W+:FILTER_W] = policy[PK_FILTER_LSB+:FILTER_W];
      assign level_mode_o[i] = policy[PK_MODE_BIT];
      assign enable_o[i] = policy[PK_SEV_LSB+:SEV_W] != SEV_IGNORE;
    end

    for (k = 0; k < NUM_WORDS; k = k + 1) begin : g_inject
      localparam integer BITS = (NUM_FAULTS - 32 * k) < 32 ? (NUM_FAULTS - 32 * k) : 32;

      jf_regs_word #(
          .WIDTH(BITS),
          .RESET({BITS{1'b0}})
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .we_i  (we_inject_i & (index_i[3:0] == k)),
          .d_i   (wr_data_i[BITS-1:0]),
          .flip_i(1'b0),
          .q_o   (inject_o[32*k+:BITS]),
          .bad_o (inject_bad[k])
      );
    end
  endgenerate

  assign parity_bad_o = (|policy_bad) | (|inject_bad);

endmodule
