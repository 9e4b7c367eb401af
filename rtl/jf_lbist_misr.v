module jf_lbist_misr #(
    parameter integer NUM_CHAINS = 32,
    parameter integer MISR_W = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_CHAINS-1:0] scan_out_i,
    input  wire                  sample_i,
    input  wire [NUM_CHAINS-1:0] mask_i,
    input  wire                  clear_i,
    input  wire                  compact_i,
    input  wire [    MISR_W-1:0] signature_i,
    output wire [    MISR_W-1:0] misr_o,
    output wire                  match_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [63:0] POLY_WIDE = (MISR_W == 64) ? LB_MISR64_POLY : {32'd0, LB_MISR32_POLY};
  localparam [MISR_W-1:0] POLY = POLY_WIDE[MISR_W-1:0];

  reg  [NUM_CHAINS-1:0] scan_out_q;
  reg  [    MISR_W-1:0] misr_q;
  reg                   match_q;

  wire [    MISR_W-1:0] word;
  wire [    MISR_W-1:0] misr_d;

  // the sample is taken on the pulse edge, before the chains move
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_out_q <= {NUM_CHAINS{1'b0}};
    end else if (sample_i) begin
      scan_out_q <= scan_out_i;
    end
  end

  // masked word, zero extended
  generate
    if (MISR_W > NUM_CHAINS) begin : g_extend
      assign word = {{(MISR_W - NUM_CHAINS) {1'b0}}, scan_out_q & ~mask_i};
    end else begin : g_full
      assign word = scan_out_q & ~mask_i;
    end
  endgenerate

  // galois misr, left shift
  assign misr_d = {misr_q[MISR_W-2:0], 1'b0} ^ (misr_q[MISR_W-1] ? POLY : {MISR_W{1'b0}}) ^ word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_q <= {MISR_W{1'b0}};
    end else if (clear_i) begin
      misr_q <= {MISR_W{1'b0}};
    end else if (compact_i) begin
      misr_q <= misr_d;
    end
  end

  // The compare is registered to keep the wide equality off the controller's
  // paths, so match_o lags misr_o by one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= 1'b0;
    end else begin
      match_q <= misr_q == signature_i;
    end
  end

  assign misr_o  = misr_q;
  assign match_o = match_q;

endmodule
