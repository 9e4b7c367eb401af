module jf_cover_start (
    input logic clk
);

  // Counts are dropped at the first clock edge, which falls inside the first
  // reset. Before it, combinational blocks run on the random power-up state
  // and would mark branches hit that no test reaches.
  initial begin
    @(posedge clk);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule

// every testbench holds at least one of these units
bind jf_log jf_cover_start u_cover_start (.clk(clk));
bind jf_rollback jf_cover_start u_cover_start (.clk(clk));
bind jf_lsc_bus jf_cover_start u_cover_start (.clk(clk));
bind jf_lbist jf_cover_start u_cover_start (.clk(clk));
