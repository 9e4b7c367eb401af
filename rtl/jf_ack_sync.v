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
  wire [WIDTH-1:0] agree;

  reg  [WIDTH-1:0] held_a_q;
  reg  [WIDTH-1:0] held_b_q;
  reg  [WIDTH-1:0] level_q;
  reg  [WIDTH-1:0] differ_q;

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

  assign agree = ~(chain_a ^ chain_b);

  // held copies move only when both chains agree
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_a_q <= {WIDTH{1'b0}};
      held_b_q <= {WIDTH{1'b0}};
      level_q  <= {WIDTH{1'b0}};
      differ_q <= {WIDTH{1'b0}};
    end else begin
      held_a_q <= (agree & chain_a) | (~agree & held_a_q);
      held_b_q <= (agree & chain_b) | (~agree & held_b_q);
      level_q  <= level_o;
      differ_q <= ~agree;
    end
  end

  // an edge counts only once both copies have made it
  assign level_o = (~(held_a_q ^ held_b_q) & held_a_q) | ((held_a_q ^ held_b_q) & level_q);

  // chains apart on two consecutive cycles, or copies apart
  assign error_o = (differ_q & ~agree) | (held_a_q ^ held_b_q);

endmodule
