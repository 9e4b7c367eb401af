module jf_lbist_prpg #(
    parameter integer NUM_CHAINS = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          31:0] seed_i,
    input  wire                  load_i,
    input  wire                  step_i,
    output wire [NUM_CHAINS-1:0] scan_in_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  `include "jf_lbist_phase.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  [ LB_PRPG_W-1:0] state_q;
  reg  [NUM_CHAINS-1:0] scan_in_q;

  wire [ LB_PRPG_W-1:0] stepped;
  wire [ LB_PRPG_W-1:0] state_d;
  wire [NUM_CHAINS-1:0] phase_d;

  // galois step, left shift
  assign stepped = {state_q[LB_PRPG_W-2:0], 1'b0} ^ (state_q[LB_PRPG_W-1] ? LB_PRPG_POLY : {LB_PRPG_W{1'b0}});
  assign state_d = load_i ? seed_i : stepped;

  // phase shifter, three taps per chain
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_phase
      localparam [LB_PHASE_TAP_W-1:0] TAP0 = LB_PHASE_TAPS[chain*LB_PHASE_ROW_W+:LB_PHASE_TAP_W];
      localparam [LB_PHASE_TAP_W-1:0] TAP1 = LB_PHASE_TAPS[chain*LB_PHASE_ROW_W+LB_PHASE_TAP_W+:LB_PHASE_TAP_W];
      localparam [LB_PHASE_TAP_W-1:0] TAP2 = LB_PHASE_TAPS[chain*LB_PHASE_ROW_W+2*LB_PHASE_TAP_W+:LB_PHASE_TAP_W];

      assign phase_d[chain] = state_d[TAP0] ^ state_d[TAP1] ^ state_d[TAP2];
    end
  endgenerate

  // the scan-in register moves with the state, so it always shows phase(state)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= {LB_PRPG_W{1'b0}};
      scan_in_q <= {NUM_CHAINS{1'b0}};
    end else if (load_i | step_i) begin
      state_q   <= state_d;
      scan_in_q <= phase_d;
    end
  end

  assign scan_in_o = scan_in_q;

endmodule
