module jf_clock_gate (
    input  wire clk_i,
    input  wire en_i,
    input  wire test_en_i,
    output wire clk_o
);

`ifdef OPENROAD_CLKGATE

  // The platform's map file turns this into its integrated clock gate cell
  // under the same macro, so the layout flow must define it. Without it the
  // latch below is built from standard cells and is not timed as a gate.
  OPENROAD_CLKGATE u_icg (
      .CK (clk_i),
      .E  (en_i | test_en_i),
      .GCK(clk_o)
  );

`else

  reg enable_q;

  // latch open while clk_i is low, so the enable cannot change in a high phase
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk_i) begin
      enable_q = en_i | test_en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_o = clk_i & enable_q;

`endif

endmodule
