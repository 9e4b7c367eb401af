module jf_pair_model #(
    parameter int ID = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             req,
    output logic                             ack,
    output logic [jf_tb_pkg::MAX_FAULTS-1:0] fault
);

  import jf_tb_pkg::*;

  longint sample = 0;
  bit last_req = 0;
  bit [4:0] ack_history = '0;
  longint reset_sample = 0;
  longint ack_at = -1;
  longint drop_at = -1;
  longint recur_at = -1;
  longint pulse_end = -1;
  int unsigned trigger_seen = 0;
  int unsigned clear_seen = 0;
  bit level_held = 0;

  initial begin
    ack   = 0;
    fault = '0;
    pair_defaults(ID);
    pair_trigger[ID] = 0;
    pair_clear[ID] = 0;
    pair_requests[ID] = 0;
    pair_completions[ID] = 0;
    pair_req_rise_edge[ID] = -1000;
  end

  function automatic longint latency();
    if (pair_cfg[ID].rb_latency_max > pair_cfg[ID].rb_latency)
      return longint'($urandom_range(pair_cfg[ID].rb_latency_max, pair_cfg[ID].rb_latency));
    return longint'(pair_cfg[ID].rb_latency);
  endfunction

  function automatic bit recurs();
    case (pair_cfg[ID].recur)
      RECUR_PERMANENT: return 1;
      RECUR_INTERMITTENT: return $urandom_range(99, 0) < pair_cfg[ID].recur_percent;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk) begin
    sample ++;
    if (!rst_n) reset_sample = sample;
    ack_history = {ack_history[3:0], ack};

    if (req && !last_req && rst_n) begin
      pair_requests[ID]++;
      pair_req_rise_edge[ID] = edge_num;
      if (ack_history[4] && sample - reset_sample > 6)
        tb_error($sformatf("pair %0d: rb_req_o rose while rb_ack_i was high three edges before", ID));
    end

    if (req && !ack && !pair_cfg[ID].never_ack && ack_at < 0) ack_at = sample + latency();
    if (!req) ack_at = -1;
    if (ack && !req && !pair_cfg[ID].hold_ack && drop_at < 0)
      drop_at = sample + pair_cfg[ID].drop_latency;
    last_req = req;
  end

  always @(negedge clk) begin
    // rollback handshake
    if (ack_at >= 0 && sample >= ack_at && !ack) begin
      ack = 1;
      ack_at = -1;
      if (pair_cfg[ID].recur == RECUR_LEVEL_DROP && level_held) begin
        fault &= ~pair_cfg[ID].lines;
        level_held = 0;
      end
    end
    if (drop_at >= 0 && sample >= drop_at) begin
      drop_at = -1;
      if (!pair_cfg[ID].hold_ack) begin
        ack = 0;
        pair_completions[ID]++;
        if (recurs()) recur_at = sample + pair_cfg[ID].recur_delay;
      end
    end

    // fault lines
    if (pair_trigger[ID] != trigger_seen || (recur_at >= 0 && sample >= recur_at)) begin
      trigger_seen = pair_trigger[ID];
      recur_at = -1;
      fault |= pair_cfg[ID].lines;
      if (pair_cfg[ID].recur == RECUR_LEVEL_DROP || pair_cfg[ID].recur == RECUR_LEVEL_STUCK) begin
        level_held = 1;
        pulse_end  = -1;
      end else begin
        pulse_end = sample + pair_cfg[ID].pulse_width;
      end
    end else if (pulse_end >= 0 && sample >= pulse_end) begin
      fault &= ~pair_cfg[ID].lines;
      pulse_end = -1;
    end
    if (pair_clear[ID] != clear_seen) begin
      clear_seen = pair_clear[ID];
      fault &= ~pair_cfg[ID].lines;
      level_held = 0;
      pulse_end  = -1;
      recur_at   = -1;
    end
  end

endmodule
