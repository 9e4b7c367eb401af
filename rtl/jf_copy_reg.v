module jf_copy_reg #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  reg [WIDTH-1:0] value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) value_q <= {WIDTH{1'b0}};
    else value_q <= d_i;
  end

  assign q_o = value_q;

endmodule
