module jf_lbist_ctrl_checker (
    clk,
    rst_n,
    state,
    state_parity,
    test_ack,
    ack_a,
    ack_b,
    ack_held_a,
    ack_held_b,
    ack_level,
    ack_error,
    start_cmd,
    abort_cmd,
    expiry,
    internal_fault,
    quiesce_timeout,
    se_settle,
    seq_done,
    match,
    hb,
    outcome,
    fail,
    timeout,
    error,
    clear_fail,
    clear_timeout,
    clear_error,
    gate_en,
    test_mode,
    iso,
    cut_rst_n,
    test_req,
    session_done,
    run_start,
    missed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LB_STATE_W-1:0] state;
  input logic state_parity;
  input logic test_ack;
  // second flops of the two acknowledge chains and the held copies
  input logic ack_a;
  input logic ack_b;
  input logic ack_held_a;
  input logic ack_held_b;
  input logic ack_level;
  input logic ack_error;
  input logic start_cmd;
  input logic abort_cmd;
  input logic expiry;
  input logic internal_fault;
  input logic [LB_TIMEOUT_W-1:0] quiesce_timeout;
  input logic [LB_SE_SETTLE_W-1:0] se_settle;
  input logic seq_done;
  input logic match;
  input logic [LB_HB_W-1:0] hb;
  input logic [LB_OUTCOME_W-1:0] outcome;
  input logic fail;
  input logic timeout;
  input logic error;
  input logic clear_fail;
  input logic clear_timeout;
  input logic clear_error;
  input logic gate_en;
  input logic test_mode;
  input logic iso;
  input logic cut_rst_n;
  input logic test_req;
  input logic session_done;
  input logic run_start;
  input logic missed;

  // this cycle
  wire state_fault = (state_parity != ^state) || state == 3'd7;
  wire in_session = state == LB_ST_SETUP || state == LB_ST_TEST || state == LB_ST_COMPARE;
  wire abort = abort_cmd || internal_fault || (in_session && !ack_level);
  wire start = start_cmd || expiry;
  wire [LB_TIMEOUT_W-1:0] limit = (quiesce_timeout == '0) ? 1 : quiesce_timeout;

  // cycles spent in the current state, 0 in its first cycle, and a state
  // fault enters its state afresh
  logic [LB_TIMEOUT_W-1:0] age;
  logic [LB_STATE_W-1:0] state_prev;
  logic refault;

  wire [LB_TIMEOUT_W-1:0] here = (state == state_prev && !refault) ? age + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age        <= '0;
      state_prev <= LB_ST_IDLE;
      refault    <= 1'b0;
    end else begin
      age        <= here;
      state_prev <= state;
      refault    <= state_fault;
    end
  end

  // next state and outcome by the rules
  logic [LB_STATE_W-1:0] next;
  logic [LB_OUTCOME_W-1:0] next_outcome;
  logic recorded;
  logic compare_abort;

  always_comb begin
    next = state;
    next_outcome = outcome;
    recorded = 1'b0;
    case (state)
      LB_ST_IDLE: if (start) next = LB_ST_REQUEST;
      LB_ST_REQUEST: begin
        if (abort) begin
          next = LB_ST_IDLE;
          next_outcome = LB_OUT_ABORTED;
          recorded = 1'b1;
        end else if (test_req && ack_level) begin
          next = LB_ST_SETUP;
        end else if (here + 1 >= limit) begin
          next = LB_ST_IDLE;
          next_outcome = LB_OUT_TIMEOUT;
          recorded = 1'b1;
        end
      end
      LB_ST_SETUP, LB_ST_TEST: begin
        if (abort) begin
          next = LB_ST_RESET;
          next_outcome = LB_OUT_ABORTED;
          recorded = 1'b1;
        end else if (state == LB_ST_SETUP && here == LB_TIMEOUT_W'(se_settle)) begin
          next = LB_ST_TEST;
        end else if (state == LB_ST_TEST && seq_done) begin
          next = LB_ST_COMPARE;
        end
      end
      LB_ST_COMPARE: begin
        if (here == 1) begin
          next = LB_ST_RESET;
          next_outcome = (compare_abort || abort) ? LB_OUT_ABORTED : match ? LB_OUT_PASS : LB_OUT_FAIL;
          recorded = 1'b1;
        end
      end
      LB_ST_RESET:
      if (here == LB_TIMEOUT_W'(se_settle) + LB_TIMEOUT_W'(LB_CUT_RESET_CYCLES))
        next = LB_ST_RELEASE;
      LB_ST_RELEASE: if (here > LB_TIMEOUT_W'(se_settle) && !ack_level) next = LB_ST_IDLE;
      default: ;
    endcase
    if (state_fault) begin
      next = iso ? LB_ST_RESET : LB_ST_IDLE;
      next_outcome = LB_OUT_ABORTED;
      recorded = 1'b1;
    end
  end

  // acknowledge synchronizer terms of this cycle
  logic [2:0] ack_history;
  logic ack_differ_prev;
  logic ack_a_prev;
  logic ack_held_a_due;
  logic ack_held_b_due;

  wire ack_differ = ack_a ^ ack_b;
  wire ack_swap = ack_differ && ack_differ_prev && (ack_a ^ ack_a_prev);
  wire ack_again = ack_differ && ack_differ_prev && !(ack_a ^ ack_a_prev);
  wire ack_copies_apart = ack_held_a ^ ack_held_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_history     <= '0;
      ack_differ_prev <= 1'b0;
      ack_a_prev      <= 1'b0;
      ack_held_a_due  <= 1'b0;
      ack_held_b_due  <= 1'b0;
    end else begin
      ack_history     <= {ack_history[1:0], test_ack};
      ack_differ_prev <= ack_differ;
      ack_a_prev      <= ack_a;
      ack_held_a_due  <= ack_differ ? ack_held_a ^ ack_swap : ack_a;
      ack_held_b_due  <= ack_differ ? ack_held_b ^ ack_swap : ack_b;
    end
  end

  // earlier cycles
  logic [LB_STATE_W-1:0] next_prev;
  logic [LB_OUTCOME_W-1:0] next_outcome_prev;
  logic fault_prev;
  logic state_fault_prev;
  logic ack_level_prev;
  logic hb_off_prev;
  logic set_fail_prev;
  logic set_timeout_prev;
  logic clear_fail_prev;
  logic clear_timeout_prev;
  logic clear_error_prev;
  logic missed_due;
  logic in_session_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_prev          <= LB_ST_IDLE;
      next_outcome_prev  <= LB_OUT_NONE;
      compare_abort      <= 1'b0;
      fault_prev         <= 1'b0;
      state_fault_prev   <= 1'b0;
      ack_level_prev     <= 1'b0;
      hb_off_prev        <= 1'b0;
      set_fail_prev      <= 1'b0;
      set_timeout_prev   <= 1'b0;
      clear_fail_prev    <= 1'b0;
      clear_timeout_prev <= 1'b0;
      clear_error_prev   <= 1'b0;
      missed_due         <= 1'b0;
      in_session_prev    <= 1'b0;
    end else begin
      next_prev <= next;
      next_outcome_prev <= next_outcome;
      compare_abort <= state == LB_ST_COMPARE && (compare_abort || abort);
      fault_prev <= internal_fault;
      state_fault_prev <= state_fault;
      ack_level_prev <= ack_level;
      hb_off_prev <= hb == LB_HB_OFF;
      set_fail_prev <= recorded && next_outcome == LB_OUT_FAIL;
      set_timeout_prev   <= (recorded && next_outcome == LB_OUT_TIMEOUT) || (expiry && state != LB_ST_IDLE && !state_fault);
      clear_fail_prev <= clear_fail;
      clear_timeout_prev <= clear_timeout;
      clear_error_prev <= clear_error;
      missed_due <= start && state != LB_ST_IDLE && !state_fault;
      in_session_prev <= in_session;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // transitions
  a_transition :
  assert property (@(posedge clk) disable iff (!rst_n) state_fault || state == next_prev)
  else $error("state %0d went to %0d, the rules give %0d", state_prev, state, next_prev);

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) outcome == next_outcome_prev)
  else $error("outcome %0d, the rules give %0d", outcome, next_outcome_prev);

  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) state_fault_prev || state_fault || state_parity == ^state)
  else $error("state %0d stored with parity %0d", state, state_parity);

  // handshake: the request rises only over a low acknowledge
  a_request_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(
      test_req
  ) || (state_prev == LB_ST_REQUEST && !ack_level_prev && hb_off_prev))
  else
    $error("test_req_o rose in state %0d with the acknowledge at %0d", state_prev, ack_level_prev);

  a_request_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      !test_req || !(state == LB_ST_IDLE || state == LB_ST_RELEASE))
  else $error("test_req_o high in state %0d", state);

  a_setup_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state == LB_ST_SETUP && state_prev != LB_ST_SETUP) || (state_prev == LB_ST_REQUEST && ack_level_prev))
  else $error("SETUP entered from state %0d", state_prev);

  // Acknowledge synchronizer: the held level is the port three edges back
  // when the chains agreed in the cycle before. While they differ the copies
  // hold, and on a swap they take the late chain's sample. A copy forced
  // apart from the other is reported instead.
  a_ack_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_differ_prev || ack_copies_apart || ack_level == ack_history[2])
  else $error("acknowledge held at %0d, sampled %0d three edges back", ack_level, ack_history[2]);

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_copies_apart || (ack_held_a == ack_held_a_due && ack_held_b == ack_held_b_due))
  else
    $error(
        "held copies %0d %0d, the chain rule gives %0d %0d",
        ack_held_a,
        ack_held_b,
        ack_held_a_due,
        ack_held_b_due
    );

  a_ack_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_level == (ack_copies_apart ? ack_level_prev : ack_held_a))
  else $error("acknowledge level %0d with held copies %0d %0d", ack_level, ack_held_a, ack_held_b);

  a_ack_error :
  assert property (@(posedge clk) disable iff (!rst_n) ack_error == (ack_again || ack_copies_apart))
  else $error("ACK_SYNC %0d, chains %0d %0d after %0d", ack_error, ack_a, ack_b, ack_a_prev);

  // CUT controls by the state of the cycle before, held over a state fault
  a_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) state_fault_prev || test_mode == in_session_prev)
  else $error("cut_test_mode_o %0d after state %0d", test_mode, state_prev);

  a_iso_covers_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) !test_mode || iso)
  else $error("test mode without isolation");

  a_clock_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_fault || !(state == LB_ST_SETUP || state == LB_ST_COMPARE) || !gate_en)
  else $error("CUT clock enabled in state %0d", state);

  a_reset_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) state != LB_ST_RESET || (!cut_rst_n && iso))
  else $error("RESET with cut_rst_n_o %0d and isolation %0d", cut_rst_n, iso);

  a_iso_falls_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$fell(iso) || !cut_rst_n)
  else $error("isolation fell with the CUT out of reset");

  a_reset_rises_unclamped :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(cut_rst_n) || !iso)
  else $error("CUT reset released while clamped");

  // fault levels, set wins over clear
  a_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_fault_prev || fail == (set_fail_prev || ($past(
      fail
  ) && !clear_fail_prev)))
  else $error("fail_o %0d", fail);

  a_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_fault_prev || timeout == (set_timeout_prev || ($past(
      timeout
  ) && !clear_timeout_prev)))
  else $error("timeout_o %0d", timeout);

  a_error :
  assert property (@(posedge clk) disable iff (!rst_n) error == (fault_prev || ($past(
      error
  ) && !clear_error_prev)))
  else $error("error_o %0d", error);

  // pulses to the register file
  a_session_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_done == (state == LB_ST_IDLE && state_prev != LB_ST_IDLE))
  else $error("session_done %0d entering state %0d from %0d", session_done, state, state_prev);

  a_run_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_start == (state == LB_ST_REQUEST && state_prev == LB_ST_IDLE))
  else $error("run_start %0d entering state %0d from %0d", run_start, state, state_prev);

  a_missed :
  assert property (@(posedge clk) disable iff (!rst_n) missed == missed_due)
  else $error("missed %0d, expected %0d", missed, missed_due);

endmodule
