module jf_rst_ctrl (
    input  logic clk,
    input  logic rst_n,
    input  logic req,
    output logic ack,
    output logic sys_rst_n
);

  import jf_tb_pkg::*;

  longint sample = 0;
  bit last_req = 0;
  bit [4:0] ack_history = '0;
  longint reset_sample = 0;
  longint ack_at = -1;
  longint drop_at = -1;
  longint pulse_at = -1;
  longint pulse_end = -1;
  bit answered = 0;

  initial begin
    ack = 0;
    sys_rst_n = 1;
    rstc_cfg.ack_latency = 5;
    rstc_cfg.drop_latency = 3;
    rstc_cfg.never_answer = 0;
    rstc_cfg.hold_high = 0;
    rstc_cfg.pulse_reset = 0;
    rstc_cfg.reset_delay = 4;
    rstc_cfg.reset_width = 3;
  end

  always @(posedge clk) begin
    sample ++;
    if (!rst_n) reset_sample = sample;
    ack_history = {ack_history[3:0], ack};

    // a request rises only after the synchronized acknowledge was low
    if (req && !last_req && rst_n) begin
      rstc_requests++;
      answered = 0;
      if (ack_history[4] && sample - reset_sample > 6)
        tb_error("reset controller: rst_req_o rose while rst_ack_i was high three edges before");
    end

    if (req && !ack && !rstc_cfg.never_answer && ack_at < 0) ack_at = sample + rstc_cfg.ack_latency;
    if (!req) ack_at = -1;
    if (ack && !req && !rstc_cfg.hold_high && drop_at < 0) drop_at = sample + rstc_cfg.drop_latency;
    last_req = req;
  end

  always @(negedge clk) begin
    if (ack_at >= 0 && sample >= ack_at && !ack) begin
      ack = 1;
      ack_at = -1;
      answered = 1;
    end
    if (drop_at >= 0 && sample >= drop_at) begin
      drop_at = -1;
      if (!rstc_cfg.hold_high) begin
        ack = 0;
        if (answered) begin
          rstc_handshakes++;
          if (rstc_cfg.pulse_reset) pulse_at = sample + rstc_cfg.reset_delay;
        end
        answered = 0;
      end
    end
    if (pulse_at >= 0 && sample >= pulse_at) begin
      sys_rst_n = 0;
      rstc_resets++;
      pulse_end = sample + rstc_cfg.reset_width;
      pulse_at  = -1;
    end else if (pulse_end >= 0 && sample >= pulse_end) begin
      sys_rst_n = 1;
      pulse_end = -1;
    end
  end

endmodule
