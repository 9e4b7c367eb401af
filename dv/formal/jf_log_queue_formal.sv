module jf_log_queue_formal #(
    parameter int NUM_FAULTS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_FAULTS*3-1:0] code_i,
    input logic [             6:0] internal_i,
    input logic [            63:0] ts_i,
    input logic                    fifo_full_i
);

  `include "jf_defs.vh"

  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int PAD_SLOTS = 32;
  localparam int VEC_W = NUM_FAULTS * CODE_W + NUM_INT;
  localparam int SLOT_W = 5;
  localparam int TALLY_W = 8;

  logic [NUM_SLOTS-1:0] presented;
  logic                 arrival;

  always @* begin
    for (int i = 0; i < NUM_FAULTS; i++) presented[i] = |code_i[i*CODE_W+:CODE_W];
    presented[NUM_SLOTS-1:NUM_FAULTS] = internal_i;
  end
  assign arrival = |presented;

  logic                 write_o;
  logic [  INDEX_W-1:0] write_index_o;
  logic [   CODE_W-1:0] write_code_o;
  logic [     TS_W-1:0] write_ts_o;
  logic                 write_ts_par_o;
  logic [PAD_SLOTS-1:0] head_mask_o;
  logic                 head_drop_o;
  logic                 arrival_drop_o;
  logic                 parity_bad_o;

  // the FIFO full flag is left free, which covers every fill pattern
  jf_log_queue #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_i        (code_i),
      .internal_i    (internal_i),
      .ts_i          (ts_i),
      .arrival_i     (arrival),
      .fifo_full_i   (fifo_full_i),
      .write_o       (write_o),
      .write_index_o (write_index_o),
      .write_code_o  (write_code_o),
      .write_ts_o    (write_ts_o),
      .write_ts_par_o(write_ts_par_o),
      .head_mask_o   (head_mask_o),
      .head_drop_o   (head_drop_o),
      .arrival_drop_o(arrival_drop_o),
      .parity_bad_o  (parity_bad_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  // one slot, chosen freely and held
  logic [SLOT_W-1:0] slot;
  always @(posedge clk) slot <= slot;

  // codes as the classifier makes them
  always @* begin
    assume (rst_n == !first);
    assume (slot < SLOT_W'(NUM_SLOTS));
    for (int i = 0; i < NUM_FAULTS; i++) begin
      assume (code_i[i*CODE_W+:CODE_W] == '0 || code_i[i*CODE_W+:SEV_W] != SEV_IGNORE);
    end
  end

  // the slot in the tail entry, and whether the tail holds anything
  logic tail_has_slot;
  logic tail_any;
  always @* begin
    tail_any = |u_dut.tail_vec_q;
    tail_has_slot = 1'b0;
    for (int i = 0; i < NUM_FAULTS; i++) begin
      if (slot == SLOT_W'(i)) tail_has_slot = |u_dut.tail_vec_q[i*CODE_W+:CODE_W];
    end
    for (int i = 0; i < NUM_INT; i++) begin
      if (slot == SLOT_W'(NUM_FAULTS + i)) tail_has_slot = u_dut.tail_vec_q[NUM_FAULTS*CODE_W+i];
    end
  end

  // occurrences of the slot in, out and still queued
  logic [TALLY_W-1:0] in_q;
  logic [TALLY_W-1:0] out_q;
  logic [TALLY_W-1:0] queued;
  logic               written;
  logic               dropped_head;
  logic               dropped_arrival;

  assign written = write_o && write_index_o == INDEX_W'(slot);
  assign dropped_head = head_drop_o && head_mask_o[slot];
  assign dropped_arrival = arrival_drop_o && presented[slot];
  assign queued = TALLY_W'(head_mask_o[slot]) +
      TALLY_W'(u_dut.occupancy_q == 2'd2 && tail_has_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q  <= '0;
      out_q <= '0;
    end else begin
      in_q  <= in_q + TALLY_W'(presented[slot]);
      out_q <= out_q + TALLY_W'(written) + TALLY_W'(dropped_head) + TALLY_W'(dropped_arrival);
    end
  end

  always @* begin
    if (rst_n) begin
      // every occurrence is written, counted as overflow or still queued, once
      p_slot_conserved : assert (in_q == out_q + queued);

      // a write carries the code of the slot it names
      if (written && slot < SLOT_W'(NUM_FAULTS)) begin
        p_write_code : assert (write_code_o != '0);
      end
      p_write_in_range : assert (!write_o || write_index_o < INDEX_W'(NUM_SLOTS));
      p_no_write_and_drop : assert (!(write_o && head_drop_o));
      p_arrival_drop_full : assert (!arrival_drop_o || (u_dut.occupancy_q == 2'd2 && arrival));
      p_occupancy : assert (u_dut.occupancy_q <= 2'd2);

      // progress: a queued entry drains one occurrence on every edge the FIFO has room
      p_drain_progress : assert (u_dut.occupancy_q == 2'd0 || fifo_full_i || write_o);
      p_head_pending : assert (u_dut.occupancy_q == 2'd0 || head_mask_o != '0);
      p_tail_pending : assert (u_dut.occupancy_q != 2'd2 || tail_any);
      p_parity_quiet : assert (!parity_bad_o);
    end
  end

  always @* begin
    if (rst_n) begin
      c_two_and_drop : cover (u_dut.occupancy_q == 2'd2 && head_drop_o && arrival_drop_o);
      c_drain_three : cover (written && in_q == 8'd3 && out_q == 8'd2);
    end
  end

endmodule
