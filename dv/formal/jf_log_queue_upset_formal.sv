module jf_log_queue_upset_formal #(
    parameter int NUM_FAULTS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_FAULTS*3-1:0] code_i,
    input logic [             9:0] internal_i,
    input logic                    fifo_full_i,
    input logic [             4:0] upset_sel
);

  `include "jf_defs.vh"

  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int PAD_SLOTS = 32;
  localparam int CONTROL_W = 2 + INDEX_W;
  localparam int NUM_SITES = 2 * CONTROL_W + 1;

  logic [NUM_SLOTS-1:0] presented;
  logic                 arrival;
  logic [     TS_W-1:0] ts_count;

  always @(posedge clk) ts_count <= ts_count + 1'b1;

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
  logic                 ref_write_o;
  logic [  INDEX_W-1:0] ref_write_index_o;
  logic [   CODE_W-1:0] ref_write_code_o;
  logic [     TS_W-1:0] ref_write_ts_o;
  logic                 ref_write_ts_par_o;
  logic [PAD_SLOTS-1:0] ref_head_mask_o;
  logic                 ref_head_drop_o;
  logic                 ref_arrival_drop_o;
  logic                 ref_parity_bad_o;

  // the sby script inverts one control flop output of u_dut per cycle, chosen by upset_sel
  jf_log_queue #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_i        (code_i),
      .internal_i    (internal_i),
      .ts_i          (ts_count),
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

  jf_log_queue #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_i        (code_i),
      .internal_i    (internal_i),
      .ts_i          (ts_count),
      .arrival_i     (arrival),
      .fifo_full_i   (fifo_full_i),
      .write_o       (ref_write_o),
      .write_index_o (ref_write_index_o),
      .write_code_o  (ref_write_code_o),
      .write_ts_o    (ref_write_ts_o),
      .write_ts_par_o(ref_write_ts_par_o),
      .head_mask_o   (ref_head_mask_o),
      .head_drop_o   (ref_head_drop_o),
      .arrival_drop_o(ref_arrival_drop_o),
      .parity_bad_o  (ref_parity_bad_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // Control words as read in the upset copy, with the bit that the script inverts
  // for each value of upset_sel: copy A 1 to 12, copy B 13 to 24, parity 25.
  logic [CONTROL_W-1:0] dut_a;
  logic [CONTROL_W-1:0] dut_b;
  logic [CONTROL_W-1:0] ref_a;
  logic [CONTROL_W-1:0] ref_b;
  logic [CONTROL_W-1:0] flip_a;
  logic [CONTROL_W-1:0] flip_b;
  logic                 flip_par;
  logic                 upset;

  assign dut_a = {u_dut.next_index_q, u_dut.occupancy_q};
  assign dut_b = {u_dut.u_next_index_b.value_q, u_dut.u_occupancy_b.value_q};
  assign ref_a = {u_ref.next_index_q, u_ref.occupancy_q};
  assign ref_b = {u_ref.u_next_index_b.value_q, u_ref.u_occupancy_b.value_q};
  assign upset = upset_sel != '0 && upset_sel <= 5'(NUM_SITES);

  always @* begin
    flip_a = '0;
    flip_b = '0;
    flip_par = 1'b0;
    if (upset_sel >= 5'd1 && upset_sel <= 5'd12) flip_a[upset_sel-5'd1] = 1'b1;
    if (upset_sel >= 5'd13 && upset_sel <= 5'd24) flip_b[upset_sel-5'd13] = 1'b1;
    if (upset_sel == 5'd25) flip_par = 1'b1;
  end

  // any single control bit upset per cycle leaves every output as in the reference
  always @* begin
    if (rst_n) begin
      p_write : assert (write_o == ref_write_o);
      p_write_index : assert (!write_o || write_index_o == ref_write_index_o);
      p_write_code : assert (!write_o || write_code_o == ref_write_code_o);
      p_write_ts : assert (write_ts_o == ref_write_ts_o && write_ts_par_o == ref_write_ts_par_o);
      p_head_mask : assert (head_mask_o == ref_head_mask_o);
      p_head_drop : assert (head_drop_o == ref_head_drop_o);
      p_arrival_drop : assert (arrival_drop_o == ref_arrival_drop_o);
      p_detected : assert (parity_bad_o == (upset || ref_parity_bad_o));

      // the upset copy holds the reference state apart from the bit read inverted
      p_state_a : assert (dut_a == (ref_a ^ flip_a));
      p_state_b : assert (dut_b == (ref_b ^ flip_b));
      p_state_par : assert (u_dut.control_par_q == (u_ref.control_par_q ^ flip_par));
      p_state_entries : assert (u_dut.head_vec_q == u_ref.head_vec_q &&
          u_dut.head_par_q == u_ref.head_par_q && u_dut.head_ts_q == u_ref.head_ts_q &&
          u_dut.head_ts_par_q == u_ref.head_ts_par_q && u_dut.tail_vec_q == u_ref.tail_vec_q &&
          u_dut.tail_par_q == u_ref.tail_par_q && u_dut.tail_ts_q == u_ref.tail_ts_q &&
          u_dut.tail_ts_par_q == u_ref.tail_ts_par_q);

      // the reference keeps its copies equal and its parity right
      p_ref_copies : assert (ref_a == ref_b);
      p_ref_parity : assert (u_ref.control_par_q == ^ref_a);
    end
  end

  always @* begin
    if (rst_n) begin
      c_upset_drain : cover (upset && write_o && u_ref.occupancy_q == 2'd2);
      c_upset_index : cover (upset_sel == 5'd3 && write_o && u_ref.next_index_q != '0);
    end
  end

endmodule
