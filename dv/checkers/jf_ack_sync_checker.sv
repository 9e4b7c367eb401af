module jf_ack_sync_checker #(
    parameter int WIDTH = 3
) (
    clk,
    rst_n,
    chain_a,
    chain_b,
    held_a,
    held_b,
    level,
    ack_sync_err_q
);

  input logic clk;
  input logic rst_n;
  input logic [WIDTH-1:0] chain_a;
  input logic [WIDTH-1:0] chain_b;
  input logic [WIDTH-1:0] held_a;
  input logic [WIDTH-1:0] held_b;
  input logic [WIDTH-1:0] level;
  input logic ack_sync_err_q;

  logic [WIDTH-1:0] differ;
  logic [WIDTH-1:0] apart;
  logic [WIDTH-1:0] both_moved;
  logic [WIDTH-1:0] same_twice;
  logic [WIDTH-1:0] one_late;
  logic [WIDTH-1:0] sample;

  // previous cycle
  logic             past_valid;
  logic [WIDTH-1:0] chain_a_past;
  logic [WIDTH-1:0] chain_b_past;
  logic [WIDTH-1:0] apart_past;
  logic [WIDTH-1:0] sample_past;
  logic [WIDTH-1:0] same_twice_past;
  logic [WIDTH-1:0] one_late_past;

  assign differ = chain_a ^ chain_b;
  assign apart = held_a ^ held_b;

  // chains apart: both moved is a late chain catching up, both held is a broken chain
  assign both_moved = differ & (chain_a ^ chain_a_past) & (chain_b ^ chain_b_past);
  assign same_twice = differ & ~(chain_a ^ chain_a_past) & ~(chain_b ^ chain_b_past);
  assign one_late = ~differ | ~(chain_a ^ chain_b_past) | ~(chain_b ^ chain_a_past);

  // next level: the chains' common value, else the level kept or inverted on a swap
  assign sample = (differ & (level ^ both_moved)) | (~differ & chain_a);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid      <= 1'b0;
      chain_a_past    <= '0;
      chain_b_past    <= '0;
      apart_past      <= '0;
      sample_past     <= '0;
      same_twice_past <= '0;
      one_late_past   <= '0;
    end else begin
      past_valid      <= 1'b1;
      chain_a_past    <= chain_a;
      chain_b_past    <= chain_b;
      apart_past      <= apart;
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

  // the level follows the late chain while the held copies agree
  a_ack_level :
  assert property (past_valid |-> ((level ^ sample_past) & ~apart & ~apart_past) == '0);

  // the same difference twice or copies apart, never a chain one cycle late
  a_ack_sync_err :
  assert property (past_valid |-> ack_sync_err_q == |(same_twice_past | apart_past));

  a_ack_sync_err_late :
  assert property (past_valid && ack_sync_err_q |-> |(~one_late_past | apart_past));

endmodule
