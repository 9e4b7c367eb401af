module jf_rollback_checker #(
    parameter int NUM_PAIRS = 8
) (
    clk,
    rst_n,
    ack_s,
    limit,
    spares,
    rb_req,
    pair_isolate,
    pair_state,
    attempt,
    nospare,
    global_state,
    parity_bad,
    done,
    isolated,
    event_par,
    parity_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [NUM_PAIRS-1:0] ack_s;
  input logic [ATTEMPT_W-1:0] limit;
  input logic [PAIR_W-1:0] spares;
  input logic [NUM_PAIRS-1:0] rb_req;
  input logic [NUM_PAIRS-1:0] pair_isolate;
  input logic [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state;
  input logic [NUM_PAIRS*ATTEMPT_W-1:0] attempt;
  input logic nospare;
  input logic [GLOBAL_STATE_W-1:0] global_state;
  input logic [NUM_PAIRS-1:0] parity_bad;
  input logic done;
  input logic isolated;
  input logic event_par;
  input logic parity_err;

  localparam int COUNT_W = PAIR_W + 1;

  // previous cycle, reset like the unit so nothing spans a reset
  logic [NUM_PAIRS-1:0] req_prev;
  logic [NUM_PAIRS-1:0] ack_prev;
  logic [NUM_PAIRS-1:0] isolate_prev;
  logic [NUM_PAIRS*PAIR_STATE_W-1:0] state_prev;
  logic [NUM_PAIRS*ATTEMPT_W-1:0] attempt_prev;
  logic [ATTEMPT_W-1:0] limit_prev;
  logic [PAIR_W-1:0] spares_prev;
  logic [COUNT_W-1:0] isolated_prev;
  logic [NUM_PAIRS-1:0] owed;
  logic parity_bad_prev;
  logic event_bad_prev;
  logic [COUNT_W-1:0] isolated_count;
  logic [NUM_PAIRS-1:0] failed;

  always_comb begin
    isolated_count = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      isolated_count += COUNT_W'(pair_state[p*PAIR_STATE_W+:PAIR_STATE_W] == PAIR_ISOLATED);
      failed[p] = pair_state[p*PAIR_STATE_W+:PAIR_STATE_W] >= PAIR_FAILED;
    end
  end

  // a request that fell leaves the acknowledge owed until it is seen low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev        <= '0;
      ack_prev        <= '0;
      isolate_prev    <= '0;
      state_prev      <= '0;
      attempt_prev    <= '0;
      limit_prev      <= '0;
      spares_prev     <= '0;
      isolated_prev   <= '0;
      owed            <= '0;
      parity_bad_prev <= 1'b0;
      event_bad_prev  <= 1'b0;
    end else begin
      req_prev        <= rb_req;
      ack_prev        <= ack_s;
      isolate_prev    <= pair_isolate;
      state_prev      <= pair_state;
      attempt_prev    <= attempt;
      limit_prev      <= limit;
      spares_prev     <= spares;
      isolated_prev   <= isolated_count;
      owed            <= ack_s & (owed | (req_prev & ~rb_req));
      parity_bad_prev <= |parity_bad;
      event_bad_prev  <= event_par ^ done ^ isolated;
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair
    wire [PAIR_STATE_W-1:0] state = pair_state[p*PAIR_STATE_W+:PAIR_STATE_W];
    wire [PAIR_STATE_W-1:0] state_last = state_prev[p*PAIR_STATE_W+:PAIR_STATE_W];
    wire [ATTEMPT_W-1:0] count = attempt[p*ATTEMPT_W+:ATTEMPT_W];
    wire [ATTEMPT_W-1:0] count_last = attempt_prev[p*ATTEMPT_W+:ATTEMPT_W];
    wire episode = state inside {PAIR_RB_WAIT, PAIR_RB_REQ, PAIR_RB_DROP, PAIR_OBSERVE};
    wire permanent = state inside {PAIR_ISOLATED, PAIR_FAILED};

    // four-phase order
    a_req_rise_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) !(rb_req[p] && !req_prev[p] && ack_prev[p]))
    else $error("pair %0d: request rose with the acknowledge high", p);

    a_req_fall_ack_high :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(!rb_req[p] && req_prev[p] && !ack_prev[p] && !permanent))
    else $error("pair %0d: request fell before the acknowledge without a timeout", p);

    a_no_req_while_owed :
    assert property (@(posedge clk) disable iff (!rst_n) !(rb_req[p] && !req_prev[p] && owed[p]))
    else $error("pair %0d: new request while the last acknowledge is still high", p);

    a_complete_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(state_last == PAIR_RB_DROP && state inside {PAIR_OBSERVE, PAIR_RB_WAIT, PAIR_RB_REQ} && ack_prev[p]))
    else $error("pair %0d: handshake completed with the acknowledge high", p);

    // outputs follow the state
    a_req_state :
    assert property (@(posedge clk) disable iff (!rst_n) rb_req[p] == (state == PAIR_RB_REQ))
    else $error("pair %0d: request flop disagrees with state %0d", p, state);

    a_isolate_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        pair_isolate[p] == (state == PAIR_ISOLATED || (state == PAIR_FAILED && isolate_prev[p])))
    else $error("pair %0d: isolate flop disagrees with state %0d", p, state);

    // sticky outcomes
    a_isolate_stays :
    assert property (@(posedge clk) disable iff (!rst_n) !(isolate_prev[p] && !pair_isolate[p]))
    else $error("pair %0d: isolate fell without a reset", p);

    a_permanent_stays :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(state_last inside {PAIR_ISOLATED, PAIR_FAILED} && state != state_last))
    else $error("pair %0d: left state %0d without a reset", p, state_last);

    // legal codes and attempt bounds
    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) state <= PAIR_FAILED)
    else $error("pair %0d: illegal state %0d", p, state);

    a_attempt_idle :
    assert property (@(posedge clk) disable iff (!rst_n) episode || count == '0)
    else $error("pair %0d: attempt %0d outside an episode", p, count);

    a_attempt_episode :
    assert property (@(posedge clk) disable iff (!rst_n) !episode || count != '0)
    else $error("pair %0d: attempt 0 in state %0d", p, state);

    a_attempt_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(count > count_last && count_last != '0 && count > limit_prev))
    else $error("pair %0d: attempt %0d above the limit %0d", p, count, limit_prev);

    a_attempt_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        count == count_last || count == '0 || count == count_last + ATTEMPT_W'(1))
    else $error("pair %0d: attempt jumped from %0d to %0d", p, count_last, count);
  end

  // the detector registers every mismatch for exactly the next cycle
  a_parity_detector :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_err == (parity_bad_prev | event_bad_prev))
  else $error("parity detector disagrees with the checked words");

  // event flops, holds only while no upset is injected
  a_parity_events :
  assert property (@(posedge clk) disable iff (!rst_n) event_par == (done ^ isolated))
  else $error("event parity disagrees with the event flops");

  // spares and global outcome
  a_isolated_spares :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(isolated_count > isolated_prev && isolated_count > {1'b0, spares_prev}))
  else $error("%0d pairs isolated with %0d spares", isolated_count, spares_prev);

  a_nospare :
  assert property (@(posedge clk) disable iff (!rst_n) nospare == |failed)
  else $error("nospare disagrees with the pair states");

  a_global_legal :
  assert property (@(posedge clk) disable iff (!rst_n) global_state <= GLOBAL_SAFE_FAILURE)
  else $error("illegal global state %0d", global_state);

  a_global_failed :
  assert property (@(posedge clk) disable iff (!rst_n) (global_state == GLOBAL_SAFE_FAILURE) == |failed)
  else $error("global state %0d disagrees with the failed pairs", global_state);

endmodule
