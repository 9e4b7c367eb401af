module jf_lsc_ctrl_formal #(
    parameter int STATE_WORDS = 16,
    parameter bit FREE_RESET  = 1'b0,
    parameter bit BOUND       = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rb_req_i,
    input logic        pair_isolate_i,
    input logic        mismatch_now,
    input logic        chk_valid,
    input logic        chk_clean,
    input logic        chk_ret_valid,
    input logic        chk_ret_wr_en,
    input logic [ 5:0] chk_ret_idx,
    input logic [38:0] chk_ret_data,
    input logic [38:0] chk_ret_pc,
    input logic        start,
    input logic        drained,
    input logic        queue_parity_err,
    input logic        replay_fatal,
    // reset chain, queue control, request, port, read and configuration checks
    input logic [ 5:0] other_fatal,
    input logic [31:0] boot_pc,
    input logic        scrub_en
);

  import jf_lsc_ckpt_code_pkg::*;

  `include "jf_lsc_defs.vh"

  // the drain may last up to this many cycles in the bound task
  localparam int DRAIN_MAX = 4;

  logic [STATE_W-1:0] state;
  logic [FATAL_W-1:0] cause;
  logic               run;
  logic               stop;
  logic               commit;
  logic               restore;
  logic               restore_init;
  logic               freeze_mismatch;
  logic               sync_error;
  logic               mismatch;
  logic               fatal;
  logic               rb_ack;

  logic               restore_valid;
  logic               restore_pc;
  logic [  IDX_W-1:0] restore_idx;
  logic [ WORD_W-1:0] restore_data;
  logic               restore_done;
  logic               restore_err;
  logic               ecc_corrected;
  logic               ecc_fatal;

  jf_lsc_ckpt #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ckpt (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_i       (commit),
      .chk_ret_valid_i(chk_ret_valid),
      .chk_ret_wr_en_i(chk_ret_wr_en),
      .chk_ret_idx_i  (chk_ret_idx),
      .chk_ret_data_i (chk_ret_data),
      .chk_ret_pc_i   (chk_ret_pc),
      .restore_i      (restore),
      .restore_init_i (restore_init),
      .boot_pc_i      (boot_pc),
      .scrub_en_i     (scrub_en),
      .restore_valid_o(restore_valid),
      .restore_pc_o   (restore_pc),
      .restore_idx_o  (restore_idx),
      .restore_data_o (restore_data),
      .restore_done_o (restore_done),
      .restore_err_o  (restore_err),
      .ecc_corrected_o(ecc_corrected),
      .ecc_fatal_o    (ecc_fatal)
  );

  jf_lsc_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .rb_req_i          (rb_req_i),
      .pair_isolate_i    (pair_isolate_i),
      .mismatch_now_i    (mismatch_now),
      .chk_valid_i       (chk_valid),
      .chk_clean_i       (chk_clean),
      .start_i           (start),
      .drained_i         (drained),
      .restore_done_i    (restore_done),
      .ecc_fatal_i       (ecc_fatal),
      .queue_parity_err_i(queue_parity_err),
      .replay_fatal_i    (replay_fatal),
      .reset_sync_err_i  (other_fatal[0]),
      .queue_control_err_i(other_fatal[1]),
      .request_err_i     (other_fatal[2]),
      .port_err_i        (other_fatal[3]),
      .read_err_i        (other_fatal[4]),
      .config_err_i      (other_fatal[5]),
      .restore_err_i     (restore_err),
      .state_o           (state),
      .cause_o           (cause),
      .run_o             (run),
      .stop_o            (stop),
      .commit_o          (commit),
      .restore_o         (restore),
      .restore_init_o    (restore_init),
      .freeze_mismatch_o (freeze_mismatch),
      .sync_error_o      (sync_error),
      .mismatch_o        (mismatch),
      .fatal_o           (fatal),
      .rb_ack_o          (rb_ack)
  );

  // the unit checkers come in through their bind files, this one is bound to jf_lsc
  jf_lsc_ctrl_timing_checker #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ctrl_timing_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .state  (u_ctrl.state_q),
      .rb_seen(u_ctrl.rb_seen)
  );

  // reset in the first step only, or with FREE_RESET also in any later step
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (FREE_RESET) begin
      assume (!first || !rst_n);
    end else begin
      assume (rst_n == !first);
    end
  end

  // The coders of jf_lsc_ckpt are cut in jf_lsc_ctrl.sby and given back as
  // the code functions, which the code task of jf_lsc_ckpt.sby proves equal
  // to them. The solver then needs no XOR algebra across the two.
  always @* begin
    assume (u_ckpt.word_data == value_of(u_ckpt.rd_data));
    assume (u_ckpt.word_single == single_of(u_ckpt.rd_data));
    assume (u_ckpt.word_double == double_of(u_ckpt.rd_data));
    assume (clean_of(u_ckpt.word_fixed) && value_of(u_ckpt.word_fixed) == u_ckpt.word_data);
    assume (u_ckpt.pc_data == value_of(u_ckpt.pc_code_q));
    assume (u_ckpt.pc_single == single_of(u_ckpt.pc_code_q));
    assume (u_ckpt.pc_double == double_of(u_ckpt.pc_code_q));
    assume (clean_of(u_ckpt.pc_fixed) && value_of(u_ckpt.pc_fixed) == u_ckpt.pc_data);
    assume (clean_of(u_ckpt.boot_code) && value_of(u_ckpt.boot_code) == boot_pc);
  end

  // cycles spent in DRAIN before this one
  logic [3:0] drain_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_cycles <= '0;
    else if (state != ST_DRAIN) drain_cycles <= '0;
    else if (drain_cycles != '1) drain_cycles <= drain_cycles + 1'b1;
  end

  logic rb_req_prev = 1'b0;
  always @(posedge clk) rb_req_prev <= rb_req_i;

  if (BOUND) begin : g_bound
    always @* begin
      // Jackfish-FCU lowers rb_req_i only after it has seen rb_ack_o
      assume (!rb_req_prev || rb_req_i || rb_ack);

      // the pair is not isolated and the bus unit reports no fatal cause
      assume (!pair_isolate_i);
      assume (!queue_parity_err && !replay_fatal && other_fatal == '0);

      // the comparator hands over code words as its encoder makes them
      assume (clean_of(chk_ret_data) && clean_of(chk_ret_pc));

      // the system answers, so the bus is idle within DRAIN_MAX cycles
      assume (state != ST_DRAIN || drained || 32'(drain_cycles) < DRAIN_MAX - 1);
    end

    // with that, the sequence ends within D + SW + 3 (+1 from RUN), D at most DRAIN_MAX
    always @* begin
      if (rst_n) begin
        p_drain_count :
        assert (state != ST_DRAIN || u_ctrl_timing_checker.drain == 8'(drain_cycles));
        p_drain_bound :
        assert (!u_ctrl_timing_checker.active || 32'(u_ctrl_timing_checker.drain) <= DRAIN_MAX);
        a_ack_in_time :
        assert (!u_ctrl_timing_checker.active ||
                32'(u_ctrl_timing_checker.other) + 32'(u_ctrl_timing_checker.drain) <=
                DRAIN_MAX + STATE_WORDS + 3 + 32'(u_ctrl_timing_checker.from_run));
      end
    end
  end

  // invariants that make the properties inductive
  always @* begin
    if (rst_n) begin
      p_sequence_active :
      assert (!(state == ST_DRAIN || state == ST_RESTORE) || u_ctrl_timing_checker.active);
      p_drain_other :
      assert (state != ST_DRAIN ||
              u_ctrl_timing_checker.other == 8'(u_ctrl_timing_checker.from_run));
      p_restore_other :
      assert (state != ST_RESTORE || (u_ckpt.step_q <= 7'(STATE_WORDS + 2) &&
              u_ctrl_timing_checker.other ==
              8'(u_ckpt.step_q) + 8'(u_ctrl_timing_checker.from_run)));
      p_restore_done :
      assert (state != ST_RESTORE || u_ckpt.restore_pc_q == (u_ckpt.step_q == 7'(STATE_WORDS + 2)));
      p_ckpt_copy : assert (u_ckpt.control_copy_n_q == ~u_ckpt.control_q && !u_ckpt.control_err_q);
      p_freeze_copy : assert (u_ctrl.freeze_mismatch_n_q == !u_ctrl.freeze_mismatch_q);
      p_step_copy : assert (u_ckpt.u_ckpt_checker.step == 8'(u_ckpt.step_q));
      p_restore_parity : assert (!restore_err);
      p_control_parity :
      assert (!u_ctrl.control_err_q && !(^{u_ctrl.run_q, u_ctrl.stop_q, u_ctrl.restore_q,
                                            u_ctrl.freeze_mismatch_q, u_ctrl.pending_q,
                                            u_ctrl.mismatch_q, u_ctrl.fatal_q, u_ctrl.rb_ack_q,
                                            u_ctrl.cause_q, u_ctrl.control_parity_q}));
      p_initialized :
      assert (state == ST_STOPPED ? !u_ckpt.initialized_q :
              (state == ST_DRAIN || state == ST_RESTORE) ? u_ckpt.initialized_q != restore_init :
              (state == ST_ISOLATED || state == ST_FAILED || u_ckpt.initialized_q));
    end
  end

  // reachability, in the bound task only the recovery
  logic [STATE_W-1:0] state_prev = ST_STOPPED;
  always @(posedge clk) state_prev <= state;

  always @* begin
    if (rst_n) begin
      c_ack_from_run :
      cover (u_ctrl_timing_checker.done && state == ST_ACKED && u_ctrl_timing_checker.from_run);
      c_ack_after_mismatch :
      cover (u_ctrl_timing_checker.done && state == ST_ACKED && !u_ctrl_timing_checker.from_run);
      c_ack_longest_drain :
      cover (u_ctrl_timing_checker.done && state == ST_ACKED &&
             32'(u_ctrl_timing_checker.drain) == DRAIN_MAX);
      c_restart : cover (state == ST_RUN && state_prev == ST_ACKED);
    end
  end

  if (!BOUND) begin : g_reach
    for (genvar s = 0; s < 8; s++) begin : g_state
      always @* begin
        if (rst_n) begin
          c_state : cover (state == s);
        end
      end
    end

    always @* begin
      if (rst_n) begin
        c_mismatch_out : cover (mismatch);
        c_isolate_in_restore : cover (state == ST_ISOLATED && state_prev == ST_RESTORE);
        c_cause_in_isolated :
        cover (state == ST_ISOLATED && (ecc_fatal || queue_parity_err || replay_fatal));
        c_scrub_write_back : cover (u_ckpt.write_back);
        c_scrub_stale : cover (u_ckpt.read_scrub_q && u_ckpt.word_single && u_ckpt.read_stale_q);
        c_scrub_commit :
        cover (u_ckpt.read_scrub_q && u_ckpt.word_single && !u_ckpt.read_stale_q &&
               u_ckpt.commit_word);
        c_pc_corrected : cover (u_ckpt.pc_single && !u_ckpt.commit_pc);
      end
    end
  end

endmodule
