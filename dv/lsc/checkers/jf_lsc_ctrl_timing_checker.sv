module jf_lsc_ctrl_timing_checker #(
    parameter int STATE_WORDS = 40
) (
    clk,
    rst_n,
    state,
    rb_seen
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] RESTORE_CYCLES = COUNT_W'(STATE_WORDS + 3);

  input logic clk;
  input logic rst_n;
  input logic [STATE_W-1:0] state;
  input logic rb_seen;

  // A sequence starts on the edge that rb_req_i seen high moves RUN to FROZEN
  // or FROZEN to DRAIN, or on the edge that a start moves STOPPED to DRAIN.
  // It ends on the edge that leaves RESTORE. Cycles spent in DRAIN are D, the
  // others must add up to SW + 3, plus one when it started in RUN.
  logic [STATE_W-1:0] state_prev;
  logic               rb_seen_prev;
  logic               active_prev;
  logic               from_run_prev;
  logic [COUNT_W-1:0] other_prev;
  logic [COUNT_W-1:0] drain_prev;

  logic               start_run;
  logic               start_drain;
  logic               active;
  logic               from_run;
  logic               done;
  logic [COUNT_W-1:0] other;
  logic [COUNT_W-1:0] drain;

  function automatic logic [COUNT_W-1:0] step(logic [COUNT_W-1:0] count, logic count_this);
    return (count_this && count != COUNT_MAX) ? count + 1'b1 : count;
  endfunction

  always_comb begin
    start_run = state == ST_FROZEN && state_prev == ST_RUN && rb_seen_prev;
    start_drain = state == ST_DRAIN &&
        (state_prev == ST_STOPPED || (state_prev == ST_FROZEN && !active_prev));
    done = active_prev && state_prev == ST_RESTORE && (state == ST_ACKED || state == ST_RUN);
    active = start_run || start_drain ||
        (active_prev && (state == ST_DRAIN || state == ST_RESTORE || done));
    from_run = start_run || (!start_drain && from_run_prev);
    other = (start_run || start_drain) ? '0 : step(other_prev, state_prev != ST_DRAIN);
    drain = (start_run || start_drain) ? '0 : step(drain_prev, state_prev == ST_DRAIN);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev    <= ST_STOPPED;
      rb_seen_prev  <= 1'b0;
      active_prev   <= 1'b0;
      from_run_prev <= 1'b0;
      other_prev    <= '0;
      drain_prev    <= '0;
    end else begin
      state_prev    <= state;
      rb_seen_prev  <= rb_seen;
      active_prev   <= active && !done;
      from_run_prev <= from_run;
      other_prev    <= other;
      drain_prev    <= drain;
    end
  end

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  a_restore_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done || other == RESTORE_CYCLES + COUNT_W'(from_run))
  else
    $error(
        "state %0d reached %0d cycles after the request or start, D %0d, SW + %0d expected",
        state,
        other + drain,
        drain,
        3 + from_run
    );

  a_recovery_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active || done || other < RESTORE_CYCLES + COUNT_W'(from_run))
  else $error("still in state %0d after D %0d and %0d other cycles", state, drain, other);

endmodule
