module jf_rollback_pair (
    clk,
    rst_n,
    rec_occ_i,
    rec_level_i,
    ack_s_i,
    limit_i,
    window_i,
    timeout_i,
    spare_ok_i,
    permanent_o,
    done_o,
    state_o,
    attempt_o,
    req_o,
    isolate_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rec_occ_i;
  input wire rec_level_i;
  input wire ack_s_i;
  input wire [ATTEMPT_W-1:0] limit_i;
  input wire [TIMER_W-1:0] window_i;
  input wire [TIMER_W-1:0] timeout_i;
  input wire spare_ok_i;
  output wire permanent_o;
  output wire done_o;
  output wire [PAIR_STATE_W-1:0] state_o;
  output wire [ATTEMPT_W-1:0] attempt_o;
  output wire req_o;
  output wire isolate_o;
  output wire parity_bad_o;

  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};
  localparam [ATTEMPT_W-1:0] ATTEMPT_ONE = {{(ATTEMPT_W - 1) {1'b0}}, 1'b1};

  reg  [PAIR_STATE_W-1:0] state_q;
  reg  [   ATTEMPT_W-1:0] attempt_q;
  reg                     recur_q;
  reg  [     TIMER_W-1:0] ht_q;
  reg  [     TIMER_W-1:0] wt_q;
  reg                     req_q;
  reg                     isolate_q;
  reg                     parity_q;

  reg  [PAIR_STATE_W-1:0] state_d;
  reg  [   ATTEMPT_W-1:0] attempt_d;
  reg                     recur_d;
  reg  [     TIMER_W-1:0] ht_d;
  reg  [     TIMER_W-1:0] wt_d;
  wire                    req_d;
  wire                    isolate_d;
  wire                    parity_d;

  wire                    active;
  wire                    handshake;
  wire                    observe;
  wire                    complete;
  wire                    recurred;
  wire                    window_end;
  wire                    fail;
  wire                    retry;
  wire                    timeout;
  wire                    start;
  wire                    permanent;
  wire                    settled;
  wire                    transient;

  // decisions at this edge
  assign active = state_q == PAIR_ACTIVE;
  assign handshake = state_q == PAIR_RB_WAIT || state_q == PAIR_RB_REQ || state_q == PAIR_RB_DROP;
  assign observe = state_q == PAIR_OBSERVE;
  assign complete = state_q == PAIR_RB_DROP && !ack_s_i;
  assign recurred = recur_q | rec_occ_i;
  assign window_end = wt_q >= window_i;
  assign timeout = handshake && !complete && ht_q >= timeout_i;
  assign fail = (complete && recurred) || (observe && (rec_occ_i || (window_end && rec_level_i)));
  assign retry = fail && attempt_q < limit_i;
  assign start = (active && rec_occ_i) || retry;
  assign permanent = (fail && !retry) || timeout;
  assign settled = complete && !recurred;
  assign transient = observe && !rec_occ_i && window_end && !rec_level_i;

  // next state, timers and the recurrence flag read 0 outside their states
  always @* begin
    state_d   = state_q;
    attempt_d = {ATTEMPT_W{1'b0}};
    recur_d   = 1'b0;
    ht_d      = {TIMER_W{1'b0}};
    wt_d      = {TIMER_W{1'b0}};
    if (permanent) begin
      state_d = spare_ok_i ? PAIR_ISOLATED : PAIR_FAILED;
    end else if (start) begin
      state_d   = ack_s_i ? PAIR_RB_WAIT : PAIR_RB_REQ;
      attempt_d = active ? ATTEMPT_ONE : attempt_q + ATTEMPT_ONE;
      ht_d      = TIMER_ONE;
    end else if (settled) begin
      state_d   = PAIR_OBSERVE;
      attempt_d = attempt_q;
      wt_d      = TIMER_ONE;
    end else if (transient) begin
      state_d = PAIR_ACTIVE;
    end else if (handshake) begin
      if (state_q == PAIR_RB_WAIT && !ack_s_i) state_d = PAIR_RB_REQ;
      if (state_q == PAIR_RB_REQ && ack_s_i) state_d = PAIR_RB_DROP;
      attempt_d = attempt_q;
      recur_d   = recurred;
      ht_d      = ht_q + TIMER_ONE;
    end else if (observe) begin
      attempt_d = attempt_q;
      wt_d      = wt_q + TIMER_ONE;
    end else if (state_q > PAIR_FAILED) begin
      // only an upset gets here, so fail safe and leave an isolated pair isolated
      state_d = PAIR_FAILED;
    end
  end

  assign req_d = state_d == PAIR_RB_REQ;
  assign isolate_d = state_d == PAIR_ISOLATED || (state_d == PAIR_FAILED && isolate_q);
  assign parity_d = ^{state_d, attempt_d, recur_d, ht_d, wt_d, req_d, isolate_d};

  // sequencer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= PAIR_ACTIVE;
      attempt_q <= {ATTEMPT_W{1'b0}};
      recur_q   <= 1'b0;
      ht_q      <= {TIMER_W{1'b0}};
      wt_q      <= {TIMER_W{1'b0}};
      req_q     <= 1'b0;
      isolate_q <= 1'b0;
      parity_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      attempt_q <= attempt_d;
      recur_q   <= recur_d;
      ht_q      <= ht_d;
      wt_q      <= wt_d;
      req_q     <= req_d;
      isolate_q <= isolate_d;
      parity_q  <= parity_d;
    end
  end

  assign permanent_o = permanent;
  assign done_o = transient;
  assign state_o = state_q;
  assign attempt_o = attempt_q;
  assign req_o = req_q;
  assign isolate_o = isolate_q;
  assign parity_bad_o = parity_q ^ (^{state_q, attempt_q, recur_q, ht_q, wt_q, req_q, isolate_q});

endmodule
