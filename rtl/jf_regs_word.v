module jf_regs_word #(
    parameter integer             WIDTH = 1,
    parameter         [WIDTH-1:0] RESET = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             we_i,
    input  wire [WIDTH-1:0] d_i,
    input  wire             flip_i,
    output wire [WIDTH-1:0] q_o,
    output wire             bad_o
);

  reg [WIDTH-1:0] value_q;
  reg             parity_q;

  // parity follows every write, flip_i corrupts it on purpose
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q  <= RESET;
      parity_q <= ^RESET;
    end else if (we_i) begin
      value_q  <= d_i;
      parity_q <= ^d_i;
    end else if (flip_i) begin
      parity_q <= ~parity_q;
    end
  end

  assign q_o   = value_q;
  assign bad_o = ^{value_q, parity_q};

endmodule
