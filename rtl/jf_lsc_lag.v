module jf_lsc_lag #(
    parameter integer LAG = 2,
    parameter integer MISC_W = 64,
    parameter integer IN_W = 16
) (
    clk,
    rst_n,
    stop_i,
    m_vec_i,
    m_fire_i,
    m_run_i,
    in_i,
    in_hold_i,
    m_req_ready_i,
    m_rsp_valid_i,
    m_rsp_data_i,
    m_rsp_error_i,
    m_in_o,
    dm_vec_o,
    dm_fire_o,
    dm_valid_o,
    dm_parity_o,
    c_req_ready_o,
    c_rsp_valid_o,
    c_rsp_data_o,
    c_rsp_error_o,
    c_in_o,
    c_run_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = CMP_MISC_LSB + MISC_W;
  localparam integer INV_W = INV_OTHER_LSB + IN_W;

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire [CMP_W-1:0] m_vec_i;
  input wire m_fire_i;
  input wire m_run_i;
  input wire [IN_W-1:0] in_i;
  input wire in_hold_i;
  input wire m_req_ready_i;
  input wire m_rsp_valid_i;
  input wire [WORD_W-1:0] m_rsp_data_i;
  input wire m_rsp_error_i;
  output wire [IN_W-1:0] m_in_o;
  output wire [CMP_W-1:0] dm_vec_o;
  output wire dm_fire_o;
  output wire dm_valid_o;
  output wire dm_parity_o;
  output wire c_req_ready_o;
  output wire c_rsp_valid_o;
  output wire [WORD_W-1:0] c_rsp_data_o;
  output wire c_rsp_error_o;
  output wire [IN_W-1:0] c_in_o;
  output wire c_run_o;

  reg  [         IN_W-1:0] m_in_q;
  reg                      m_in_parity_q;

  wire [         IN_W-1:0] m_in_d;
  wire                     m_in_err;
  wire [        INV_W-1:0] m_inv;
  wire [(LAG+1)*CMP_W-1:0] vec_chain;
  wire [            LAG:0] fire_chain;
  wire [            LAG:0] valid_chain;
  wire [            LAG:0] parity_chain;
  wire [(LAG+1)*INV_W-1:0] inv_chain;
  wire [        INV_W-1:0] c_inv;

  // other inputs of M
  assign m_in_d = in_hold_i ? {IN_W{1'b0}} : in_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_in_q        <= {IN_W{1'b0}};
      m_in_parity_q <= 1'b0;
    end else begin
      m_in_q        <= m_in_d;
      m_in_parity_q <= ^m_in_d;
    end
  end

  // An upset in m_in_q reaches both cores alike, so the compare cannot see
  // it. Its parity error is folded into the cycle's delay-line parity instead.
  assign m_in_err = ^{m_in_q, m_in_parity_q};

  assign m_inv = {m_in_q, m_run_i, m_rsp_error_i, m_rsp_data_i, m_rsp_valid_i, m_req_ready_i};

  assign vec_chain[CMP_W-1:0] = m_vec_i;
  assign fire_chain[0] = m_fire_i;
  assign valid_chain[0] = m_run_i;
  assign parity_chain[0] = m_run_i ^ m_fire_i ^ m_in_err;
  assign inv_chain[INV_W-1:0] = m_inv;

  // LAG stages each way, so that C's inputs and the compare input both land
  // LAG edges after M's
  genvar k;
  generate
    for (k = 0; k < LAG; k = k + 1) begin : g_stage
      reg [CMP_W-1:0] vec_q;
      reg             fire_q;
      reg             valid_q;
      reg             parity_q;
      reg [INV_W-1:0] inv_q;

      // M's outputs, the vector itself is not cleared since valid gates it
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vec_q    <= {CMP_W{1'b0}};
          fire_q   <= 1'b0;
          valid_q  <= 1'b0;
          parity_q <= 1'b0;
        end else begin
          vec_q    <= vec_chain[k*CMP_W+:CMP_W];
          fire_q   <= fire_chain[k] & ~stop_i;
          valid_q  <= valid_chain[k] & ~stop_i;
          parity_q <= parity_chain[k] & ~stop_i;
        end
      end

      // what M received, on its way to C
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inv_q <= {INV_W{1'b0}};
        end else if (stop_i) begin
          inv_q <= {INV_W{1'b0}};
        end else begin
          inv_q <= inv_chain[k*INV_W+:INV_W];
        end
      end

      assign vec_chain[(k+1)*CMP_W+:CMP_W] = vec_q;
      assign fire_chain[k+1] = fire_q;
      assign valid_chain[k+1] = valid_q;
      assign parity_chain[k+1] = parity_q;
      assign inv_chain[(k+1)*INV_W+:INV_W] = inv_q;
    end
  endgenerate

  assign c_inv = inv_chain[LAG*INV_W+:INV_W];

  assign m_in_o = m_in_q;
  assign dm_vec_o = vec_chain[LAG*CMP_W+:CMP_W];
  assign dm_fire_o = fire_chain[LAG];
  assign dm_valid_o = valid_chain[LAG];
  assign dm_parity_o = parity_chain[LAG];
  assign c_req_ready_o = c_inv[INV_READY];
  assign c_rsp_valid_o = c_inv[INV_RSP_VALID];
  assign c_rsp_data_o = c_inv[INV_RSP_DATA_LSB+:WORD_W];
  assign c_rsp_error_o = c_inv[INV_RSP_ERROR];
  assign c_in_o = c_inv[INV_OTHER_LSB+:IN_W];
  assign c_run_o = c_inv[INV_RUN];

endmodule
