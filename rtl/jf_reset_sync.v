module jf_reset_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o
);

  (* async_reg = "true" *)reg stage1_q;
  (* async_reg = "true" *)reg stage2_q;

  // assert asynchronously, release after two edges
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
    end else begin
      stage1_q <= 1'b1;
      stage2_q <= stage1_q;
    end
  end

  assign rst_n_o = stage2_q;

endmodule
