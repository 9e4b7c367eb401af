module jf_ack_sync #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] level_o,
    output wire [WIDTH-1:0] error_o
);

  wire [WIDTH-1:0] chain_a;
  wire [WIDTH-1:0] chain_b;
  wire [WIDTH-1:0] differ;
  wire [WIDTH-1:0] swap;
  wire [WIDTH-1:0] again;

  reg  [WIDTH-1:0] held_a_q;
  reg  [WIDTH-1:0] held_b_q;
  reg  [WIDTH-1:0] level_q;
  reg  [WIDTH-1:0] differ_q;
  reg  [WIDTH-1:0] last_a_q;

  // two chains, kept apart in synthesis
  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(WIDTH)
  ) u_chain_a (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d_i),
      .q_o  (chain_a)
  );

  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(WIDTH)
  ) u_chain_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (d_i),
      .q_o  (chain_b)
  );

  // A chain one cycle late differs for one cycle, or for two in opposite
  // directions when it catches up as the early chain moves again. The same
  // difference on two consecutive cycles is a broken chain.
  assign differ = chain_a ^ chain_b;
  assign swap   = differ & differ_q & (chain_a ^ last_a_q);
  assign again  = differ & differ_q & ~(chain_a ^ last_a_q);

  // held copies follow the late chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_a_q <= {WIDTH{1'b0}};
      held_b_q <= {WIDTH{1'b0}};
      level_q  <= {WIDTH{1'b0}};
      differ_q <= {WIDTH{1'b0}};
      last_a_q <= {WIDTH{1'b0}};
    end else begin
      held_a_q <= (~differ & chain_a) | (differ & (held_a_q ^ swap));
      held_b_q <= (~differ & chain_b) | (differ & (held_b_q ^ swap));
      level_q  <= level_o;
      differ_q <= differ;
      last_a_q <= chain_a;
    end
  end

  // an edge counts only once both copies have made it
  assign level_o = (~(held_a_q ^ held_b_q) & held_a_q) | ((held_a_q ^ held_b_q) & level_q);

  // the same difference twice, or copies apart
  assign error_o = again | (held_a_q ^ held_b_q);

endmodule
