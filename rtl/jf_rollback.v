module jf_rollback #(
    parameter integer NUM_PAIRS = 8
) (
    clk,
    rst_n,
    rec_occ_i,
    rec_level_i,
    ack_s_i,
    limit_i,
    spares_i,
    window_i,
    timeout_i,
    rb_req_o,
    pair_isolate_o,
    nospare_o,
    pair_state_o,
    attempt_o,
    global_state_o,
    done_o,
    isolated_o,
    parity_err_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM_PAIRS-1:0] rec_occ_i;
  input wire [NUM_PAIRS-1:0] rec_level_i;
  input wire [NUM_PAIRS-1:0] ack_s_i;
  input wire [ATTEMPT_W-1:0] limit_i;
  input wire [PAIR_W-1:0] spares_i;
  input wire [TIMER_W-1:0] window_i;
  input wire [TIMER_W-1:0] timeout_i;
  output wire [NUM_PAIRS-1:0] rb_req_o;
  output wire [NUM_PAIRS-1:0] pair_isolate_o;
  output wire nospare_o;
  output wire [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state_o;
  output wire [NUM_PAIRS*ATTEMPT_W-1:0] attempt_o;
  output wire [GLOBAL_STATE_W-1:0] global_state_o;
  output wire done_o;
  output wire isolated_o;
  output wire parity_err_o;

  // wide enough for NUM_PAIRS itself
  localparam integer COUNT_W = PAIR_W + 1;

  wire    [          NUM_PAIRS-1:0] permanent;
  wire    [          NUM_PAIRS-1:0] done;
  wire    [          NUM_PAIRS-1:0] isolated;
  wire    [          NUM_PAIRS-1:0] spare_ok;
  wire    [          NUM_PAIRS-1:0] parity_bad;
  wire    [          NUM_PAIRS-1:0] failed;
  wire    [          NUM_PAIRS-1:0] episode;
  wire    [NUM_PAIRS*NUM_PAIRS-1:0] remaining;

  reg     [            COUNT_W-1:0] isolated_count;
  reg     [          NUM_PAIRS-1:0] spares_left;
  reg     [     GLOBAL_STATE_W-1:0] global_state;
  reg                               done_q;
  reg                               isolated_q;
  reg                               event_par_q;
  wire                              event_bad;
  reg                               parity_err_q;
  integer                           p;

  // spares left before this edge, as a thermometer code
  always @* begin
    isolated_count = {COUNT_W{1'b0}};
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin
      isolated_count = isolated_count + {{(COUNT_W - 1) {1'b0}}, pair_isolate_o[p]};
    end
    for (p = 0; p < NUM_PAIRS; p = p + 1) begin
      spares_left[p] = {1'b0, spares_i} > isolated_count + p[COUNT_W-1:0];
    end
  end

  // the code shifts down once for every lower pair that turns permanent on
  // this edge, so the lowest index is served first
  assign remaining[NUM_PAIRS-1:0] = spares_left;

  genvar g;
  generate
    for (g = 0; g < NUM_PAIRS; g = g + 1) begin : gen_pair
      assign spare_ok[g] = remaining[g*NUM_PAIRS];
      assign isolated[g] = permanent[g] && spare_ok[g];
      if (g < NUM_PAIRS - 1) begin : gen_next
        assign remaining[(g+1)*NUM_PAIRS+:NUM_PAIRS] = permanent[g] ?
            remaining[g*NUM_PAIRS+:NUM_PAIRS] >> 1 : remaining[g*NUM_PAIRS+:NUM_PAIRS];
      end

      jf_rollback_pair u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .rec_occ_i   (rec_occ_i[g]),
          .rec_level_i (rec_level_i[g]),
          .ack_s_i     (ack_s_i[g]),
          .limit_i     (limit_i),
          .window_i    (window_i),
          .timeout_i   (timeout_i),
          .spare_ok_i  (spare_ok[g]),
          .permanent_o (permanent[g]),
          .done_o      (done[g]),
          .state_o     (pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W]),
          .attempt_o   (attempt_o[g*ATTEMPT_W+:ATTEMPT_W]),
          .req_o       (rb_req_o[g]),
          .isolate_o   (pair_isolate_o[g]),
          .parity_bad_o(parity_bad[g])
      );

      assign failed[g] = pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W] >= PAIR_FAILED;
      assign episode[g] = pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W] == PAIR_RB_WAIT ||
          pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W] == PAIR_RB_REQ ||
          pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W] == PAIR_RB_DROP ||
          pair_state_o[g*PAIR_STATE_W+:PAIR_STATE_W] == PAIR_OBSERVE;
    end
  endgenerate

  // global state
  always @* begin
    if (|failed) global_state = GLOBAL_SAFE_FAILURE;
    else if (|pair_isolate_o && |episode) global_state = GLOBAL_DEGRADED_ROLLBACK;
    else if (|pair_isolate_o) global_state = GLOBAL_DEGRADED;
    else if (|episode) global_state = GLOBAL_ROLLBACK;
    else global_state = GLOBAL_NORMAL;
  end

  // events and parity detector
  assign event_bad = event_par_q ^ done_q ^ isolated_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      isolated_q   <= 1'b0;
      event_par_q  <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      done_q       <= |done;
      isolated_q   <= |isolated;
      event_par_q  <= (|done) ^ (|isolated);
      parity_err_q <= (|parity_bad) | event_bad;
    end
  end

  assign nospare_o = |failed;
  assign global_state_o = global_state;
  assign done_o = done_q;
  assign isolated_o = isolated_q;
  assign parity_err_o = parity_err_q;

endmodule
