module jf_log_queue #(
    parameter integer NUM_FAULTS = 256
) (
    clk,
    rst_n,
    code_i,
    internal_i,
    ts_i,
    arrival_i,
    fifo_full_i,
    write_o,
    write_index_o,
    write_code_o,
    write_ts_o,
    write_ts_par_o,
    head_mask_o,
    head_drop_o,
    arrival_drop_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_W = 32;
  localparam integer NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam integer NUM_GROUPS = (NUM_SLOTS + GROUP_W - 1) / GROUP_W;
  localparam integer PAD_SLOTS = NUM_GROUPS * GROUP_W;
  localparam integer BIT_INDEX_W = 5;
  localparam integer GROUP_INDEX_W = INDEX_W - BIT_INDEX_W;
  localparam integer OCC_W = 2;
  localparam [OCC_W-1:0] OCC_EMPTY = 2'd0;
  localparam [OCC_W-1:0] OCC_ONE = 2'd1;
  localparam [OCC_W-1:0] OCC_TWO = 2'd2;
  localparam [OCC_W-1:0] OCC_ILLEGAL = 2'd3;

  // vector {internal, codes} with one parity bit per chunk, timestamp with its own
  localparam integer VEC_W = NUM_FAULTS * CODE_W + NUM_INT;
  localparam integer CHUNK_W = GROUP_W * CODE_W;
  localparam integer NUM_CHUNKS = (VEC_W + CHUNK_W - 1) / CHUNK_W;
  localparam integer PAD_VEC_W = NUM_CHUNKS * CHUNK_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_FAULTS*CODE_W-1:0] code_i;
  input wire [NUM_INT-1:0] internal_i;
  input wire [TS_W-1:0] ts_i;
  input wire arrival_i;
  input wire fifo_full_i;
  output wire write_o;
  output wire [INDEX_W-1:0] write_index_o;
  output wire [CODE_W-1:0] write_code_o;
  output wire [TS_W-1:0] write_ts_o;
  output wire write_ts_par_o;
  output wire [PAD_SLOTS-1:0] head_mask_o;
  output wire head_drop_o;
  output wire arrival_drop_o;
  output wire parity_bad_o;

  reg     [           VEC_W-1:0] head_vec_q;
  reg     [      NUM_CHUNKS-1:0] head_par_q;
  reg     [            TS_W-1:0] head_ts_q;
  reg                            head_ts_par_q;
  reg     [           VEC_W-1:0] tail_vec_q;
  reg     [      NUM_CHUNKS-1:0] tail_par_q;
  reg     [            TS_W-1:0] tail_ts_q;
  reg                            tail_ts_par_q;
  reg     [           OCC_W-1:0] occupancy_q;
  reg     [         INDEX_W-1:0] next_index_q;
  reg                            control_par_q;
  wire    [           OCC_W-1:0] occupancy_b;
  wire    [         INDEX_W-1:0] next_index_b;

  wire                           control_bad;
  wire    [           OCC_W-1:0] occupancy;
  wire    [         INDEX_W-1:0] next_index;

  reg     [           VEC_W-1:0] head_vec_d;
  reg     [      NUM_CHUNKS-1:0] head_par_d;
  reg     [            TS_W-1:0] head_ts_d;
  reg                            head_ts_par_d;
  reg     [           VEC_W-1:0] tail_vec_d;
  reg     [      NUM_CHUNKS-1:0] tail_par_d;
  reg     [            TS_W-1:0] tail_ts_d;
  reg                            tail_ts_par_d;
  reg     [           OCC_W-1:0] occupancy_d;
  wire    [         INDEX_W-1:0] next_index_d;

  wire    [           VEC_W-1:0] arrival_vec;
  wire    [            TS_W-1:0] arrival_ts;
  reg     [      NUM_CHUNKS-1:0] arrival_par;
  wire                           arrival_ts_par;
  reg     [      NUM_CHUNKS-1:0] head_par_calc;
  reg     [      NUM_CHUNKS-1:0] tail_par_calc;
  reg     [       PAD_VEC_W-1:0] arrival_pad;
  reg     [       PAD_VEC_W-1:0] head_pad;
  reg     [       PAD_VEC_W-1:0] tail_pad;

  wire    [PAD_SLOTS*CODE_W-1:0] head_slot_code;
  wire    [       PAD_SLOTS-1:0] head_slot_occ;
  reg     [       PAD_SLOTS-1:0] remaining;
  reg     [      NUM_GROUPS-1:0] group_after;
  reg     [      NUM_GROUPS-1:0] group_at;
  reg     [         GROUP_W-1:0] bit_from;

  wire                           head_valid;
  wire                           found;
  wire                           multiple;
  wire    [         INDEX_W-1:0] found_index;
  wire    [          CODE_W-1:0] found_code;
  wire                           drain_write;
  wire                           leave;
  wire                           push;
  wire                           load_head;

  integer                        chunk;
  integer                        group;
  integer                        position;

  // The control word has a second copy without parity. The queue runs from
  // the second copy whenever the first fails its parity, so a single upset
  // of either copy changes nothing.
  assign control_bad = control_par_q ^ (^{occupancy_q, next_index_q});
  assign occupancy = control_bad ? occupancy_b : occupancy_q;
  assign next_index = control_bad ? next_index_b : next_index_q;

  // parity of arriving and stored vectors
  assign arrival_vec = {internal_i, code_i};
  assign arrival_ts = ts_i;
  assign arrival_ts_par = ^arrival_ts;

  always @* begin
    arrival_pad = {PAD_VEC_W{1'b0}};
    head_pad = {PAD_VEC_W{1'b0}};
    tail_pad = {PAD_VEC_W{1'b0}};
    arrival_pad[VEC_W-1:0] = arrival_vec;
    head_pad[VEC_W-1:0] = head_vec_q;
    tail_pad[VEC_W-1:0] = tail_vec_q;
    for (chunk = 0; chunk < NUM_CHUNKS; chunk = chunk + 1) begin
      arrival_par[chunk]   = ^arrival_pad[chunk*CHUNK_W+:CHUNK_W];
      head_par_calc[chunk] = ^head_pad[chunk*CHUNK_W+:CHUNK_W];
      tail_par_calc[chunk] = ^tail_pad[chunk*CHUNK_W+:CHUNK_W];
    end
  end

  // remaining occurrences of the head
  jf_log_slots #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_head_slots (
      .code_i     (head_vec_q[NUM_FAULTS*CODE_W-1:0]),
      .internal_i (head_vec_q[VEC_W-1-:NUM_INT]),
      .slot_code_o(head_slot_code),
      .slot_occ_o (head_slot_occ)
  );

  always @* begin
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      group_after[group] = next_index[INDEX_W-1-:GROUP_INDEX_W] < group[GROUP_INDEX_W-1:0];
      group_at[group] = next_index[INDEX_W-1-:GROUP_INDEX_W] == group[GROUP_INDEX_W-1:0];
    end
    for (position = 0; position < GROUP_W; position = position + 1) begin
      bit_from[position] = next_index[BIT_INDEX_W-1:0] <= position[BIT_INDEX_W-1:0];
    end
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      remaining[group*GROUP_W+:GROUP_W] = head_slot_occ[group*GROUP_W+:GROUP_W] &
          ({GROUP_W{group_after[group]}} | ({GROUP_W{group_at[group]}} & bit_from));
    end
    remaining = remaining & {PAD_SLOTS{head_valid}};
  end

  jf_log_find #(
      .NUM_GROUPS(NUM_GROUPS),
      .DATA_W    (CODE_W)
  ) u_find (
      .request_i (remaining),
      .data_i    (head_slot_code),
      .found_o   (found),
      .multiple_o(multiple),
      .index_o   (found_index),
      .data_o    (found_code)
  );

  // drain and arrival, the unused occupancy code counts as two entries held
  assign head_valid = occupancy != OCC_EMPTY;
  assign drain_write = head_valid & ~fifo_full_i & found;
  assign leave = head_valid & (fifo_full_i | ~multiple);
  assign push = arrival_i & (occupancy < OCC_TWO);
  assign load_head = leave | ~head_valid;
  assign next_index_d = (drain_write & ~leave) ? found_index + 1'b1 : {INDEX_W{1'b0}};

  always @* begin
    occupancy_d = (occupancy >= OCC_TWO) ? OCC_TWO : occupancy;
    if (leave & ~push) begin
      occupancy_d = (occupancy >= OCC_TWO) ? OCC_ONE : OCC_EMPTY;
    end else if (push & ~leave) begin
      occupancy_d = occupancy + 1'b1;
    end
  end

  // the head takes the tail or the arrival when it leaves or is empty
  always @* begin
    head_vec_d = head_vec_q;
    head_par_d = head_par_q;
    head_ts_d = head_ts_q;
    head_ts_par_d = head_ts_par_q;
    if (load_head) begin
      if (occupancy >= OCC_TWO) begin
        head_vec_d = tail_vec_q;
        head_par_d = tail_par_q;
        head_ts_d = tail_ts_q;
        head_ts_par_d = tail_ts_par_q;
      end else begin
        head_vec_d = arrival_vec & {VEC_W{push}};
        head_par_d = arrival_par & {NUM_CHUNKS{push}};
        head_ts_d = arrival_ts & {TS_W{push}};
        head_ts_par_d = arrival_ts_par & push;
      end
    end
  end

  // An empty tail is cleared on every cycle, so an upset there cannot hold a
  // parity error until the next push.
  always @* begin
    tail_vec_d = tail_vec_q;
    tail_par_d = tail_par_q;
    tail_ts_d = tail_ts_q;
    tail_ts_par_d = tail_ts_par_q;
    if (occupancy < OCC_TWO || leave) begin
      tail_vec_d = {VEC_W{1'b0}};
      tail_par_d = {NUM_CHUNKS{1'b0}};
      tail_ts_d = {TS_W{1'b0}};
      tail_ts_par_d = 1'b0;
    end
    if (occupancy == OCC_ONE && !leave && push) begin
      tail_vec_d = arrival_vec;
      tail_par_d = arrival_par;
      tail_ts_d = arrival_ts;
      tail_ts_par_d = arrival_ts_par;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_vec_q    <= {VEC_W{1'b0}};
      head_par_q    <= {NUM_CHUNKS{1'b0}};
      head_ts_q     <= {TS_W{1'b0}};
      head_ts_par_q <= 1'b0;
      tail_vec_q    <= {VEC_W{1'b0}};
      tail_par_q    <= {NUM_CHUNKS{1'b0}};
      tail_ts_q     <= {TS_W{1'b0}};
      tail_ts_par_q <= 1'b0;
      occupancy_q   <= OCC_EMPTY;
      next_index_q  <= {INDEX_W{1'b0}};
      control_par_q <= 1'b0;
    end else begin
      head_vec_q    <= head_vec_d;
      head_par_q    <= head_par_d;
      head_ts_q     <= head_ts_d;
      head_ts_par_q <= head_ts_par_d;
      tail_vec_q    <= tail_vec_d;
      tail_par_q    <= tail_par_d;
      tail_ts_q     <= tail_ts_d;
      tail_ts_par_q <= tail_ts_par_d;
      occupancy_q   <= occupancy_d;
      next_index_q  <= next_index_d;
      control_par_q <= ^{occupancy_d, next_index_d};
    end
  end

  // The second copy sits in instances of its own, because synthesis merges
  // flops that load the same value.
  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(OCC_W)
  ) u_occupancy_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (occupancy_d),
      .q_o  (occupancy_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(INDEX_W)
  ) u_next_index_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (next_index_d),
      .q_o  (next_index_b)
  );

  // both entries are checked on every cycle
  assign parity_bad_o = (|(head_par_q ^ head_par_calc)) | (|(tail_par_q ^ tail_par_calc)) |
      (head_ts_par_q ^ (^head_ts_q)) | (tail_ts_par_q ^ (^tail_ts_q)) |
      control_bad | (occupancy_q != occupancy_b) | (next_index_q != next_index_b) |
      (occupancy == OCC_ILLEGAL);

  assign write_o = drain_write;
  assign write_index_o = found_index;
  assign write_code_o = found_code;
  assign write_ts_o = head_ts_q;
  assign write_ts_par_o = head_ts_par_q;
  assign head_mask_o = remaining;
  assign head_drop_o = head_valid & fifo_full_i;
  assign arrival_drop_o = arrival_i & ~push;

endmodule
