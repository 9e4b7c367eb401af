module jf_lsc_ctrl (
    clk,
    rst_n,
    rb_req_i,
    pair_isolate_i,
    mismatch_now_i,
    chk_valid_i,
    chk_clean_i,
    start_i,
    drained_i,
    restore_done_i,
    ecc_fatal_i,
    queue_parity_err_i,
    replay_fatal_i,
    reset_sync_err_i,
    queue_control_err_i,
    request_err_i,
    port_err_i,
    read_err_i,
    config_err_i,
    restore_err_i,
    state_o,
    cause_o,
    run_o,
    stop_o,
    commit_o,
    restore_o,
    restore_init_o,
    freeze_mismatch_o,
    sync_error_o,
    mismatch_o,
    fatal_o,
    rb_ack_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rb_req_i;
  input wire pair_isolate_i;
  input wire mismatch_now_i;
  input wire chk_valid_i;
  input wire chk_clean_i;
  input wire start_i;
  input wire drained_i;
  input wire restore_done_i;
  input wire ecc_fatal_i;
  input wire queue_parity_err_i;
  input wire replay_fatal_i;
  input wire reset_sync_err_i;
  input wire queue_control_err_i;
  input wire request_err_i;
  input wire port_err_i;
  input wire read_err_i;
  input wire config_err_i;
  input wire restore_err_i;
  output wire [STATE_W-1:0] state_o;
  output wire [FATAL_W-1:0] cause_o;
  output wire run_o;
  output wire stop_o;
  output wire commit_o;
  output wire restore_o;
  output wire restore_init_o;
  output wire freeze_mismatch_o;
  output wire sync_error_o;
  output wire mismatch_o;
  output wire fatal_o;
  output wire rb_ack_o;

  reg  [STATE_W-1:0] state_q;
  reg                init_q;
  reg                state_parity_q;
  reg  [FATAL_W-1:0] cause_q;
  reg                run_q;
  reg                stop_q;
  reg                restore_q;
  reg                freeze_mismatch_q;
  reg                pending_q;
  reg                mismatch_q;
  reg                fatal_q;
  reg                rb_ack_q;

  // parity over the other control flops and the recorded causes
  reg                control_parity_q;
  reg                control_err_q;

  // The freeze flag also keeps an inverted copy and acts only while the two
  // agree, so an upset of either sets no event before FAILED.
  reg                freeze_mismatch_n_q;
  wire               restore_d;
  wire               pending_d;
  wire               mismatch_d;
  wire               fatal_d;
  wire               rb_ack_d;
  wire [FATAL_W-1:0] cause_d;

  reg  [STATE_W-1:0] state_d;
  reg                init_d;
  reg  [FATAL_W-1:0] cause_set;

  wire [        1:0] fcu_level;
  wire [        1:0] fcu_error;
  wire               rb_seen;
  wire               isolate_seen;
  wire               parity_bad;
  wire               fatal_cause;
  wire               final_state;
  wire               run_d;
  wire               stop_d;
  wire               freeze_mismatch_d;
  wire               mismatch;

  // rb_req_i and pair_isolate_i from the FCU clock domain
  jf_ack_sync #(
      .WIDTH(2)
  ) u_fcu_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_i    ({pair_isolate_i, rb_req_i}),
      .level_o(fcu_level),
      .error_o(fcu_error)
  );

  assign rb_seen = fcu_level[0];
  assign isolate_seen = fcu_level[1];

  assign parity_bad = state_parity_q ^ (^{state_q, init_q});
  // The reset chain and restore beat checks are not registered here. A bad
  // last beat must stop the restart on the edge that would start the cores.
  assign fatal_cause = ecc_fatal_i | queue_parity_err_i | replay_fatal_i | reset_sync_err_i |
      queue_control_err_i | request_err_i | port_err_i | read_err_i | config_err_i | restore_err_i |
      control_err_q;
  assign final_state = state_q == ST_ISOLATED || state_q == ST_FAILED;

  // a clean check withdrawn by the parity of its carried bits counts as well
  assign mismatch = mismatch_now_i || (chk_valid_i && !chk_clean_i);

  // next state
  always @* begin
    state_d = state_q;
    init_d  = init_q;
    case (state_q)
      ST_STOPPED: begin
        if (start_i) begin
          state_d = ST_DRAIN;
          init_d  = 1'b1;
        end
      end
      ST_RUN: begin
        if (mismatch || rb_seen) state_d = ST_FROZEN;
      end
      ST_FROZEN: begin
        if (rb_seen) state_d = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (drained_i) state_d = ST_RESTORE;
      end
      ST_RESTORE: begin
        if (restore_done_i) begin
          state_d = init_q ? ST_RUN : ST_ACKED;
          init_d  = 1'b0;
        end
      end
      ST_ACKED: begin
        if (!rb_seen) state_d = ST_RUN;
      end
      default: ;
    endcase
    if (!final_state && isolate_seen) begin
      state_d = ST_ISOLATED;
      init_d  = 1'b0;
    end
    if ((!final_state && fatal_cause) || parity_bad) begin
      state_d = ST_FAILED;
      init_d  = 1'b0;
    end
  end

  // sticky causes, recorded in every state
  always @* begin
    cause_set                       = {FATAL_W{1'b0}};
    cause_set[CAUSE_ECC]            = ecc_fatal_i;
    cause_set[CAUSE_QUEUE_PARITY]   = queue_parity_err_i;
    cause_set[CAUSE_STATE_PARITY]   = parity_bad;
    cause_set[CAUSE_REPLAY]         = replay_fatal_i;
    cause_set[CAUSE_RESET_SYNC]     = reset_sync_err_i;
    cause_set[CAUSE_QUEUE_CONTROL]  = queue_control_err_i;
    cause_set[CAUSE_REQUEST_PARITY] = request_err_i;
    cause_set[CAUSE_PORT_PARITY]    = port_err_i;
    cause_set[CAUSE_READ_PARITY]    = read_err_i;
    cause_set[CAUSE_CONFIG_PARITY]  = config_err_i;
    cause_set[CAUSE_RESTORE_PARITY] = restore_err_i;
    cause_set[CAUSE_CONTROL_PARITY] = control_err_q;
  end

  // run stays high into the stop cycle, so the stop edge lowers it
  assign run_d = state_d == ST_RUN || (run_q && !stop_q);
  assign stop_d = run_q && !stop_q && state_d != ST_RUN;

  assign freeze_mismatch_d = state_q == ST_RUN && mismatch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_STOPPED;
      init_q            <= 1'b0;
      state_parity_q    <= 1'b0;
      cause_q           <= {FATAL_W{1'b0}};
      run_q             <= 1'b0;
      stop_q            <= 1'b0;
      restore_q         <= 1'b0;
      freeze_mismatch_q <= 1'b0;
      pending_q         <= 1'b0;
      mismatch_q        <= 1'b0;
      fatal_q           <= 1'b0;
      rb_ack_q          <= 1'b0;
    end else begin
      state_q           <= state_d;
      init_q            <= init_d;
      state_parity_q    <= ^{state_d, init_d};
      cause_q           <= cause_q | cause_set;
      run_q             <= run_d;
      stop_q            <= stop_d;
      restore_q         <= state_d == ST_RESTORE;
      freeze_mismatch_q <= freeze_mismatch_d;
      // a freeze that rb_req_i also caused is not reported as a mismatch
      pending_q         <= freeze_mismatch_d && !rb_seen;
      mismatch_q        <= state_d == ST_FROZEN && (mismatch_q || pending_q);
      fatal_q           <= fatal_q || state_d == ST_FAILED;
      rb_ack_q          <= state_d == ST_ACKED;
    end
  end

  assign restore_d = state_d == ST_RESTORE;
  assign pending_d = freeze_mismatch_d && !rb_seen;
  assign mismatch_d = state_d == ST_FROZEN && (mismatch_q || pending_q);
  assign fatal_d = fatal_q || state_d == ST_FAILED;
  assign rb_ack_d = state_d == ST_ACKED;
  assign cause_d = cause_q | cause_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_parity_q    <= 1'b0;
      control_err_q       <= 1'b0;
      freeze_mismatch_n_q <= 1'b1;
    end else begin
      control_parity_q <= ^{run_d, stop_d, restore_d, freeze_mismatch_d, pending_d, mismatch_d, fatal_d,
                            rb_ack_d, cause_d};
      control_err_q <= (^{run_q, stop_q, restore_q, freeze_mismatch_q, pending_q, mismatch_q,
                          fatal_q, rb_ack_q, cause_q, control_parity_q}) |
          (freeze_mismatch_q == freeze_mismatch_n_q);
      freeze_mismatch_n_q <= ~freeze_mismatch_d;
    end
  end

  assign state_o = state_q;
  assign cause_o = cause_q;
  assign run_o = run_q;
  assign stop_o = stop_q;
  assign commit_o = chk_valid_i && chk_clean_i && state_q == ST_RUN;
  assign restore_o = restore_q;
  assign restore_init_o = init_q;
  assign freeze_mismatch_o = freeze_mismatch_q & ~freeze_mismatch_n_q;
  assign sync_error_o = |fcu_error;
  assign mismatch_o = mismatch_q;
  assign fatal_o = fatal_q;
  assign rb_ack_o = rb_ack_q;

endmodule
