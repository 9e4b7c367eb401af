module jf_log_find #(
    parameter integer NUM_GROUPS = 1,
    parameter integer DATA_W = 3
) (
    request_i,
    data_i,
    found_o,
    multiple_o,
    index_o,
    data_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_W = 32;
  localparam integer BIT_INDEX_W = 5;
  localparam integer GROUP_INDEX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam integer NUM_SLOTS = NUM_GROUPS * GROUP_W;

  input wire [NUM_SLOTS-1:0] request_i;
  input wire [NUM_SLOTS*DATA_W-1:0] data_i;
  output wire found_o;
  output wire multiple_o;
  output reg [INDEX_W-1:0] index_o;
  output reg [DATA_W-1:0] data_o;

  reg     [    NUM_GROUPS-1:0] group_any;
  reg     [    NUM_GROUPS-1:0] group_prefix;
  reg     [    NUM_GROUPS-1:0] group_first;
  reg     [ GROUP_INDEX_W-1:0] group_index;
  reg     [       GROUP_W-1:0] group_bits;
  reg     [GROUP_W*DATA_W-1:0] group_data;

  reg     [       GROUP_W-1:0] bit_prefix;
  reg     [       GROUP_W-1:0] bit_first;
  reg     [   BIT_INDEX_W-1:0] bit_index;

  integer                      scan;
  integer                      reach;
  integer                      group;
  integer                      position;
  integer                      span;

  // first level, lowest group with a request
  always @* begin
    for (scan = 0; scan < NUM_GROUPS; scan = scan + 1) begin
      group_any[scan] = |request_i[scan*GROUP_W+:GROUP_W];
    end
    group_prefix = group_any;
    for (reach = 1; reach < NUM_GROUPS; reach = reach * 2) begin
      group_prefix = group_prefix | (group_prefix << reach);
    end
    group_first[0] = group_any[0];
    for (scan = 1; scan < NUM_GROUPS; scan = scan + 1) begin
      group_first[scan] = group_any[scan] & ~group_prefix[scan-1];
    end
  end

  // selected group
  always @* begin
    group_index = {GROUP_INDEX_W{1'b0}};
    group_bits  = {GROUP_W{1'b0}};
    group_data  = {(GROUP_W * DATA_W) {1'b0}};
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      group_index = group_index | (group[GROUP_INDEX_W-1:0] & {GROUP_INDEX_W{group_first[group]}});
      group_bits = group_bits | (request_i[group*GROUP_W+:GROUP_W] & {GROUP_W{group_first[group]}});
      group_data = group_data |
          (data_i[group*GROUP_W*DATA_W+:GROUP_W*DATA_W] & {(GROUP_W * DATA_W) {group_first[group]}});
    end
  end

  // second level, lowest request inside the group
  always @* begin
    bit_prefix = group_bits;
    for (span = 1; span < GROUP_W; span = span * 2) begin
      bit_prefix = bit_prefix | (bit_prefix << span);
    end
    bit_first = group_bits & ~(bit_prefix << 1);

    bit_index = {BIT_INDEX_W{1'b0}};
    data_o = {DATA_W{1'b0}};
    for (position = 0; position < GROUP_W; position = position + 1) begin
      bit_index = bit_index | (position[BIT_INDEX_W-1:0] & {BIT_INDEX_W{bit_first[position]}});
      data_o = data_o | (group_data[position*DATA_W+:DATA_W] & {DATA_W{bit_first[position]}});
    end

    index_o = {INDEX_W{1'b0}};
    index_o[BIT_INDEX_W-1:0] = bit_index;
    index_o[BIT_INDEX_W+:GROUP_INDEX_W] = group_index;
  end

  assign found_o = |group_any;
  assign multiple_o = (|(group_any & ~group_first)) | (|(group_bits & ~bit_first));

endmodule
