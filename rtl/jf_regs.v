module jf_regs #(
    parameter integer NUM_FAULTS = 256,
    parameter integer NUM_PAIRS  = 8,
    parameter integer LOG_DEPTH  = 32
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq_o,
    cfg_inject_o,
    cfg_filter_o,
    cfg_level_mode_o,
    cfg_enable_o,
    cfg_severity_o,
    cfg_pair_o,
    cfg_profile_o,
    cfg_esc_threshold_o,
    cfg_esc_leak_o,
    cmd_esc_restart_o,
    cfg_alarm_en_o,
    cfg_alarm_timeout_o,
    cmd_alarm_ack_o,
    cfg_rst_req_en_o,
    cfg_rst_timeout_o,
    cfg_err_mode_o,
    cfg_err_period_o,
    cfg_err_min_o,
    cmd_release_o,
    cmd_test_mismatch_o,
    cfg_rb_limit_o,
    cfg_rb_spares_o,
    cfg_rb_window_o,
    cfg_rb_timeout_o,
    cmd_status_clear_o,
    cmd_log_pop_o,
    cmd_ff_clear_o,
    cmd_ovf_clear_o,
    cfg_parity_err_o,
    fault_status_i,
    fault_level_i,
    int_occ_i,
    core_fatal_i,
    core_asserted_i,
    core_release_i,
    pin_i,
    core_release_pending_i,
    core_ack_seen_i,
    core_alarm_armed_i,
    core_alarm_pending_i,
    core_rst_state_i,
    core_rst_done_i,
    core_rst_timeout_i,
    global_state_i,
    pair_isolate_i,
    pair_state_i,
    pair_attempt_i,
    rb_done_i,
    rb_isolated_i,
    log_count_i,
    log_head_valid_i,
    log_head_index_i,
    log_head_sev_i,
    log_head_esc_i,
    log_head_ts_i,
    log_overflow_i,
    log_overflow_grew_i,
    ff_valid_i,
    ff_index_i,
    ff_sev_i,
    ff_esc_i,
    ff_ts_i,
    int_live_i
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_INDEX_W = 9;

  input wire clk;
  input wire rst_n;
  input wire psel;
  // setup is taken from psel alone, so a transfer under way at reset release is served
  /* verilator lint_off UNUSEDSIGNAL */
  input wire penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  // only the privilege bit of pprot is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;
  output wire irq_o;
  output wire [NUM_FAULTS-1:0] cfg_inject_o;
  output wire [NUM_FAULTS*FILTER_W-1:0] cfg_filter_o;
  output wire [NUM_FAULTS-1:0] cfg_level_mode_o;
  output wire [NUM_FAULTS-1:0] cfg_enable_o;
  output wire [NUM_FAULTS*SEV_W-1:0] cfg_severity_o;
  output wire [NUM_FAULTS*PAIR_W-1:0] cfg_pair_o;
  output wire [NUM_FAULTS*PROFILE_W-1:0] cfg_profile_o;
  output wire [NUM_PROFILES*BUCKET_W-1:0] cfg_esc_threshold_o;
  output wire [NUM_PROFILES*TIMER_W-1:0] cfg_esc_leak_o;
  output wire [NUM_PROFILES-1:0] cmd_esc_restart_o;
  output wire cfg_alarm_en_o;
  output wire [TIMER_W-1:0] cfg_alarm_timeout_o;
  output wire cmd_alarm_ack_o;
  output wire cfg_rst_req_en_o;
  output wire [TIMER_W-1:0] cfg_rst_timeout_o;
  output wire cfg_err_mode_o;
  output wire [TIMER_W-1:0] cfg_err_period_o;
  output wire [TIMER_W-1:0] cfg_err_min_o;
  output wire cmd_release_o;
  output wire cmd_test_mismatch_o;
  output wire [ATTEMPT_W-1:0] cfg_rb_limit_o;
  output wire [PAIR_W-1:0] cfg_rb_spares_o;
  output wire [TIMER_W-1:0] cfg_rb_window_o;
  output wire [TIMER_W-1:0] cfg_rb_timeout_o;
  output wire [NUM_FAULTS-1:0] cmd_status_clear_o;
  output wire cmd_log_pop_o;
  output wire cmd_ff_clear_o;
  output wire cmd_ovf_clear_o;
  output wire cfg_parity_err_o;
  input wire [NUM_FAULTS-1:0] fault_status_i;
  input wire [NUM_FAULTS-1:0] fault_level_i;
  input wire int_occ_i;
  input wire core_fatal_i;
  input wire core_asserted_i;
  input wire core_release_i;
  input wire pin_i;
  input wire core_release_pending_i;
  input wire core_ack_seen_i;
  input wire core_alarm_armed_i;
  input wire core_alarm_pending_i;
  input wire [RST_STATE_W-1:0] core_rst_state_i;
  input wire core_rst_done_i;
  input wire core_rst_timeout_i;
  input wire [GLOBAL_STATE_W-1:0] global_state_i;
  input wire [NUM_PAIRS-1:0] pair_isolate_i;
  input wire [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state_i;
  input wire [NUM_PAIRS*ATTEMPT_W-1:0] pair_attempt_i;
  input wire rb_done_i;
  input wire rb_isolated_i;
  input wire [6:0] log_count_i;
  input wire log_head_valid_i;
  input wire [INDEX_W-1:0] log_head_index_i;
  input wire [SEV_W-1:0] log_head_sev_i;
  input wire log_head_esc_i;
  input wire [TS_W-1:0] log_head_ts_i;
  input wire [OVF_W-1:0] log_overflow_i;
  input wire log_overflow_grew_i;
  input wire ff_valid_i;
  input wire [INDEX_W-1:0] ff_index_i;
  input wire [SEV_W-1:0] ff_sev_i;
  input wire ff_esc_i;
  input wire [TS_W-1:0] ff_ts_i;
  input wire [NUM_INT-1:0] int_live_i;

  // write strobes, high in cycle S of an accepted write
  wire [31:0] wr_data;
  wire [ADDR_INDEX_W-1:0] index;
  wire we_ctrl;
  wire we_alarm_timeout;
  wire we_err_cfg;
  wire we_err_period;
  wire we_err_min;
  wire we_rst_timeout;
  wire we_rb_cfg;
  wire we_rb_window;
  wire we_rb_timeout;
  wire we_test_parity;
  wire we_event_en;
  wire we_events;
  wire we_intfault;
  wire we_inject;
  wire we_policy;
  wire lock_violation;
  wire err_cfg_open;

  // read selects, high in cycle S of a mapped read
  wire rd_misc;
  wire rd_status;
  wire rd_inject;
  wire rd_level;
  wire rd_policy;

  // stored state
  wire lock;
  wire [NUM_EVENTS-1:0] event_en;
  wire [NUM_EVENTS-1:0] events;
  wire [NUM_INT-1:0] intfault;
  wire [NUM_FAULTS*POL_W-1:0] policy;

  // parity
  wire lock_bad;
  wire control_bad;
  wire cfg_bad;
  wire policy_bad;
  wire event_bad;
  wire read_bad;
  reg parity_err_q;

  // The pin settings also close on the release edge itself, because a write
  // judged there lands after the first released cycle has used the old value.
  assign err_cfg_open = core_asserted_i & ~core_release_i;

  jf_regs_apb #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS)
  ) u_apb (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .privileged_i       (pprot[0]),
      .err_cfg_open_i     (err_cfg_open),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .wr_data_o          (wr_data),
      .index_o            (index),
      .we_ctrl_o          (we_ctrl),
      .we_alarm_timeout_o (we_alarm_timeout),
      .we_err_cfg_o       (we_err_cfg),
      .we_err_period_o    (we_err_period),
      .we_err_min_o       (we_err_min),
      .we_rst_timeout_o   (we_rst_timeout),
      .we_rb_cfg_o        (we_rb_cfg),
      .we_rb_window_o     (we_rb_window),
      .we_rb_timeout_o    (we_rb_timeout),
      .we_test_parity_o   (we_test_parity),
      .we_event_en_o      (we_event_en),
      .we_events_o        (we_events),
      .we_intfault_o      (we_intfault),
      .we_inject_o        (we_inject),
      .we_policy_o        (we_policy),
      .lock_violation_o   (lock_violation),
      .lock_o             (lock),
      .lock_bad_o         (lock_bad),
      .control_bad_o      (control_bad),
      .cmd_esc_restart_o  (cmd_esc_restart_o),
      .cmd_alarm_ack_o    (cmd_alarm_ack_o),
      .cmd_release_o      (cmd_release_o),
      .cmd_test_mismatch_o(cmd_test_mismatch_o),
      .cmd_log_pop_o      (cmd_log_pop_o),
      .cmd_ff_clear_o     (cmd_ff_clear_o),
      .cmd_ovf_clear_o    (cmd_ovf_clear_o),
      .cmd_status_clear_o (cmd_status_clear_o),
      .rd_misc_o          (rd_misc),
      .rd_status_o        (rd_status),
      .rd_inject_o        (rd_inject),
      .rd_level_o         (rd_level),
      .rd_policy_o        (rd_policy)
  );

  // an escalation profile write is also its leak restart
  jf_regs_cfg u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_data_i         (wr_data),
      .we_ctrl_i         (we_ctrl),
      .we_alarm_timeout_i(we_alarm_timeout),
      .we_err_cfg_i      (we_err_cfg),
      .we_err_period_i   (we_err_period),
      .we_err_min_i      (we_err_min),
      .we_rst_timeout_i  (we_rst_timeout),
      .we_rb_cfg_i       (we_rb_cfg),
      .we_rb_window_i    (we_rb_window),
      .we_rb_timeout_i   (we_rb_timeout),
      .we_test_parity_i  (we_test_parity),
      .we_prof_i         (cmd_esc_restart_o),
      .we_event_en_i     (we_event_en),
      .alarm_en_o        (cfg_alarm_en_o),
      .rst_req_en_o      (cfg_rst_req_en_o),
      .alarm_timeout_o   (cfg_alarm_timeout_o),
      .rst_timeout_o     (cfg_rst_timeout_o),
      .err_mode_o        (cfg_err_mode_o),
      .err_period_o      (cfg_err_period_o),
      .err_min_o         (cfg_err_min_o),
      .rb_limit_o        (cfg_rb_limit_o),
      .rb_spares_o       (cfg_rb_spares_o),
      .rb_window_o       (cfg_rb_window_o),
      .rb_timeout_o      (cfg_rb_timeout_o),
      .esc_threshold_o   (cfg_esc_threshold_o),
      .esc_leak_o        (cfg_esc_leak_o),
      .event_en_o        (event_en),
      .parity_bad_o      (cfg_bad)
  );

  jf_regs_policy #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_policy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_data_i   (wr_data),
      .index_i     (index),
      .we_policy_i (we_policy),
      .we_inject_i (we_inject),
      .inject_o    (cfg_inject_o),
      .filter_o    (cfg_filter_o),
      .level_mode_o(cfg_level_mode_o),
      .enable_o    (cfg_enable_o),
      .severity_o  (cfg_severity_o),
      .pair_o      (cfg_pair_o),
      .profile_o   (cfg_profile_o),
      .policy_o    (policy),
      .parity_bad_o(policy_bad)
  );

  jf_regs_event u_event (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear_i            (wr_data[CLEAR_W-1:0]),
      .we_events_i        (we_events),
      .we_intfault_i      (we_intfault),
      .event_en_i         (event_en),
      .lock_violation_i   (lock_violation),
      .int_occ_i          (int_occ_i),
      .rb_done_i          (rb_done_i),
      .rb_isolated_i      (rb_isolated_i),
      .log_count_i        (log_count_i),
      .log_overflow_grew_i(log_overflow_grew_i),
      .core_rst_done_i    (core_rst_done_i),
      .core_rst_timeout_i (core_rst_timeout_i),
      .int_live_i         (int_live_i),
      .events_o           (events),
      .intfault_o         (intfault),
      .irq_o              (irq_o),
      .parity_bad_o       (event_bad)
  );

  jf_regs_rdmux #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS),
      .LOG_DEPTH (LOG_DEPTH)
  ) u_rdmux (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rd_misc_i             (rd_misc),
      .rd_status_i           (rd_status),
      .rd_inject_i           (rd_inject),
      .rd_level_i            (rd_level),
      .rd_policy_i           (rd_policy),
      .index_i               (index),
      .alarm_en_i            (cfg_alarm_en_o),
      .rst_req_en_i          (cfg_rst_req_en_o),
      .alarm_timeout_i       (cfg_alarm_timeout_o),
      .err_mode_i            (cfg_err_mode_o),
      .err_period_i          (cfg_err_period_o),
      .err_min_i             (cfg_err_min_o),
      .rst_timeout_i         (cfg_rst_timeout_o),
      .rb_limit_i            (cfg_rb_limit_o),
      .rb_spares_i           (cfg_rb_spares_o),
      .rb_window_i           (cfg_rb_window_o),
      .rb_timeout_i          (cfg_rb_timeout_o),
      .lock_i                (lock),
      .esc_threshold_i       (cfg_esc_threshold_o),
      .esc_leak_i            (cfg_esc_leak_o),
      .events_i              (events),
      .event_en_i            (event_en),
      .intfault_i            (intfault),
      .core_fatal_i          (core_fatal_i),
      .core_asserted_i       (core_asserted_i),
      .pin_i                 (pin_i),
      .core_release_pending_i(core_release_pending_i),
      .core_ack_seen_i       (core_ack_seen_i),
      .core_alarm_armed_i    (core_alarm_armed_i),
      .core_alarm_pending_i  (core_alarm_pending_i),
      .core_rst_state_i      (core_rst_state_i),
      .global_state_i        (global_state_i),
      .pair_isolate_i        (pair_isolate_i),
      .pair_state_i          (pair_state_i),
      .pair_attempt_i        (pair_attempt_i),
      .log_count_i           (log_count_i),
      .log_overflow_i        (log_overflow_i),
      .log_head_valid_i      (log_head_valid_i),
      .log_head_index_i      (log_head_index_i),
      .log_head_sev_i        (log_head_sev_i),
      .log_head_esc_i        (log_head_esc_i),
      .log_head_ts_i         (log_head_ts_i),
      .ff_valid_i            (ff_valid_i),
      .ff_index_i            (ff_index_i),
      .ff_sev_i              (ff_sev_i),
      .ff_esc_i              (ff_esc_i),
      .ff_ts_i               (ff_ts_i),
      .fault_status_i        (fault_status_i),
      .fault_level_i         (fault_level_i),
      .inject_i              (cfg_inject_o),
      .policy_i              (policy),
      .prdata_o              (prdata),
      .parity_bad_o          (read_bad)
  );

  // Configuration parity detector. Upsets of the transfer, strobe, event and read data flops are
  // reported here too, because a corrupted strobe would load a word with fresh parity.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_err_q <= 1'b0;
    end else begin
      parity_err_q <= lock_bad | control_bad | cfg_bad | policy_bad | event_bad | read_bad;
    end
  end

  assign cfg_parity_err_o = parity_err_q;

endmodule
