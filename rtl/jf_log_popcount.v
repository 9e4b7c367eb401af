module jf_log_popcount (
    bits_i,
    count_o
);

  localparam integer GROUP_W = 32;
  localparam integer COUNT_W = 6;
  localparam integer PAIRS = GROUP_W / 2;
  localparam integer QUADS = GROUP_W / 4;
  localparam integer OCTETS = GROUP_W / 8;
  localparam integer HALVES = GROUP_W / 16;
  localparam integer PAIR_W = 2;
  localparam integer QUAD_W = 3;
  localparam integer OCTET_W = 4;
  localparam integer HALF_W = 5;

  input wire [GROUP_W-1:0] bits_i;
  output reg [COUNT_W-1:0] count_o;

  reg [PAIRS*PAIR_W-1:0] sum_pairs;
  reg [QUADS*QUAD_W-1:0] sum_quads;
  reg [OCTETS*OCTET_W-1:0] sum_octets;
  reg [HALVES*HALF_W-1:0] sum_halves;
  integer part;

  // balanced adder tree
  always @* begin
    for (part = 0; part < PAIRS; part = part + 1) begin
      sum_pairs[part*PAIR_W+:PAIR_W] = {1'b0, bits_i[part*2]} + {1'b0, bits_i[part*2+1]};
    end
    for (part = 0; part < QUADS; part = part + 1) begin
      sum_quads[part*QUAD_W+:QUAD_W] = {1'b0, sum_pairs[part*2*PAIR_W+:PAIR_W]} +
          {1'b0, sum_pairs[(part*2+1)*PAIR_W+:PAIR_W]};
    end
    for (part = 0; part < OCTETS; part = part + 1) begin
      sum_octets[part*OCTET_W+:OCTET_W] = {1'b0, sum_quads[part*2*QUAD_W+:QUAD_W]} +
          {1'b0, sum_quads[(part*2+1)*QUAD_W+:QUAD_W]};
    end
    for (part = 0; part < HALVES; part = part + 1) begin
      sum_halves[part*HALF_W+:HALF_W] = {1'b0, sum_octets[part*2*OCTET_W+:OCTET_W]} +
          {1'b0, sum_octets[(part*2+1)*OCTET_W+:OCTET_W]};
    end
    count_o = {1'b0, sum_halves[0+:HALF_W]} + {1'b0, sum_halves[HALF_W+:HALF_W]};
  end

endmodule
