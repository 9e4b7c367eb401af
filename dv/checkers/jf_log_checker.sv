module jf_log_checker #(
    parameter int NUM_FAULTS = 256,
    parameter int LOG_DEPTH  = 32
) (
    clk,
    rst_n,
    vec_slot_occ,
    ts_a,
    ts_b,
    ts_c,
    ts_vote,
    count_o,
    head_valid_o,
    fifo_full,
    fifo_write,
    fifo_pop,
    fifo_word,
    head_word,
    second_word,
    read_ptr,
    write_ptr,
    write_index,
    write_ts,
    occupancy_q,
    queue_control_a,
    queue_control_b,
    fifo_control_a,
    fifo_control_b,
    head_mask,
    head_drop,
    arrival_drop,
    tail_vec_q,
    group_sum_q,
    part_sum_q,
    total_q,
    internal_q,
    internal_par_q,
    parity_err_o,
    vote_err_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int GROUP_W = 32;
  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int NUM_GROUPS = (NUM_SLOTS + GROUP_W - 1) / GROUP_W;
  localparam int PAD_SLOTS = NUM_GROUPS * GROUP_W;
  localparam int VEC_W = NUM_FAULTS * CODE_W + NUM_INT;
  localparam int COUNT_W = 7;
  localparam int GROUP_SUM_W = 7;
  localparam int GROUPS_PER_PART = 4;
  localparam int NUM_PARTS = (NUM_GROUPS + GROUPS_PER_PART - 1) / GROUPS_PER_PART;
  localparam int PART_W = GROUP_SUM_W + 2;
  localparam int TOTAL_W = 11;
  localparam int TALLY_W = 16;
  localparam int WORD_W = INDEX_W + SEV_W + 1 + TS_W + 1;
  localparam int ADDR_W = $clog2(LOG_DEPTH);
  localparam int QUEUE_CONTROL_W = 2 + INDEX_W;
  localparam int FIFO_CONTROL_W = COUNT_W + 2 * ADDR_W + 2;

  input logic clk;
  input logic rst_n;
  input logic [PAD_SLOTS-1:0] vec_slot_occ;
  input logic [TS_W-1:0] ts_a;
  input logic [TS_W-1:0] ts_b;
  input logic [TS_W-1:0] ts_c;
  input logic [TS_W-1:0] ts_vote;
  input logic [COUNT_W-1:0] count_o;
  input logic head_valid_o;
  input logic fifo_full;
  input logic fifo_write;
  input logic fifo_pop;
  input logic [WORD_W-1:0] fifo_word;
  input logic [WORD_W-1:0] head_word;
  input logic [WORD_W-1:0] second_word;
  input logic [ADDR_W-1:0] read_ptr;
  input logic [ADDR_W-1:0] write_ptr;
  input logic [INDEX_W-1:0] write_index;
  input logic [TS_W-1:0] write_ts;
  input logic [1:0] occupancy_q;
  input logic [QUEUE_CONTROL_W-1:0] queue_control_a;
  input logic [QUEUE_CONTROL_W-1:0] queue_control_b;
  input logic [FIFO_CONTROL_W-1:0] fifo_control_a;
  input logic [FIFO_CONTROL_W-1:0] fifo_control_b;
  input logic [PAD_SLOTS-1:0] head_mask;
  input logic head_drop;
  input logic arrival_drop;
  input logic [VEC_W-1:0] tail_vec_q;
  input logic [NUM_GROUPS*GROUP_SUM_W-1:0] group_sum_q;
  input logic [NUM_PARTS*PART_W-1:0] part_sum_q;
  input logic [TOTAL_W-1:0] total_q;
  input logic [NUM_INT-1:0] internal_q;
  input logic internal_par_q;
  input logic parity_err_o;
  input logic vote_err_o;

  logic               past_valid;
  logic [COUNT_W-1:0] count_past;
  logic               write_past;
  logic               pop_past;
  logic [   TS_W-1:0] ts_past;
  logic [ WORD_W-1:0] word_past;

  // occurrences in and out, modulo the tally width
  logic [TALLY_W-1:0] tally_in;
  logic [TALLY_W-1:0] tally_written;
  logic [TALLY_W-1:0] tally_added;
  logic [TALLY_W-1:0] pending_queue;
  logic [TALLY_W-1:0] pending_pipe;
  logic [TALLY_W-1:0] tail_count;

  // last entry written
  logic               last_valid;
  logic [INDEX_W-1:0] last_index;
  logic [   TS_W-1:0] last_ts;
  logic [   TS_W-1:0] ts_step;
  logic               in_order;

  always_comb begin
    tail_count = '0;
    for (int fault = 0; fault < NUM_FAULTS; fault++) begin
      tail_count += TALLY_W'(|tail_vec_q[fault*CODE_W+:CODE_W]);
    end
    tail_count += TALLY_W'($countones(tail_vec_q[VEC_W-1-:NUM_INT]));
    pending_queue = TALLY_W'($countones(head_mask)) + ((occupancy_q == 2'd2) ? tail_count : '0);

    pending_pipe  = TALLY_W'(total_q);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      pending_pipe += TALLY_W'(group_sum_q[group*GROUP_SUM_W+:GROUP_SUM_W]);
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      pending_pipe += TALLY_W'(part_sum_q[part*PART_W+:PART_W]);
    end
  end

  assign ts_step = write_ts - last_ts;
  assign in_order = !last_valid || (!ts_step[TS_W-1] && ts_step != '0) ||
      (ts_step == '0 && write_index > last_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid    <= 1'b0;
      count_past    <= '0;
      write_past    <= 1'b0;
      pop_past      <= 1'b0;
      ts_past       <= '0;
      word_past     <= '0;
      tally_in      <= '0;
      tally_written <= '0;
      tally_added   <= '0;
      last_valid    <= 1'b0;
      last_index    <= '0;
      last_ts       <= '0;
    end else begin
      past_valid    <= 1'b1;
      count_past    <= count_o;
      write_past    <= fifo_write;
      pop_past      <= fifo_pop;
      ts_past       <= ts_vote;
      word_past     <= fifo_write ? fifo_word : '0;
      tally_in      <= tally_in + TALLY_W'($countones(vec_slot_occ));
      tally_written <= tally_written + TALLY_W'(fifo_write);
      tally_added   <= tally_added + TALLY_W'(total_q);
      if (fifo_write) begin
        last_valid <= 1'b1;
        last_index <= write_index;
        last_ts    <= write_ts;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  // the disable condition reads the asynchronous reset as a plain level
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // log FIFO
  a_count_bound :
  assert property (count_o <= COUNT_W'(LOG_DEPTH));

  a_full :
  assert property (fifo_full == (count_o == COUNT_W'(LOG_DEPTH)));

  a_no_write_full :
  assert property (!(fifo_write && fifo_full));

  a_no_pop_empty :
  assert property (fifo_pop |-> count_o != '0);

  a_count_step :
  assert property (past_valid |-> count_o == count_past + COUNT_W'(write_past) - COUNT_W'(pop_past));

  a_head_valid :
  assert property (head_valid_o == (count_o != '0));

  // places above the occupied ones reload on every edge
  a_head_reload :
  assert property (past_valid && count_past == '0 |-> head_word == word_past);

  a_second_reload :
  assert property (past_valid && count_past <= COUNT_W'(1) |->
      second_word == ((count_past == COUNT_W'(1) && !pop_past) ? word_past : '0));

  a_pointers_empty :
  assert property (count_o == '0 |-> read_ptr == write_ptr);

  // both copies of each control word, holds only while no upset is injected
  a_fifo_copies :
  assert property (fifo_control_a == fifo_control_b);

  a_queue_copies :
  assert property (queue_control_a == queue_control_b);

  // occurrence queue
  a_queue_bound :
  assert property (occupancy_q <= 2'd2);

  a_head_drop :
  assert property (head_drop |-> !fifo_write && occupancy_q != 2'd0);

  a_arrival_drop :
  assert property (arrival_drop |-> occupancy_q == 2'd2 && vec_slot_occ != '0);

  // timestamp steps by exactly one
  a_ts_step :
  assert property (past_valid |-> ts_vote == ts_past + 1'b1);

  // every occurrence is logged or counted exactly once
  a_conservation :
  assert property (tally_in == tally_written + tally_added + pending_queue + pending_pipe);

  // entries in timestamp order, rising index within one timestamp
  a_order :
  assert property (fifo_write |-> in_order);

  // detectors stay quiet while nothing is injected
  a_ts_agree :
  assert property (ts_a == ts_b && ts_b == ts_c);

  a_vote_quiet :
  assert property (!vote_err_o);

  a_parity_quiet :
  assert property (!parity_err_o);

  a_parity_internal :
  assert property (internal_par_q == ^internal_q);

  c_full_pop :
  cover property (fifo_full && fifo_pop);

  c_both_drop :
  cover property (head_drop && arrival_drop);

  c_queue_two :
  cover property (occupancy_q == 2'd2 && fifo_write);

endmodule
