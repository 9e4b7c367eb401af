module jf_log_overflow #(
    parameter integer NUM_GROUPS = 1
) (
    clk,
    rst_n,
    head_mask_i,
    head_drop_i,
    arrival_mask_i,
    arrival_drop_i,
    clear_i,
    count_o,
    grew_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_W = 32;
  localparam integer NUM_SLOTS = NUM_GROUPS * GROUP_W;
  localparam integer POP_W = 6;
  localparam integer GROUP_SUM_W = POP_W + 1;
  localparam integer GROUPS_PER_PART = 4;
  localparam integer NUM_PARTS = (NUM_GROUPS + GROUPS_PER_PART - 1) / GROUPS_PER_PART;
  localparam integer PART_W = GROUP_SUM_W + 2;
  localparam integer TOTAL_W = 11;

  input wire clk;
  input wire rst_n;
  input wire [NUM_SLOTS-1:0] head_mask_i;
  input wire head_drop_i;
  input wire [NUM_SLOTS-1:0] arrival_mask_i;
  input wire arrival_drop_i;
  input wire clear_i;
  output wire [OVF_W-1:0] count_o;
  output wire grew_o;
  output wire parity_bad_o;

  wire    [NUM_GROUPS*GROUP_SUM_W-1:0] group_sum_d;
  reg     [      NUM_PARTS*PART_W-1:0] part_sum_d;
  reg     [               TOTAL_W-1:0] total_d;
  wire    [                   OVF_W:0] count_sum;
  wire    [                 OVF_W-1:0] count_d;
  wire                                 grew_d;

  reg     [NUM_GROUPS*GROUP_SUM_W-1:0] group_sum_q;
  reg     [      NUM_PARTS*PART_W-1:0] part_sum_q;
  reg     [               TOTAL_W-1:0] total_q;
  reg     [                 OVF_W-1:0] count_q;
  reg                                  grew_q;
  reg                                  group_par_q;
  reg                                  part_par_q;
  reg                                  total_par_q;
  reg                                  count_par_q;

  integer                              part;
  integer                              member;
  integer                              term;

  // stage 1, per group counts of both sources
  genvar group;
  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      wire [POP_W-1:0] head_count;
      wire [POP_W-1:0] arrival_count;

      jf_log_popcount u_head_count (
          .bits_i (head_mask_i[group*GROUP_W+:GROUP_W] & {GROUP_W{head_drop_i}}),
          .count_o(head_count)
      );

      jf_log_popcount u_arrival_count (
          .bits_i (arrival_mask_i[group*GROUP_W+:GROUP_W] & {GROUP_W{arrival_drop_i}}),
          .count_o(arrival_count)
      );

      assign group_sum_d[group*GROUP_SUM_W+:GROUP_SUM_W] = {1'b0, head_count} +
          {1'b0, arrival_count};
    end
  endgenerate

  // stage 2, partial sums of four groups
  always @* begin
    part_sum_d = {(NUM_PARTS * PART_W) {1'b0}};
    for (part = 0; part < NUM_PARTS; part = part + 1) begin
      for (member = 0; member < GROUPS_PER_PART; member = member + 1) begin
        if (part * GROUPS_PER_PART + member < NUM_GROUPS) begin
          part_sum_d[part*PART_W+:PART_W] = part_sum_d[part*PART_W+:PART_W] +
              {2'b00, group_sum_q[(part*GROUPS_PER_PART+member)*GROUP_SUM_W+:GROUP_SUM_W]};
        end
      end
    end
  end

  // stage 3, total
  always @* begin
    total_d = {TOTAL_W{1'b0}};
    for (term = 0; term < NUM_PARTS; term = term + 1) begin
      total_d = total_d + {{(TOTAL_W - PART_W) {1'b0}}, part_sum_q[term*PART_W+:PART_W]};
    end
  end

  // saturating count, a clear keeps the addition
  assign count_sum = {1'b0, count_q} + {{(OVF_W + 1 - TOTAL_W) {1'b0}}, total_q};
  assign count_d = clear_i ? {{(OVF_W - TOTAL_W) {1'b0}}, total_q} :
      (count_sum[OVF_W] ? {OVF_W{1'b1}} : count_sum[OVF_W-1:0]);
  assign grew_d = |total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum_q <= {(NUM_GROUPS * GROUP_SUM_W) {1'b0}};
      part_sum_q  <= {(NUM_PARTS * PART_W) {1'b0}};
      total_q     <= {TOTAL_W{1'b0}};
      count_q     <= {OVF_W{1'b0}};
      grew_q      <= 1'b0;
      group_par_q <= 1'b0;
      part_par_q  <= 1'b0;
      total_par_q <= 1'b0;
      count_par_q <= 1'b0;
    end else begin
      group_sum_q <= group_sum_d;
      part_sum_q  <= part_sum_d;
      total_q     <= total_d;
      count_q     <= count_d;
      grew_q      <= grew_d;
      group_par_q <= ^group_sum_d;
      part_par_q  <= ^part_sum_d;
      total_par_q <= ^total_d;
      count_par_q <= ^{count_d, grew_d};
    end
  end

  assign parity_bad_o = (group_par_q ^ (^group_sum_q)) | (part_par_q ^ (^part_sum_q)) |
      (total_par_q ^ (^total_q)) | (count_par_q ^ (^{count_q, grew_q}));

  assign count_o = count_q;
  assign grew_o = grew_q;

endmodule
