module jf_lbist_vote #(
    parameter integer WIDTH = 1
) (
    input  wire [WIDTH-1:0] a_i,
    input  wire [WIDTH-1:0] b_i,
    input  wire [WIDTH-1:0] c_i,
    output wire [WIDTH-1:0] vote_o
);

  // Kept as its own instance, so each bit maps to one majority cell. While two
  // inputs agree one product term holds the output, and a change of the third
  // cannot glitch it.
  assign vote_o = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);

endmodule
