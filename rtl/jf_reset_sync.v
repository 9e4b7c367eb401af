module jf_reset_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o,
    output wire error_o
);

  wire chain_a;
  wire chain_b;
  wire differ;

  reg  differ_q;

  // two chains, each cleared by rst_n_i, kept apart in synthesis
  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(1)
  ) u_chain_a (
      .clk  (clk),
      .rst_n(rst_n_i),
      .d_i  (1'b1),
      .q_o  (chain_a)
  );

  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(1)
  ) u_chain_b (
      .clk  (clk),
      .rst_n(rst_n_i),
      .d_i  (1'b1),
      .q_o  (chain_b)
  );

  // Reset is held only while both chains hold it, so an upset that pulls one
  // chain low after release resets nothing.
  assign rst_n_o = chain_a | chain_b;

  // chain disagreement
  assign differ  = chain_a ^ chain_b;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) differ_q <= 1'b0;
    else differ_q <= differ;
  end

  // A release one cycle apart is normal, two cycles apart is a fault.
  assign error_o = differ_q & differ;

endmodule
