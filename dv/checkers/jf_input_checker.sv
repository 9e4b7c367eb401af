module jf_input_checker #(
    parameter int NUM_FAULTS = 256
) (
    clk,
    rst_n,
    enable_i,
    level_mode_i,
    status_clear_i,
    filter_len_i,
    sync_a,
    sync_b,
    count_q,
    level_q,
    gated_q,
    occ_q,
    status_q,
    parity_q,
    parity_err_q,
    sync_err_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [NUM_FAULTS-1:0] enable_i;
  input logic [NUM_FAULTS-1:0] level_mode_i;
  input logic [NUM_FAULTS-1:0] status_clear_i;
  input logic [NUM_FAULTS*FILTER_W-1:0] filter_len_i;
  input logic [NUM_FAULTS-1:0] sync_a;
  input logic [NUM_FAULTS-1:0] sync_b;
  input logic [NUM_FAULTS*FILTER_W-1:0] count_q;
  input logic [NUM_FAULTS-1:0] level_q;
  input logic [NUM_FAULTS-1:0] gated_q;
  input logic [NUM_FAULTS-1:0] occ_q;
  input logic [NUM_FAULTS-1:0] status_q;
  input logic [NUM_FAULTS-1:0] parity_q;
  input logic parity_err_q;
  input logic sync_err_q;

  logic [         NUM_FAULTS-1:0] settled;
  logic [         NUM_FAULTS-1:0] count_zero;
  logic [         NUM_FAULTS-1:0] count_bounded;
  logic [         NUM_FAULTS-1:0] parity_ok;
  logic [         NUM_FAULTS-1:0] status_set;
  logic [         NUM_FAULTS-1:0] chains_differ;
  logic [         NUM_FAULTS-1:0] both_moved;
  logic [         NUM_FAULTS-1:0] same_twice;
  logic [         NUM_FAULTS-1:0] one_late;
  logic [         NUM_FAULTS-1:0] taken;
  logic [         NUM_FAULTS-1:0] sample;

  // previous cycle
  logic                           past_valid;
  logic [NUM_FAULTS*FILTER_W-1:0] length_past;
  logic [         NUM_FAULTS-1:0] enable_past;
  logic [         NUM_FAULTS-1:0] level_past;
  logic [         NUM_FAULTS-1:0] move_past;
  logic [         NUM_FAULTS-1:0] agree_past;
  logic [         NUM_FAULTS-1:0] gated_past;
  logic [         NUM_FAULTS-1:0] occ_past;
  logic [         NUM_FAULTS-1:0] status_past;
  logic [         NUM_FAULTS-1:0] status_set_past;
  logic [         NUM_FAULTS-1:0] clear_only_past;
  logic [         NUM_FAULTS-1:0] sync_a_past;
  logic [         NUM_FAULTS-1:0] sync_b_past;
  logic [         NUM_FAULTS-1:0] sample_past;
  logic [         NUM_FAULTS-1:0] same_twice_past;
  logic [         NUM_FAULTS-1:0] one_late_past;

  for (genvar i = 0; i < NUM_FAULTS; i++) begin : g_fault
    logic [FILTER_W-1:0] count;
    assign count = count_q[i*FILTER_W+:FILTER_W];
    assign settled[i] = count >= filter_len_i[i*FILTER_W+:FILTER_W];
    assign count_zero[i] = count == '0;
    assign count_bounded[i] = count <= length_past[i*FILTER_W+:FILTER_W];
    assign parity_ok[i] = parity_q[i] == ^{count, level_q[i], gated_q[i], occ_q[i], status_q[i]};
  end

  assign status_set = enable_i & (occ_q | (level_mode_i & gated_q));
  assign chains_differ = sync_a ^ sync_b;

  // chains apart: both moved is a late chain catching up, both held is a broken chain
  assign both_moved = chains_differ & (sync_a ^ sync_a_past) & (sync_b ^ sync_b_past);
  assign same_twice = chains_differ & ~(sync_a ^ sync_a_past) & ~(sync_b ^ sync_b_past);
  assign one_late = ~chains_differ | ~(sync_a ^ sync_b_past) | ~(sync_b ^ sync_a_past);

  // last sample taken, the level or its opposite while a run counts
  assign taken = level_q ^ ~count_zero;
  assign sample = (chains_differ & (taken ^ both_moved)) | (~chains_differ & sync_a);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid      <= 1'b0;
      length_past     <= '0;
      enable_past     <= '0;
      level_past      <= '0;
      move_past       <= '0;
      agree_past      <= '0;
      gated_past      <= '0;
      occ_past        <= '0;
      status_past     <= '0;
      status_set_past <= '0;
      clear_only_past <= '0;
      sync_a_past     <= '0;
      sync_b_past     <= '0;
      sample_past     <= '0;
      same_twice_past <= '0;
      one_late_past   <= '0;
    end else begin
      past_valid      <= 1'b1;
      length_past     <= filter_len_i;
      enable_past     <= enable_i;
      level_past      <= level_q;
      move_past       <= (sample ^ level_q) & settled;
      agree_past      <= ~(sample ^ level_q);
      gated_past      <= gated_q;
      occ_past        <= occ_q;
      status_past     <= status_q;
      status_set_past <= status_set;
      clear_only_past <= status_clear_i & ~status_set;
      sync_a_past     <= sync_a;
      sync_b_past     <= sync_b;
      sample_past     <= sample;
      same_twice_past <= same_twice;
      one_late_past   <= one_late;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  // the disable condition reads the asynchronous reset as a plain level
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // occurrence and gated level
  a_occ_gated :
  assert property ((occ_q & ~gated_q) == '0);

  a_gated_level :
  assert property ((gated_q & ~level_q) == '0);

  a_occ_single :
  assert property (past_valid |-> (occ_q & occ_past) == '0);

  a_occ_rise :
  assert property (past_valid |-> occ_q == (gated_q & ~gated_past));

  a_gated_enable :
  assert property (past_valid |-> gated_q == (level_q & enable_past));

  // glitch filter on the late chain's sample
  a_count_bound :
  assert property (past_valid |-> &count_bounded);

  a_filter_sample :
  assert property (past_valid |-> taken == sample_past);

  a_level_move :
  assert property (past_valid |-> (level_q ^ level_past) == move_past);

  a_count_clear :
  assert property (past_valid |-> (agree_past & ~count_zero) == '0);

  // the same difference twice on a line that is not ignored
  a_sync_err :
  assert property (past_valid |-> sync_err_q == |(same_twice_past & enable_past));

  a_sync_err_late :
  assert property (past_valid && sync_err_q |-> |(~one_late_past & enable_past));

  // status
  a_status_set :
  assert property (past_valid |-> (status_set_past & ~status_q) == '0);

  a_status_cause :
  assert property (past_valid |-> (status_q & ~status_past & ~status_set_past) == '0);

  a_status_clear :
  assert property (past_valid |-> (status_q & clear_only_past) == '0);

  // parity, holds only while no upset is injected
  a_parity_word :
  assert property (&parity_ok);

  a_parity_quiet :
  assert property (!parity_err_q);

endmodule
