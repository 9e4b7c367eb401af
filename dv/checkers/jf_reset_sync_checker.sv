module jf_reset_sync_checker (
    clk,
    rst_n,
    rst_sync_n,
    chain_a,
    chain_b,
    rst_sync_err_q
);

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic chain_a;
  input logic chain_b;
  input logic rst_sync_err_q;

  logic differ_past;
  logic differ_past2;
  logic reset_seen;

  // history cleared by the port reset, like the synchronizer's own flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_past  <= 1'b0;
      differ_past2 <= 1'b0;
    end else begin
      differ_past  <= chain_a ^ chain_b;
      differ_past2 <= differ_past;
    end
  end

  // A pulse on rst_n between two edges is not seen by disable iff, which
  // samples at the edge, so the pulse is held here until the next edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  default clocking cb @(posedge clk);
  endclocking

  // internal reset only while both chains hold it
  a_reset_both :
  assert property (rst_sync_n == (chain_a || chain_b));

  // once released, only rst_n resets the block
  /* verilator lint_off SYNCASYNCNET */
  a_stays_released :
  assert property (disable iff (!rst_n || reset_seen) rst_sync_n |=> rst_sync_n);

  // chains apart on two consecutive cycles
  a_rst_sync_err :
  assert property (disable iff (!rst_sync_n) rst_sync_err_q == (differ_past && differ_past2));
  /* verilator lint_on SYNCASYNCNET */

  c_one_cycle_apart :
  cover property (rst_sync_n && differ_past && !differ_past2 && !(chain_a ^ chain_b));

  c_error :
  cover property (rst_sync_err_q);

endmodule
