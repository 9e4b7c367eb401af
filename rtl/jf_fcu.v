module jf_fcu #(
    parameter integer NUM_FAULTS = 256,
    parameter integer NUM_PAIRS  = 8,
    parameter integer LOG_DEPTH  = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_FAULTS-1:0] fault_i,
    input  wire                  psel,
    input  wire                  penable,
    input  wire                  pwrite,
    input  wire [          11:0] paddr,
    input  wire [          31:0] pwdata,
    input  wire [           3:0] pstrb,
    input  wire [           2:0] pprot,
    output wire                  pready,
    output wire [          31:0] prdata,
    output wire                  pslverr,
    output wire                  irq_o,
    output wire [ NUM_PAIRS-1:0] rb_req_o,
    input  wire [ NUM_PAIRS-1:0] rb_ack_i,
    output wire [ NUM_PAIRS-1:0] pair_isolate_o,
    output wire                  rst_req_o,
    input  wire                  rst_ack_i,
    output wire                  err_out_n_o,
    input  wire                  err_ack_i
);

  // shared constants, most of them belong to the units
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // reset and acknowledge synchronizers
  wire                              rst_sync_n;
  wire                              rst_sync_error;
  reg                               rst_sync_err_q;
  wire [             NUM_PAIRS-1:0] rb_ack_s;
  wire                              rst_ack_s;
  wire                              err_ack_s;
  wire [             NUM_PAIRS+1:0] ack_sync_error;
  reg                               ack_sync_err_q;

  // configuration and commands
  wire [            NUM_FAULTS-1:0] cfg_inject;
  wire [   NUM_FAULTS*FILTER_W-1:0] cfg_filter;
  wire [            NUM_FAULTS-1:0] cfg_level_mode;
  wire [            NUM_FAULTS-1:0] cfg_enable;
  wire [      NUM_FAULTS*SEV_W-1:0] cfg_severity;
  wire [     NUM_FAULTS*PAIR_W-1:0] cfg_pair;
  wire [  NUM_FAULTS*PROFILE_W-1:0] cfg_profile;
  wire [ NUM_PROFILES*BUCKET_W-1:0] cfg_esc_threshold;
  wire [  NUM_PROFILES*TIMER_W-1:0] cfg_esc_leak;
  wire [          NUM_PROFILES-1:0] cmd_esc_restart;
  wire                              cfg_alarm_en;
  wire [               TIMER_W-1:0] cfg_alarm_timeout;
  wire                              cmd_alarm_ack;
  wire                              cfg_rst_req_en;
  wire [               TIMER_W-1:0] cfg_rst_timeout;
  wire                              cfg_err_mode;
  wire [               TIMER_W-1:0] cfg_err_period;
  wire [               TIMER_W-1:0] cfg_err_min;
  wire                              cmd_release;
  wire                              cmd_test_mismatch;
  wire [             ATTEMPT_W-1:0] cfg_rb_limit;
  wire [                PAIR_W-1:0] cfg_rb_spares;
  wire [               TIMER_W-1:0] cfg_rb_window;
  wire [               TIMER_W-1:0] cfg_rb_timeout;
  wire [            NUM_FAULTS-1:0] cmd_status_clear;
  wire                              cmd_log_pop;
  wire                              cmd_ff_clear;
  wire                              cmd_ovf_clear;

  // fault path
  wire [            NUM_FAULTS-1:0] flt_level;
  wire [            NUM_FAULTS-1:0] flt_gated;
  wire [            NUM_FAULTS-1:0] flt_occ;
  wire [            NUM_FAULTS-1:0] fault_status;
  wire                              fatal_req;
  wire                              int_occ;
  wire [             NUM_PAIRS-1:0] rec_occ;
  wire [             NUM_PAIRS-1:0] rec_level;
  wire [     NUM_FAULTS*CODE_W-1:0] occ_code;

  // reaction and rollback status
  wire                              core_fatal;
  wire                              core_asserted;
  wire                              core_release;
  wire                              core_release_pending;
  wire                              core_ack_seen;
  wire                              core_alarm_armed;
  wire                              core_alarm_pending;
  wire [           RST_STATE_W-1:0] core_rst_state;
  wire                              core_rst_done;
  wire                              core_rst_timeout;
  wire                              nospare;
  wire [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state;
  wire [   NUM_PAIRS*ATTEMPT_W-1:0] pair_attempt;
  wire [        GLOBAL_STATE_W-1:0] global_state;
  wire                              rb_done;
  wire                              rb_isolated;

  // log status
  wire [                       6:0] log_count;
  wire                              log_head_valid;
  wire [               INDEX_W-1:0] log_head_index;
  wire [                 SEV_W-1:0] log_head_sev;
  wire                              log_head_esc;
  wire [                  TS_W-1:0] log_head_ts;
  wire [                 OVF_W-1:0] log_overflow;
  wire                              log_overflow_grew;
  wire                              ff_valid;
  wire [               INDEX_W-1:0] ff_index;
  wire [                 SEV_W-1:0] ff_sev;
  wire                              ff_esc;
  wire [                  TS_W-1:0] ff_ts;

  // internal fault detectors
  wire                              int_mismatch;
  wire                              int_cfg_parity;
  wire                              int_input_parity;
  wire                              int_policy_parity;
  wire                              int_pair_parity;
  wire                              int_log_parity;
  wire                              int_fault_sync;
  wire                              core_vote_err;
  wire                              log_vote_err;
  wire [               NUM_INT-1:0] int_live;
  wire                              int_any;

  assign int_live = {
    rst_sync_err_q,
    ack_sync_err_q,
    int_fault_sync,
    core_vote_err | log_vote_err,
    int_log_parity,
    int_pair_parity,
    int_policy_parity,
    int_input_parity,
    int_cfg_parity,
    int_mismatch
  };
  assign int_any = |int_live;

  jf_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n),
      .error_o(rst_sync_error)
  );

  // reset chain detector
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) rst_sync_err_q <= 1'b0;
    else rst_sync_err_q <= rst_sync_error;
  end

  jf_ack_sync #(
      .WIDTH(NUM_PAIRS + 2)
  ) u_ack_sync (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .d_i    ({err_ack_i, rst_ack_i, rb_ack_i}),
      .level_o({err_ack_s, rst_ack_s, rb_ack_s}),
      .error_o(ack_sync_error)
  );

  // acknowledge synchronizer detector
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) ack_sync_err_q <= 1'b0;
    else ack_sync_err_q <= |ack_sync_error;
  end

  jf_input #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_input (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fault_i       (fault_i),
      .inject_i      (cfg_inject),
      .filter_len_i  (cfg_filter),
      .level_mode_i  (cfg_level_mode),
      .enable_i      (cfg_enable),
      .status_clear_i(cmd_status_clear),
      .level_o       (flt_level),
      .gated_o       (flt_gated),
      .occ_o         (flt_occ),
      .status_o      (fault_status),
      .parity_err_o  (int_input_parity),
      .sync_err_o    (int_fault_sync)
  );

  jf_policy #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS)
  ) u_policy (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .occ_i          (flt_occ),
      .gated_i        (flt_gated),
      .severity_i     (cfg_severity),
      .pair_i         (cfg_pair),
      .profile_i      (cfg_profile),
      .level_mode_i   (cfg_level_mode),
      .esc_threshold_i(cfg_esc_threshold),
      .esc_leak_i     (cfg_esc_leak),
      .esc_restart_i  (cmd_esc_restart),
      .fatal_req_o    (fatal_req),
      .int_occ_o      (int_occ),
      .rec_occ_o      (rec_occ),
      .rec_level_o    (rec_level),
      .code_o         (occ_code),
      .parity_err_o   (int_policy_parity)
  );

  jf_core u_core (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .fatal_req_i      (fatal_req),
      .int_occ_i        (int_occ),
      .nospare_i        (nospare),
      .internal_i       (int_any),
      .alarm_en_i       (cfg_alarm_en),
      .alarm_timeout_i  (cfg_alarm_timeout),
      .alarm_ack_i      (cmd_alarm_ack),
      .rst_req_en_i     (cfg_rst_req_en),
      .rst_timeout_i    (cfg_rst_timeout),
      .rst_ack_s_i      (rst_ack_s),
      .err_mode_i       (cfg_err_mode),
      .err_period_i     (cfg_err_period),
      .err_min_i        (cfg_err_min),
      .release_i        (cmd_release),
      .err_ack_s_i      (err_ack_s),
      .test_mismatch_i  (cmd_test_mismatch),
      .err_out_n_o      (err_out_n_o),
      .rst_req_o        (rst_req_o),
      .mismatch_o       (int_mismatch),
      .vote_err_o       (core_vote_err),
      .fatal_o          (core_fatal),
      .asserted_o       (core_asserted),
      .release_o        (core_release),
      .release_pending_o(core_release_pending),
      .ack_seen_o       (core_ack_seen),
      .alarm_armed_o    (core_alarm_armed),
      .alarm_pending_o  (core_alarm_pending),
      .rst_state_o      (core_rst_state),
      .rst_done_o       (core_rst_done),
      .rst_timeout_o    (core_rst_timeout)
  );

  jf_rollback #(
      .NUM_PAIRS(NUM_PAIRS)
  ) u_rollback (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .rec_occ_i     (rec_occ),
      .rec_level_i   (rec_level),
      .ack_s_i       (rb_ack_s),
      .limit_i       (cfg_rb_limit),
      .spares_i      (cfg_rb_spares),
      .window_i      (cfg_rb_window),
      .timeout_i     (cfg_rb_timeout),
      .rb_req_o      (rb_req_o),
      .pair_isolate_o(pair_isolate_o),
      .nospare_o     (nospare),
      .pair_state_o  (pair_state),
      .attempt_o     (pair_attempt),
      .global_state_o(global_state),
      .done_o        (rb_done),
      .isolated_o    (rb_isolated),
      .parity_err_o  (int_pair_parity)
  );

  jf_log #(
      .NUM_FAULTS(NUM_FAULTS),
      .LOG_DEPTH (LOG_DEPTH)
  ) u_log (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .code_i          (occ_code),
      .internal_i      (int_live),
      .pop_i           (cmd_log_pop),
      .ff_clear_i      (cmd_ff_clear),
      .overflow_clear_i(cmd_ovf_clear),
      .count_o         (log_count),
      .head_valid_o    (log_head_valid),
      .head_index_o    (log_head_index),
      .head_sev_o      (log_head_sev),
      .head_esc_o      (log_head_esc),
      .head_ts_o       (log_head_ts),
      .overflow_o      (log_overflow),
      .overflow_grew_o (log_overflow_grew),
      .ff_valid_o      (ff_valid),
      .ff_index_o      (ff_index),
      .ff_sev_o        (ff_sev),
      .ff_esc_o        (ff_esc),
      .ff_ts_o         (ff_ts),
      .parity_err_o    (int_log_parity),
      .vote_err_o      (log_vote_err)
  );

  jf_regs #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS),
      .LOG_DEPTH (LOG_DEPTH)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .pready                (pready),
      .prdata                (prdata),
      .pslverr               (pslverr),
      .irq_o                 (irq_o),
      .cfg_inject_o          (cfg_inject),
      .cfg_filter_o          (cfg_filter),
      .cfg_level_mode_o      (cfg_level_mode),
      .cfg_enable_o          (cfg_enable),
      .cfg_severity_o        (cfg_severity),
      .cfg_pair_o            (cfg_pair),
      .cfg_profile_o         (cfg_profile),
      .cfg_esc_threshold_o   (cfg_esc_threshold),
      .cfg_esc_leak_o        (cfg_esc_leak),
      .cmd_esc_restart_o     (cmd_esc_restart),
      .cfg_alarm_en_o        (cfg_alarm_en),
      .cfg_alarm_timeout_o   (cfg_alarm_timeout),
      .cmd_alarm_ack_o       (cmd_alarm_ack),
      .cfg_rst_req_en_o      (cfg_rst_req_en),
      .cfg_rst_timeout_o     (cfg_rst_timeout),
      .cfg_err_mode_o        (cfg_err_mode),
      .cfg_err_period_o      (cfg_err_period),
      .cfg_err_min_o         (cfg_err_min),
      .cmd_release_o         (cmd_release),
      .cmd_test_mismatch_o   (cmd_test_mismatch),
      .cfg_rb_limit_o        (cfg_rb_limit),
      .cfg_rb_spares_o       (cfg_rb_spares),
      .cfg_rb_window_o       (cfg_rb_window),
      .cfg_rb_timeout_o      (cfg_rb_timeout),
      .cmd_status_clear_o    (cmd_status_clear),
      .cmd_log_pop_o         (cmd_log_pop),
      .cmd_ff_clear_o        (cmd_ff_clear),
      .cmd_ovf_clear_o       (cmd_ovf_clear),
      .cfg_parity_err_o      (int_cfg_parity),
      .fault_status_i        (fault_status),
      .fault_level_i         (flt_level),
      .int_occ_i             (int_occ),
      .core_fatal_i          (core_fatal),
      .core_asserted_i       (core_asserted),
      .core_release_i        (core_release),
      .pin_i                 (err_out_n_o),
      .core_release_pending_i(core_release_pending),
      .core_ack_seen_i       (core_ack_seen),
      .core_alarm_armed_i    (core_alarm_armed),
      .core_alarm_pending_i  (core_alarm_pending),
      .core_rst_state_i      (core_rst_state),
      .core_rst_done_i       (core_rst_done),
      .core_rst_timeout_i    (core_rst_timeout),
      .global_state_i        (global_state),
      .pair_isolate_i        (pair_isolate_o),
      .pair_state_i          (pair_state),
      .pair_attempt_i        (pair_attempt),
      .rb_done_i             (rb_done),
      .rb_isolated_i         (rb_isolated),
      .log_count_i           (log_count),
      .log_head_valid_i      (log_head_valid),
      .log_head_index_i      (log_head_index),
      .log_head_sev_i        (log_head_sev),
      .log_head_esc_i        (log_head_esc),
      .log_head_ts_i         (log_head_ts),
      .log_overflow_i        (log_overflow),
      .log_overflow_grew_i   (log_overflow_grew),
      .ff_valid_i            (ff_valid),
      .ff_index_i            (ff_index),
      .ff_sev_i              (ff_sev),
      .ff_esc_i              (ff_esc),
      .ff_ts_i               (ff_ts),
      .int_live_i            (int_live)
  );

endmodule
