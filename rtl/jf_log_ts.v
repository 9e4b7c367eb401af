module jf_log_ts (
    clk,
    rst_n,
    copy_a_i,
    copy_b_i,
    copy_c_i,
    count_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // reset to minus four, so the count reads t - 3 in cycle t and gives V[t] its
  // timestamp with no subtractor
  localparam [TS_W-1:0] TS_RESET = {{(TS_W - 2) {1'b1}}, 2'b00};

  input wire clk;
  input wire rst_n;
  input wire [TS_W-1:0] copy_a_i;
  input wire [TS_W-1:0] copy_b_i;
  input wire [TS_W-1:0] copy_c_i;
  output wire [TS_W-1:0] count_o;

  wire [TS_W-1:0] vote;
  reg [TS_W-1:0] ones_below;
  reg [TS_W-1:0] count_q;
  integer span;

  assign vote = (copy_a_i & copy_b_i) | (copy_a_i & copy_c_i) | (copy_b_i & copy_c_i);

  // carry of the incrementer, prefix AND tree
  always @* begin
    ones_below = vote;
    for (span = 1; span < TS_W; span = span * 2) begin
      ones_below = ones_below & ~(~ones_below << span);
    end
    ones_below = {ones_below[TS_W-2:0], 1'b1};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= TS_RESET;
    end else begin
      count_q <= vote ^ ones_below;
    end
  end

  assign count_o = count_q;

endmodule
