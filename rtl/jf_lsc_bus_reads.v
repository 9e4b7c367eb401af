module jf_lsc_bus_reads #(
    parameter integer MAX_READS = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stop_i,
    input  wire        load_i,
    input  wire        load_dev_i,
    input  wire        accept_i,
    input  wire        dev_ready_i,
    input  wire [31:0] dev_addr_i,
    input  wire        release_i,
    input  wire        sys_rsp_valid_i,
    input  wire [31:0] sys_rsp_data_i,
    input  wire        sys_rsp_error_i,
    output wire        room_o,
    output wire        idle_o,
    output wire        out_empty_next_o,
    output wire        replay_valid_o,
    output wire        replay_go_o,
    output wire        m_rsp_valid_o,
    output wire [31:0] m_rsp_data_o,
    output wire        m_rsp_error_o,
    output wire        in_hold_o,
    output wire        hold_set_o,
    output wire        replay_held_o,
    output wire        replay_fatal_o,
    output wire        parity_err_o
);

  // one spare bit so that MAX_READS 1 still gets a two-bit count
  localparam integer COUNT_W = $clog2(MAX_READS + 2);
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_MAX = MAX_READS[COUNT_W-1:0];

  // reads in the port register or at the system, reads at the system, and
  // how many of the oldest of them lost their core to a stop
  reg  [COUNT_W-1:0] flight_q;
  reg  [COUNT_W-1:0] out_q;
  reg  [COUNT_W-1:0] drop_q;
  reg                dev_q;
  reg                replay_valid_q;
  reg  [       31:0] replay_addr_q;
  reg  [       31:0] replay_data_q;
  reg                replay_error_q;
  reg                replay_rsp_q;
  reg                hold_q;
  reg                fatal_q;
  reg                parity_q;
  reg                parity_err_q;

  wire [COUNT_W-1:0] flight_d;
  wire [COUNT_W-1:0] out_d;
  wire [COUNT_W-1:0] drop_d;
  reg                dev_d;
  reg                replay_valid_d;
  reg  [       31:0] replay_addr_d;
  reg  [       31:0] replay_data_d;
  reg                replay_error_d;
  reg                hold_d;

  wire               take;
  wire               dropped;
  wire               fill;
  wire               reserved;
  wire               addr_same;
  wire               replay_go;
  wire               replay_bad;

  // responses come back in order, anything with no read at the system is noise
  assign take = sys_rsp_valid_i & (out_q != COUNT_ZERO);
  assign dropped = drop_q != COUNT_ZERO;

  assign flight_d = flight_q + (load_i ? COUNT_ONE : COUNT_ZERO) - (take ? COUNT_ONE : COUNT_ZERO);
  assign out_d = out_q + (accept_i ? COUNT_ONE : COUNT_ZERO) - (take ? COUNT_ONE : COUNT_ZERO);
  assign drop_d = stop_i ? flight_d : drop_q - ((take & dropped) ? COUNT_ONE : COUNT_ZERO);

  // A device read issues alone, so while it is in flight it is the oldest
  // read and the next response is its own.
  assign fill = take & dev_q;
  assign reserved = dev_q | replay_valid_q;

  // a device read met again after a restart
  assign addr_same = dev_addr_i == replay_addr_q;
  assign replay_go = dev_ready_i & replay_valid_q & addr_same;
  assign replay_bad = dev_ready_i & replay_valid_q & ~addr_same;

  always @* begin
    dev_d          = dev_q;
    replay_valid_d = replay_valid_q;
    replay_addr_d  = replay_addr_q;
    replay_data_d  = replay_data_q;
    replay_error_d = replay_error_q;
    hold_d         = hold_q;

    if (load_dev_i) begin
      dev_d         = 1'b1;
      replay_addr_d = dev_addr_i;
    end else if (fill) begin
      dev_d = 1'b0;
    end

    if (fill) begin
      replay_valid_d = 1'b1;
      replay_data_d  = sys_rsp_data_i;
      replay_error_d = sys_rsp_error_i;
    end else if (release_i) begin
      replay_valid_d = 1'b0;
    end

    if (release_i && replay_valid_q) begin
      hold_d = 1'b0;
    end else if (stop_i && reserved) begin
      hold_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q       <= COUNT_ZERO;
      out_q          <= COUNT_ZERO;
      drop_q         <= COUNT_ZERO;
      dev_q          <= 1'b0;
      replay_valid_q <= 1'b0;
      replay_addr_q  <= 32'd0;
      replay_data_q  <= 32'd0;
      replay_error_q <= 1'b0;
      replay_rsp_q   <= 1'b0;
      hold_q         <= 1'b0;
      fatal_q        <= 1'b0;
      parity_q       <= 1'b0;
      parity_err_q   <= 1'b0;
    end else begin
      flight_q <= flight_d;
      out_q <= out_d;
      drop_q <= drop_d;
      dev_q <= dev_d;
      replay_valid_q <= replay_valid_d;
      replay_addr_q <= replay_addr_d;
      replay_data_q <= replay_data_d;
      replay_error_q <= replay_error_d;
      replay_rsp_q <= replay_go;
      hold_q <= hold_d;
      fatal_q <= replay_bad;
      parity_q       <= ^{flight_d, out_d, drop_d, dev_d, replay_valid_d, replay_addr_d, replay_data_d,
          replay_error_d, replay_go, hold_d};
      parity_err_q   <= ^{flight_q, out_q, drop_q, dev_q, replay_valid_q, replay_addr_q, replay_data_q,
          replay_error_q, replay_rsp_q, hold_q, parity_q};
    end
  end

  // A read in the port register counts against the limit. A response on this
  // edge frees its place for a read loaded on the same edge.
  assign room_o = (flight_q != COUNT_MAX) | take;
  assign idle_o = flight_q == COUNT_ZERO;
  assign out_empty_next_o = out_d == COUNT_ZERO;

  assign replay_valid_o = replay_valid_q;
  assign replay_go_o = replay_go;

  assign m_rsp_valid_o = (take & ~dropped) | replay_rsp_q;
  assign m_rsp_data_o = replay_rsp_q ? replay_data_q : sys_rsp_data_i;
  assign m_rsp_error_o = replay_rsp_q ? replay_error_q : sys_rsp_error_i;

  // the hold reaches the delay line on the stop edge itself
  assign in_hold_o = hold_q | (stop_i & reserved);
  assign hold_set_o = hold_q;
  assign replay_held_o = reserved;
  assign replay_fatal_o = fatal_q;
  assign parity_err_o = parity_err_q;

endmodule
