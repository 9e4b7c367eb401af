module jf_lbist_tmr #(
    parameter integer             WIDTH = 1,
    parameter         [WIDTH-1:0] RESET = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  wire [WIDTH-1:0] copy_a;
  wire [WIDTH-1:0] copy_b;
  wire [WIDTH-1:0] copy_c;
  wire [WIDTH-1:0] vote;

  // The copy register resets to zero, so each copy holds its value XOR the
  // reset value. Each copy sits in an instance of its own, because synthesis
  // merges flops that load the same value.
  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(WIDTH)
  ) u_copy_a (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d_i ^ RESET),
      .q_o  (copy_a)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(WIDTH)
  ) u_copy_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d_i ^ RESET),
      .q_o  (copy_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(WIDTH)
  ) u_copy_c (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d_i ^ RESET),
      .q_o  (copy_c)
  );

  (* keep_hierarchy *)
  jf_lbist_vote #(
      .WIDTH(WIDTH)
  ) u_vote (
      .a_i   (copy_a),
      .b_i   (copy_b),
      .c_i   (copy_c),
      .vote_o(vote)
  );

  assign q_o = vote ^ RESET;

endmodule
