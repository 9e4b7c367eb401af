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

  assign sync_a = u_dut.sync_a;
  assign sync_b = u_dut.sync_b;
  assign differ = sync_a ^ sync_b;

  for (genvar i = 0; i < NUM_FAULTS; i++) begin : g_count
    assign count_zero[i] = u_dut.count_q[i*4+:4] == 4'd0;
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
  logic [NUM_FAULTS-1:0] differ_prev;
  logic [NUM_FAULTS-1:0] differ_prev2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_prev    <= '0;
      keep_prev   <= '0;
      status_prev <= '0;
      gated_prev  <= '0;
      level_prev  <= '0;
      enable_prev <= '0;
      sync_a_prev <= '0;
      sync_b_prev <= '0;
      differ_prev <= '0;
      differ_prev2 <= '0;
    end else begin
      set_prev    <= enable_i & (occ_o | (level_mode_i & gated_o));
      keep_prev   <= status_o & ~status_clear_i;
      status_prev <= status_o;
      gated_prev  <= gated_o;
      level_prev  <= level_o;
      enable_prev <= enable_i;
      sync_a_prev <= sync_a;
      sync_b_prev <= sync_b;
      differ_prev <= differ;
      differ_prev2 <= differ_prev;
    end
  end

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

      // the filtered level moves only to a value both chains showed
      p_level_both_chains :
      assert (((level_o ^ level_prev) & ((sync_a_prev ^ level_o) | (sync_b_prev ^ level_o))) == '0);

      // a disagreement restarts the qualifying run
      p_count_restart : assert ((differ_prev & ~count_zero) == '0);

      // chains apart on two consecutive cycles, on a line that is not ignored
      p_sync_err : assert (sync_err_o == |(differ_prev2 & differ_prev & enable_prev));
    end
  end

  always @* begin
    if (rst_n) begin
      c_status_from_occ : cover (status_o[0] && !status_prev[0] && !level_mode_i[0]);
      c_status_with_clear : cover (status_o[1] && status_prev[1] && (set_prev[1]));
      c_sync_err : cover (sync_err_o);
      c_level_after_differ : cover (level_o[2] && !level_prev[2] && differ_prev2[2]);
    end
  end

endmodule
