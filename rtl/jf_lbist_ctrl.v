module jf_lbist_ctrl (
    clk,
    rst_n,
    test_ack_i,
    reset_sync_err_i,
    start_cmd_i,
    abort_cmd_i,
    periodic_i,
    period_i,
    quiesce_timeout_i,
    se_settle_i,
    cfg_parity_err_i,
    clear_fail_i,
    clear_timeout_i,
    clear_error_i,
    match_i,
    seq_done_i,
    seq_clk_en_i,
    seq_start_o,
    seq_stop_o,
    prpg_load_o,
    misr_clear_o,
    gate_en_o,
    cut_test_mode_o,
    cut_iso_o,
    cut_rst_n_o,
    test_req_o,
    state_o,
    busy_o,
    outcome_o,
    fail_o,
    timeout_o,
    error_o,
    session_done_o,
    run_start_o,
    missed_o,
    int_fault_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SETTLE_W = LB_SE_SETTLE_W;
  localparam integer HB_COUNT_W = LB_HB_COUNT_W;

  input wire clk;
  input wire rst_n;
  input wire test_ack_i;
  input wire reset_sync_err_i;
  input wire start_cmd_i;
  input wire abort_cmd_i;
  input wire periodic_i;
  input wire [LB_PERIOD_W-1:0] period_i;
  input wire [LB_TIMEOUT_W-1:0] quiesce_timeout_i;
  input wire [LB_SE_SETTLE_W-1:0] se_settle_i;
  input wire cfg_parity_err_i;
  input wire clear_fail_i;
  input wire clear_timeout_i;
  input wire clear_error_i;
  input wire match_i;
  input wire seq_done_i;
  input wire seq_clk_en_i;
  output wire seq_start_o;
  output wire seq_stop_o;
  output wire prpg_load_o;
  output wire misr_clear_o;
  output wire gate_en_o;
  output wire cut_test_mode_o;
  output wire cut_iso_o;
  output wire cut_rst_n_o;
  output wire test_req_o;
  output wire [LB_STATE_W-1:0] state_o;
  output wire busy_o;
  output wire [LB_OUTCOME_W-1:0] outcome_o;
  output wire fail_o;
  output wire timeout_o;
  output wire error_o;
  output wire session_done_o;
  output wire run_start_o;
  output wire missed_o;
  output wire [LB_INT_W-1:0] int_fault_o;

  reg  [  LB_STATE_W-1:0] state_q;
  reg                     state_parity_q;
  reg  [    SETTLE_W-1:0] count_q;
  reg                     aborted_q;
  reg  [LB_TIMEOUT_W-1:0] elapsed_q;
  reg                     req_q;
  reg                     timer_on_q;
  reg  [ LB_PERIOD_W-1:0] remaining_q;
  reg                     at_one_q;
  reg                     load_q;
  reg  [LB_OUTCOME_W-1:0] outcome_q;
  reg                     fail_q;
  reg                     timeout_q;
  reg                     error_q;
  reg                     session_done_q;
  reg                     run_start_q;
  reg                     missed_q;
  reg  [    LB_INT_W-1:0] int_fault_q;

  reg  [  LB_STATE_W-1:0] state_d;
  reg  [    SETTLE_W-1:0] count_d;
  reg  [LB_OUTCOME_W-1:0] outcome_d;
  reg                     outcome_set;
  reg  [     LB_HB_W-1:0] hb_d;
  reg  [  HB_COUNT_W-1:0] hb_count_d;

  // voted CUT control
  wire [     LB_HB_W-1:0] hb_q;
  wire [  HB_COUNT_W-1:0] hb_count_q;
  wire                    gate_q;
  wire                    test_mode_q;
  wire                    iso_q;
  wire                    cut_rst_n_q;
  wire                    gate_d;
  wire                    test_mode_d;
  wire                    iso_d;
  wire                    cut_rst_n_d;

  wire                    ack_level;
  wire                    ack_error;
  wire                    state_fault;
  wire [    LB_INT_W-1:0] int_fault_d;
  wire                    in_session;
  wire                    in_session_d;
  wire                    abort_now;
  wire                    expiry;
  wire                    start_now;
  wire                    start_accept;
  wire                    missed_d;
  wire                    timeout_hit;
  wire                    req_rise;
  wire                    ack_taken;
  wire                    settle_done;
  wire                    hb_end;
  wire [  HB_COUNT_W-1:0] settle_count;
  wire [  HB_COUNT_W-1:0] release_count;

  // acknowledge, two chains and held copies
  jf_ack_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_i    (test_ack_i),
      .level_o(ack_level),
      .error_o(ack_error)
  );

  // internal faults
  assign state_fault = (^state_q != state_parity_q) | (state_q == 3'd7);

  assign int_fault_d[LB_INT_CFG_PARITY] = cfg_parity_err_i;
  assign int_fault_d[LB_INT_STATE_PARITY] = state_fault;
  assign int_fault_d[LB_INT_ACK_SYNC] = ack_error;
  assign int_fault_d[LB_INT_RESET_SYNC] = reset_sync_err_i;

  assign in_session = (state_q == LB_ST_SETUP) | (state_q == LB_ST_TEST) | (state_q == LB_ST_COMPARE);
  assign abort_now = abort_cmd_i | (|int_fault_d) | (in_session & ~ack_level);

  // period timer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_on_q  <= 1'b0;
      remaining_q <= {LB_PERIOD_W{1'b0}};
      at_one_q    <= 1'b0;
    end else begin
      timer_on_q <= periodic_i & (|period_i);
      if (!timer_on_q || at_one_q) begin
        remaining_q <= period_i;
        at_one_q    <= (period_i == {{(LB_PERIOD_W - 1) {1'b0}}, 1'b1});
      end else begin
        remaining_q <= remaining_q - 1'b1;
        // ahead by one cycle to keep the compare off the decrement path
        at_one_q    <= (remaining_q == {{(LB_PERIOD_W - 2) {1'b0}}, 2'd2});
      end
    end
  end

  assign expiry = timer_on_q & at_one_q;

  // starts
  assign start_now = start_cmd_i | expiry;
  assign start_accept = (state_q == LB_ST_IDLE) & start_now & ~state_fault;
  assign missed_d = (state_q != LB_ST_IDLE) & start_now & ~state_fault;

  // handshake
  assign timeout_hit = (elapsed_q == quiesce_timeout_i) | (quiesce_timeout_i == {LB_TIMEOUT_W{1'b0}});
  assign req_rise = (state_q == LB_ST_REQUEST) & ~req_q & ~ack_level & (hb_q == LB_HB_OFF);
  assign ack_taken = (state_q == LB_ST_REQUEST) & req_q & ack_level;

  assign settle_done = (count_q == {SETTLE_W{1'b0}});
  assign hb_end = (hb_count_q == {HB_COUNT_W{1'b0}});

  // next state
  always @(*) begin
    state_d     = state_q;
    count_d     = count_q - 1'b1;
    outcome_d   = outcome_q;
    outcome_set = 1'b0;

    case (state_q)
      LB_ST_IDLE: begin
        if (start_accept) begin
          state_d = LB_ST_REQUEST;
        end
      end

      LB_ST_REQUEST: begin
        if (abort_now) begin
          state_d     = LB_ST_IDLE;
          outcome_d   = LB_OUT_ABORTED;
          outcome_set = 1'b1;
        end else if (ack_taken) begin
          state_d = LB_ST_SETUP;
          count_d = se_settle_i;
        end else if (timeout_hit) begin
          state_d     = LB_ST_IDLE;
          outcome_d   = LB_OUT_TIMEOUT;
          outcome_set = 1'b1;
        end
      end

      LB_ST_SETUP: begin
        if (abort_now) begin
          state_d     = LB_ST_RESET;
          outcome_d   = LB_OUT_ABORTED;
          outcome_set = 1'b1;
        end else if (settle_done) begin
          state_d = LB_ST_TEST;
        end
      end

      LB_ST_TEST: begin
        if (abort_now) begin
          state_d     = LB_ST_RESET;
          outcome_d   = LB_OUT_ABORTED;
          outcome_set = 1'b1;
        end else if (seq_done_i) begin
          state_d = LB_ST_COMPARE;
          count_d = {{(SETTLE_W - 1) {1'b0}}, 1'b1};
        end
      end

      // match_i is registered behind the MISR, so the second cycle reads it
      LB_ST_COMPARE: begin
        if (settle_done) begin
          state_d     = LB_ST_RESET;
          outcome_set = 1'b1;
          if (aborted_q || abort_now) begin
            outcome_d = LB_OUT_ABORTED;
          end else if (match_i) begin
            outcome_d = LB_OUT_PASS;
          end else begin
            outcome_d = LB_OUT_FAIL;
          end
        end
      end

      LB_ST_RESET: begin
        if ((hb_q == LB_HB_HOLD) && hb_end) begin
          state_d = LB_ST_RELEASE;
        end
      end

      LB_ST_RELEASE: begin
        if ((hb_q == LB_HB_OFF) && !ack_level) begin
          state_d = LB_ST_IDLE;
        end
      end

      default: begin
        state_d = state_q;
      end
    endcase

    // A state fault cannot trust the state, so the isolation flop decides
    // whether the CUT is handed back through a reset.
    if (state_fault) begin
      state_d     = iso_q ? LB_ST_RESET : LB_ST_IDLE;
      outcome_d   = LB_OUT_ABORTED;
      outcome_set = 1'b1;
    end
  end

  assign in_session_d = (state_d == LB_ST_SETUP) | (state_d == LB_ST_TEST) | (state_d == LB_ST_COMPARE);

  // Hand-back of the CUT. Each settle is one cycle longer than SE_SETTLE,
  // because isolation and test mode change one edge after the clock stops.
  assign settle_count = {1'b0, se_settle_i};
  assign release_count = (state_q == LB_ST_RESET) ? settle_count : LB_BOOT_SETTLE;

  always @(*) begin
    hb_d       = hb_q;
    hb_count_d = hb_count_q - 1'b1;

    case (hb_q)
      LB_HB_SETTLE: begin
        if (hb_end) begin
          hb_d       = LB_HB_HOLD;
          hb_count_d = LB_CUT_RESET_CYCLES - 1'b1;
        end
      end

      LB_HB_HOLD: begin
        if (hb_end) begin
          hb_d       = LB_HB_UNCLAMP;
          hb_count_d = release_count;
        end
      end

      LB_HB_UNCLAMP: begin
        if (hb_end) begin
          hb_d = LB_HB_OFF;
        end
      end

      default: begin
        hb_count_d = hb_count_q;
      end
    endcase

    if ((state_d == LB_ST_RESET) && ((state_q != LB_ST_RESET) || state_fault)) begin
      hb_d       = LB_HB_SETTLE;
      hb_count_d = settle_count;
    end
  end

  // session registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= LB_ST_IDLE;
      state_parity_q <= 1'b0;
      count_q        <= {SETTLE_W{1'b0}};
      aborted_q      <= 1'b0;
      elapsed_q      <= {{(LB_TIMEOUT_W - 1) {1'b0}}, 1'b1};
      req_q          <= 1'b0;
      outcome_q      <= LB_OUT_NONE;
    end else begin
      state_q <= state_d;
      state_parity_q <= ^state_d;
      count_q <= count_d;
      aborted_q <= (state_q == LB_ST_COMPARE) & (aborted_q | abort_now);
      elapsed_q      <= (state_q == LB_ST_REQUEST) ? elapsed_q + 1'b1 : {{(LB_TIMEOUT_W - 1) {1'b0}}, 1'b1};
      req_q <= (req_q | req_rise) & (state_d != LB_ST_IDLE) & (state_d != LB_ST_RELEASE);
      if (outcome_set) begin
        outcome_q <= outcome_d;
      end
    end
  end

  // The gate follows the next state, so the clock stops on the entry edge.
  // Test mode and isolation follow the registered state one edge later, so
  // they never change on an edge with a CUT pulse. A state fault cannot
  // trust the state, so both keep their level for that edge.
  assign gate_d = ~in_session_d & ((hb_d == LB_HB_OFF) | (hb_d == LB_HB_HOLD));
  assign test_mode_d = state_fault ? test_mode_q : in_session;
  assign iso_d = state_fault ? iso_q : (in_session | (state_q == LB_ST_RESET) | (hb_q == LB_HB_SETTLE) |
      (hb_q == LB_HB_HOLD));
  assign cut_rst_n_d = (hb_d == LB_HB_OFF);

  // Reset leaves the CUT clamped and in reset with its clock running, and the
  // hand-back then runs as at the end of a session. Every CUT control flop
  // is three voted copies, each loaded from the vote.
  jf_lbist_tmr #(
      .WIDTH(LB_HB_W),
      .RESET(LB_HB_HOLD)
  ) u_hb (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hb_d),
      .q_o  (hb_q)
  );

  jf_lbist_tmr #(
      .WIDTH(HB_COUNT_W),
      .RESET(LB_CUT_RESET_CYCLES)
  ) u_hb_count (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (hb_count_d),
      .q_o  (hb_count_q)
  );

  jf_lbist_tmr #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_gate (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (gate_d),
      .q_o  (gate_q)
  );

  jf_lbist_tmr #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_test_mode (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (test_mode_d),
      .q_o  (test_mode_q)
  );

  jf_lbist_tmr #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_iso (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (iso_d),
      .q_o  (iso_q)
  );

  jf_lbist_tmr #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_cut_rst_n (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (cut_rst_n_d),
      .q_o  (cut_rst_n_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= (state_d == LB_ST_SETUP) & (state_q != LB_ST_SETUP);
    end
  end

  // outcome, fault levels and pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q         <= 1'b0;
      timeout_q      <= 1'b0;
      error_q        <= 1'b0;
      session_done_q <= 1'b0;
      run_start_q    <= 1'b0;
      missed_q       <= 1'b0;
      int_fault_q    <= {LB_INT_W{1'b0}};
    end else begin
      fail_q <= (outcome_set & (outcome_d == LB_OUT_FAIL)) | (fail_q & ~clear_fail_i);
      timeout_q <= (outcome_set & (outcome_d == LB_OUT_TIMEOUT)) | (expiry & missed_d) |
          (timeout_q & ~clear_timeout_i);
      error_q <= (|int_fault_d) | (error_q & ~clear_error_i);
      session_done_q <= (state_d == LB_ST_IDLE) & (state_q != LB_ST_IDLE);
      run_start_q <= (state_d == LB_ST_REQUEST) & (state_q == LB_ST_IDLE);
      missed_q <= missed_d;
      int_fault_q <= int_fault_d;
    end
  end

  assign seq_start_o     = (state_d == LB_ST_SETUP) & (state_q == LB_ST_REQUEST);
  assign seq_stop_o      = ~in_session_d;
  assign prpg_load_o     = load_q;
  assign misr_clear_o    = load_q;
  assign gate_en_o       = gate_q | seq_clk_en_i;
  assign cut_test_mode_o = test_mode_q;
  assign cut_iso_o       = iso_q;
  assign cut_rst_n_o     = cut_rst_n_q;
  assign test_req_o      = req_q;
  assign state_o         = state_q;
  assign busy_o          = (state_q != LB_ST_IDLE) | start_accept;
  assign outcome_o       = outcome_q;
  assign fail_o          = fail_q;
  assign timeout_o       = timeout_q;
  assign error_o         = error_q;
  assign session_done_o  = session_done_q;
  assign run_start_o     = run_start_q;
  assign missed_o        = missed_q;
  assign int_fault_o     = int_fault_q;

endmodule
