  // safe-state upsets of the collision tests, applied between edges
  always @(negedge tb_if.clk) begin
    if (tests != null && tests.upset_pending && edge_num >= tests.upset_edge) begin
      dut.u_ckpt.u_ram.g_flops.mem_q[tests.upset_word][tests.upset_bit] =
          !dut.u_ckpt.u_ram.g_flops.mem_q[tests.upset_word][tests.upset_bit];
      tests.upset_done = edge_num;
      tests.upset_pending = 0;
    end
  end
