module jf_input #(
    parameter integer NUM_FAULTS = 256
) (
    clk,
    rst_n,
    fault_i,
    inject_i,
    filter_len_i,
    level_mode_i,
    enable_i,
    status_clear_i,
    level_o,
    gated_o,
    occ_o,
    status_o,
    parity_err_o,
    sync_err_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM_FAULTS-1:0] fault_i;
  input wire [NUM_FAULTS-1:0] inject_i;
  input wire [NUM_FAULTS*FILTER_W-1:0] filter_len_i;
  input wire [NUM_FAULTS-1:0] level_mode_i;
  input wire [NUM_FAULTS-1:0] enable_i;
  input wire [NUM_FAULTS-1:0] status_clear_i;
  output wire [NUM_FAULTS-1:0] level_o;
  output wire [NUM_FAULTS-1:0] gated_o;
  output wire [NUM_FAULTS-1:0] occ_o;
  output wire [NUM_FAULTS-1:0] status_o;
  output wire parity_err_o;
  output wire sync_err_o;

  wire [         NUM_FAULTS-1:0] line;
  wire [         NUM_FAULTS-1:0] sync_a;
  wire [         NUM_FAULTS-1:0] sync_b;
  wire [         NUM_FAULTS-1:0] chains_differ;
  wire [         NUM_FAULTS-1:0] chains_swap;
  wire [         NUM_FAULTS-1:0] chains_again;

  reg  [NUM_FAULTS*FILTER_W-1:0] count_q;
  reg  [         NUM_FAULTS-1:0] level_q;
  reg  [         NUM_FAULTS-1:0] gated_q;
  reg  [         NUM_FAULTS-1:0] occ_q;
  reg  [         NUM_FAULTS-1:0] status_q;
  reg  [         NUM_FAULTS-1:0] parity_q;
  reg                            parity_err_q;
  reg  [         NUM_FAULTS-1:0] differ_q;
  reg  [         NUM_FAULTS-1:0] last_a_q;
  reg                            sync_err_q;

  wire [NUM_FAULTS*FILTER_W-1:0] count_d;
  wire [         NUM_FAULTS-1:0] level_d;
  wire [         NUM_FAULTS-1:0] gated_d;
  wire [         NUM_FAULTS-1:0] occ_d;
  wire [         NUM_FAULTS-1:0] status_d;
  wire [         NUM_FAULTS-1:0] parity_d;
  wire [         NUM_FAULTS-1:0] parity_bad;

  // injection ahead of both chains
  assign line = fault_i | inject_i;

  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(NUM_FAULTS)
  ) u_sync_a (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (line),
      .q_o  (sync_a)
  );

  (* keep_hierarchy *)
  jf_sync #(
      .WIDTH(NUM_FAULTS)
  ) u_sync_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (line),
      .q_o  (sync_b)
  );

  // A chain that samples an edge one cycle late differs from the other for
  // one cycle, or for two cycles in opposite directions when the late chain
  // catches up as the early one moves again. Only the same difference on two
  // consecutive cycles is a broken chain.
  assign chains_differ = sync_a ^ sync_b;
  assign chains_swap   = chains_differ & differ_q & (sync_a ^ last_a_q);
  assign chains_again  = chains_differ & differ_q & ~(sync_a ^ last_a_q);

  genvar i;
  generate
    for (i = 0; i < NUM_FAULTS; i = i + 1) begin : g_fault
      wire [FILTER_W-1:0] count;
      wire [FILTER_W-1:0] length;
      wire                differ;
      wire                counting;
      wire                settled;

      assign count = count_q[i*FILTER_W+:FILTER_W];
      assign length = filter_len_i[i*FILTER_W+:FILTER_W];
      assign settled = count >= length;
      assign counting = |count;

      // While the chains differ the filter takes the late chain's sample: the
      // last one counted, or on a swap the value the early chain left.
      assign differ = chains_differ[i] ? (counting ^ chains_swap[i]) : (sync_a[i] ^ level_q[i]);
      assign level_d[i] = level_q[i] ^ (differ & settled);
      assign count_d[i*FILTER_W+:FILTER_W] = (differ & ~settled) ? count + 1'b1 : {FILTER_W{1'b0}};

      // gated level and occurrence
      assign gated_d[i] = level_d[i] & enable_i[i];
      assign occ_d[i] = gated_d[i] & ~gated_q[i];

      // sticky status, set wins over clear
      assign status_d[i] = (enable_i[i] & (occ_q[i] | (level_mode_i[i] & gated_q[i]))) |
          (status_q[i] & ~status_clear_i[i]);

      // parity
      assign parity_d[i] = ^{count_d[i*FILTER_W+:FILTER_W], level_d[i], gated_d[i], occ_d[i],
                             status_d[i]};
      assign parity_bad[i] = parity_q[i] ^ (^{count, level_q[i], gated_q[i], occ_q[i], status_q[i]});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {NUM_FAULTS * FILTER_W{1'b0}};
      level_q      <= {NUM_FAULTS{1'b0}};
      gated_q      <= {NUM_FAULTS{1'b0}};
      occ_q        <= {NUM_FAULTS{1'b0}};
      status_q     <= {NUM_FAULTS{1'b0}};
      parity_q     <= {NUM_FAULTS{1'b0}};
      parity_err_q <= 1'b0;
      differ_q     <= {NUM_FAULTS{1'b0}};
      last_a_q     <= {NUM_FAULTS{1'b0}};
      sync_err_q   <= 1'b0;
    end else begin
      count_q      <= count_d;
      level_q      <= level_d;
      gated_q      <= gated_d;
      occ_q        <= occ_d;
      status_q     <= status_d;
      parity_q     <= parity_d;
      parity_err_q <= |parity_bad;
      differ_q     <= chains_differ;
      last_a_q     <= sync_a;
      sync_err_q   <= |(chains_again & enable_i);
    end
  end

  assign level_o      = level_q;
  assign gated_o      = gated_q;
  assign occ_o        = occ_q;
  assign status_o     = status_q;
  assign parity_err_o = parity_err_q;
  assign sync_err_o   = sync_err_q;

endmodule
