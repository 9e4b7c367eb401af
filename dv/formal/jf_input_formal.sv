module jf_input_formal #(
    parameter int NUM_FAULTS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_FAULTS-1:0] fault_i,
    input logic [  NUM_FAULTS-1:0] inject_i,
    input logic [NUM_FAULTS*4-1:0] filter_len_i,
    input logic [  NUM_FAULTS-1:0] level_mode_i,
    input logic [  NUM_FAULTS-1:0] enable_i,
    input logic [  NUM_FAULTS-1:0] status_clear_i
);

  `include "jf_defs.vh"

  logic [NUM_FAULTS-1:0] level_o;
  logic [NUM_FAULTS-1:0] gated_o;
  logic [NUM_FAULTS-1:0] occ_o;
  logic [NUM_FAULTS-1:0] status_o;
  logic                  parity_err_o;
  logic                  sync_err_o;

  jf_input #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault_i       (fault_i),
      .inject_i      (inject_i),
      .filter_len_i  (filter_len_i),
      .level_mode_i  (level_mode_i),
      .enable_i      (enable_i),
      .status_clear_i(status_clear_i),
      .level_o       (level_o),
      .gated_o       (gated_o),
      .occ_o         (occ_o),
      .status_o      (status_o),
      .parity_err_o  (parity_err_o),
      .sync_err_o    (sync_err_o)
  );

  // chain B is cut in the proof script, so it can show any value at any time
  logic [NUM_FAULTS-1:0] sync_a;
  logic [NUM_FAULTS-1:0] sync_b;
  logic [NUM_FAULTS-1:0] differ;
  logic [NUM_FAULTS-1:0] count_zero;
  logic [NUM_FAULTS-1:0] settled;
  logic [NUM_FAULTS-1:0] taken;
  logic [NUM_FAULTS-1:0] sample;
  logic [NUM_FAULTS-1:0] both_moved;
  logic [NUM_FAULTS-1:0] same_twice;
  logic [NUM_FAULTS-1:0] one_late;
  logic [NUM_FAULTS-1:0] b_late;
  logic [NUM_FAULTS-1:0] a_late;

  assign sync_a = u_dut.sync_a;
  assign sync_b = u_dut.sync_b;
  assign differ = sync_a ^ sync_b;

  for (genvar i = 0; i < NUM_FAULTS; i++) begin : g_count
    assign count_zero[i] = u_dut.count_q[i*4+:4] == 4'd0;
    assign settled[i] = u_dut.count_q[i*4+:4] >= filter_len_i[i*4+:4];
  end

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // previous cycle
  logic [NUM_FAULTS-1:0] set_prev;
  logic [NUM_FAULTS-1:0] keep_prev;
  logic [NUM_FAULTS-1:0] status_prev;
  logic [NUM_FAULTS-1:0] gated_prev;
  logic [NUM_FAULTS-1:0] level_prev;
  logic [NUM_FAULTS-1:0] enable_prev;
  logic [NUM_FAULTS-1:0] sync_a_prev;
  logic [NUM_FAULTS-1:0] sync_b_prev;
  logic [NUM_FAULTS-1:0] sample_prev;
  logic [NUM_FAULTS-1:0] settled_prev;
  logic [NUM_FAULTS-1:0] same_twice_prev;
  logic [NUM_FAULTS-1:0] both_moved_prev;
  logic [NUM_FAULTS-1:0] one_late_prev;
  logic [NUM_FAULTS-1:0] b_late_q;
  logic [NUM_FAULTS-1:0] a_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_prev        <= '0;
      keep_prev       <= '0;
      status_prev     <= '0;
      gated_prev      <= '0;
      level_prev      <= '0;
      enable_prev     <= '0;
      sync_a_prev     <= '0;
      sync_b_prev     <= '0;
      sample_prev     <= '0;
      settled_prev    <= '0;
      same_twice_prev <= '0;
      both_moved_prev <= '0;
      one_late_prev   <= '0;
      b_late_q        <= '1;
      a_late_q        <= '1;
    end else begin
      set_prev        <= enable_i & (occ_o | (level_mode_i & gated_o));
      keep_prev       <= status_o & ~status_clear_i;
      status_prev     <= status_o;
      gated_prev      <= gated_o;
      level_prev      <= level_o;
      enable_prev     <= enable_i;
      sync_a_prev     <= sync_a;
      sync_b_prev     <= sync_b;
      sample_prev     <= sample;
      settled_prev    <= settled;
      same_twice_prev <= same_twice;
      both_moved_prev <= both_moved;
      one_late_prev   <= one_late;
      b_late_q        <= b_late;
      a_late_q        <= a_late;
    end
  end

  // chains apart: both moved is a late chain catching up, both held is a broken chain
  assign both_moved = differ & (sync_a ^ sync_a_prev) & (sync_b ^ sync_b_prev);
  assign same_twice = differ & ~(sync_a ^ sync_a_prev) & ~(sync_b ^ sync_b_prev);
  assign one_late = ~differ | ~(sync_a ^ sync_b_prev) | ~(sync_b ^ sync_a_prev);

  // last sample taken, the level or its opposite while a run counts
  assign taken = level_o ^ ~count_zero;
  assign sample = (differ & (taken ^ both_moved)) | (~differ & sync_a);

  // one chain has shown the other's previous sample in every cycle since reset
  assign b_late = b_late_q & ~(sync_b ^ sync_a_prev);
  assign a_late = a_late_q & ~(sync_a ^ sync_b_prev);

  always @* begin
    if (rst_n) begin
      // an enabled occurrence, or an enabled level-mode fault held high, sets status
      p_status_set : assert ((set_prev & ~status_o) == '0);
      p_status_sticky : assert ((keep_prev & ~status_o) == '0);
      p_status_cause : assert ((status_o & ~status_prev & ~set_prev) == '0);

      // an occurrence is a rising edge of the gated level
      p_occ_rise : assert (occ_o == (gated_o & ~gated_prev));
      p_gated_level : assert (gated_o == (level_o & enable_prev));
      p_parity_quiet : assert (!parity_err_o);

      // the filter holds the sample it took, moves to it once settled, and
      // restarts when the sample equals the level
      p_filter_sample : assert (taken == sample_prev);
      p_level_move : assert ((level_o ^ level_prev) == ((sample_prev ^ level_prev) & settled_prev));
      p_count_restart : assert ((~(sample_prev ^ level_prev) & ~count_zero) == '0);

      // a chain one cycle late is followed
      p_late_b : assert ((b_late_q & (taken ^ sync_b_prev)) == '0);
      p_late_a : assert ((a_late_q & (taken ^ sync_a_prev)) == '0);

      // the chain fault comes only from the same difference twice on a line
      // that is not ignored, never from a chain one cycle late
      p_sync_err_set : assert (!(|(same_twice_prev & enable_prev)) || sync_err_o);
      p_sync_err_cause : assert (!sync_err_o || |(same_twice_prev & enable_prev));
      p_sync_err_late : assert (!sync_err_o || |(~one_late_prev & enable_prev));

      // history the proof needs
      p_history :
      assert (u_dut.differ_q == (sync_a_prev ^ sync_b_prev) && u_dut.last_a_q == sync_a_prev);
    end
  end

  always @* begin
    if (rst_n) begin
      c_status_from_occ : cover (status_o[0] && !status_prev[0] && !level_mode_i[0]);
      c_status_with_clear : cover (status_o[1] && status_prev[1] && (set_prev[1]));
      c_sync_err : cover (sync_err_o);
      c_level_after_swap : cover (level_o[2] && !level_prev[2] && both_moved_prev[2]);
      c_swap_quiet : cover (both_moved_prev[3] && enable_prev[3] && !sync_err_o);
      c_late_b_run :
      cover (b_late_q[4] && level_o[4] && !level_prev[4] && filter_len_i[19:16] == 4'd2);
    end
  end

endmodule
