module jf_log_first #(
    parameter integer NUM_GROUPS = 1
) (
    clk,
    rst_n,
    slot_occ_i,
    slot_code_i,
    ts_i,
    clear_i,
    valid_o,
    index_o,
    sev_o,
    esc_o,
    ts_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_W = 32;
  localparam integer NUM_SLOTS = NUM_GROUPS * GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_SLOTS-1:0] slot_occ_i;
  input wire [NUM_SLOTS*CODE_W-1:0] slot_code_i;
  input wire [TS_W-1:0] ts_i;
  input wire clear_i;
  output wire valid_o;
  output wire [INDEX_W-1:0] index_o;
  output wire [SEV_W-1:0] sev_o;
  output wire esc_o;
  output wire [TS_W-1:0] ts_o;
  output wire parity_bad_o;

  reg                valid_q;
  reg  [INDEX_W-1:0] index_q;
  reg  [ CODE_W-1:0] code_q;
  reg  [   TS_W-1:0] ts_q;
  reg                par_q;

  reg                valid_d;
  reg  [INDEX_W-1:0] index_d;
  reg  [ CODE_W-1:0] code_d;
  reg  [   TS_W-1:0] ts_d;

  wire               found;
  wire [INDEX_W-1:0] found_index;
  wire [ CODE_W-1:0] found_code;
  wire               capture;
  /* verilator lint_off UNUSEDSIGNAL */
  // the capture needs the lowest index only
  wire               found_multiple;
  /* verilator lint_on UNUSEDSIGNAL */

  jf_log_find #(
      .NUM_GROUPS(NUM_GROUPS),
      .DATA_W    (CODE_W)
  ) u_find (
      .request_i (slot_occ_i),
      .data_i    (slot_code_i),
      .found_o   (found),
      .multiple_o(found_multiple),
      .index_o   (found_index),
      .data_o    (found_code)
  );

  // a capture wins over a clear on the same edge
  assign capture = found & (~valid_q | clear_i);

  always @* begin
    valid_d = valid_q;
    index_d = index_q;
    code_d  = code_q;
    ts_d    = ts_q;
    if (capture) begin
      valid_d = 1'b1;
      index_d = found_index;
      code_d  = found_code;
      ts_d    = ts_i;
    end else if (clear_i) begin
      valid_d = 1'b0;
      index_d = {INDEX_W{1'b0}};
      code_d  = {CODE_W{1'b0}};
      ts_d    = {TS_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      index_q <= {INDEX_W{1'b0}};
      code_q  <= {CODE_W{1'b0}};
      ts_q    <= {TS_W{1'b0}};
      par_q   <= 1'b0;
    end else begin
      valid_q <= valid_d;
      index_q <= index_d;
      code_q  <= code_d;
      ts_q    <= ts_d;
      par_q   <= ^{valid_d, index_d, code_d, ts_d};
    end
  end

  assign parity_bad_o = par_q ^ (^{valid_q, index_q, code_q, ts_q});

  assign valid_o = valid_q;
  assign index_o = index_q;
  assign sev_o = code_q[SEV_W-1:0];
  assign esc_o = code_q[CODE_ESC_BIT];
  assign ts_o = ts_q;

endmodule
