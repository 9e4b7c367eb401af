module jf_regs_rdmux #(
    parameter integer NUM_FAULTS = 256,
    parameter integer NUM_PAIRS  = 8,
    parameter integer LOG_DEPTH  = 32
) (
    clk,
    rst_n,
    rd_misc_i,
    rd_status_i,
    rd_inject_i,
    rd_level_i,
    rd_policy_i,
    index_i,
    alarm_en_i,
    rst_req_en_i,
    alarm_timeout_i,
    err_mode_i,
    err_period_i,
    err_min_i,
    rst_timeout_i,
    rb_limit_i,
    rb_spares_i,
    rb_window_i,
    rb_timeout_i,
    lock_i,
    esc_threshold_i,
    esc_leak_i,
    events_i,
    event_en_i,
    intfault_i,
    core_fatal_i,
    core_asserted_i,
    pin_i,
    core_release_pending_i,
    core_ack_seen_i,
    core_alarm_armed_i,
    core_alarm_pending_i,
    core_rst_state_i,
    global_state_i,
    pair_isolate_i,
    pair_state_i,
    pair_attempt_i,
    log_count_i,
    log_overflow_i,
    log_head_valid_i,
    log_head_index_i,
    log_head_sev_i,
    log_head_esc_i,
    log_head_ts_i,
    ff_valid_i,
    ff_index_i,
    ff_sev_i,
    ff_esc_i,
    ff_ts_i,
    fault_status_i,
    fault_level_i,
    inject_i,
    policy_i,
    prdata_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAX_WORDS = 16;
  localparam integer MAX_FAULTS = 512;
  localparam integer ADDR_INDEX_W = 9;
  localparam [9:0] PARAM_FAULTS = NUM_FAULTS[9:0];
  localparam [3:0] PARAM_PAIRS = NUM_PAIRS[3:0];
  localparam [6:0] PARAM_DEPTH = LOG_DEPTH[6:0];
  localparam [31:0] PARAMS_VALUE = {1'b0, PARAM_DEPTH, 4'd0, PARAM_PAIRS, 6'd0, PARAM_FAULTS};

  input wire clk;
  input wire rst_n;
  input wire rd_misc_i;
  input wire rd_status_i;
  input wire rd_inject_i;
  input wire rd_level_i;
  input wire rd_policy_i;
  input wire [ADDR_INDEX_W-1:0] index_i;
  input wire alarm_en_i;
  input wire rst_req_en_i;
  input wire [TIMER_W-1:0] alarm_timeout_i;
  input wire err_mode_i;
  input wire [TIMER_W-1:0] err_period_i;
  input wire [TIMER_W-1:0] err_min_i;
  input wire [TIMER_W-1:0] rst_timeout_i;
  input wire [ATTEMPT_W-1:0] rb_limit_i;
  input wire [PAIR_W-1:0] rb_spares_i;
  input wire [TIMER_W-1:0] rb_window_i;
  input wire [TIMER_W-1:0] rb_timeout_i;
  input wire lock_i;
  input wire [NUM_PROFILES*BUCKET_W-1:0] esc_threshold_i;
  input wire [NUM_PROFILES*TIMER_W-1:0] esc_leak_i;
  input wire [NUM_EVENTS-1:0] events_i;
  input wire [NUM_EVENTS-1:0] event_en_i;
  input wire [NUM_INT-1:0] intfault_i;
  input wire core_fatal_i;
  input wire core_asserted_i;
  input wire pin_i;
  input wire core_release_pending_i;
  input wire core_ack_seen_i;
  input wire core_alarm_armed_i;
  input wire core_alarm_pending_i;
  input wire [RST_STATE_W-1:0] core_rst_state_i;
  input wire [GLOBAL_STATE_W-1:0] global_state_i;
  input wire [NUM_PAIRS-1:0] pair_isolate_i;
  input wire [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state_i;
  input wire [NUM_PAIRS*ATTEMPT_W-1:0] pair_attempt_i;
  input wire [6:0] log_count_i;
  input wire [OVF_W-1:0] log_overflow_i;
  input wire log_head_valid_i;
  input wire [INDEX_W-1:0] log_head_index_i;
  input wire [SEV_W-1:0] log_head_sev_i;
  input wire log_head_esc_i;
  input wire [TS_W-1:0] log_head_ts_i;
  input wire ff_valid_i;
  input wire [INDEX_W-1:0] ff_index_i;
  input wire [SEV_W-1:0] ff_sev_i;
  input wire ff_esc_i;
  input wire [TS_W-1:0] ff_ts_i;
  input wire [NUM_FAULTS-1:0] fault_status_i;
  input wire [NUM_FAULTS-1:0] fault_level_i;
  input wire [NUM_FAULTS-1:0] inject_i;
  input wire [NUM_FAULTS*POL_W-1:0] policy_i;
  output wire [31:0] prdata_o;
  output wire parity_bad_o;

  reg  [     31:0] prdata_q;
  reg              parity_q;
  reg  [     31:0] misc_value;
  wire [     31:0] state_value;
  wire [     31:0] pair_state_value;
  wire [     31:0] pair_attempt_value;
  wire [     31:0] log_head_value;
  wire [     31:0] ff_info_value;
  wire [     31:0] prof_value;
  wire [     31:0] policy_value;
  wire [     31:0] prdata_d;

  wire [     31:0] status_words       [ 0:MAX_WORDS-1];
  wire [     31:0] inject_words       [ 0:MAX_WORDS-1];
  wire [     31:0] level_words        [ 0:MAX_WORDS-1];
  wire [POL_W-1:0] policy_words       [0:MAX_FAULTS-1];
  wire [POL_W-1:0] policy;

  // STATE
  assign state_value[STATE_FATAL_BIT] = core_fatal_i;
  assign state_value[STATE_ASSERTED_BIT] = core_asserted_i;
  assign state_value[STATE_PIN_BIT] = pin_i;
  assign state_value[STATE_RELEASE_BIT] = core_release_pending_i;
  assign state_value[STATE_ACK_SEEN_BIT] = core_ack_seen_i;
  assign state_value[STATE_ARMED_BIT] = core_alarm_armed_i;
  assign state_value[STATE_PENDING_BIT] = core_alarm_pending_i;
  assign state_value[STATE_RST_LSB-1:STATE_PENDING_BIT+1] = 0;
  assign state_value[STATE_RST_LSB+:RST_STATE_W] = core_rst_state_i;
  assign state_value[STATE_GLOBAL_LSB-1:STATE_RST_LSB+RST_STATE_W] = 0;
  assign state_value[STATE_GLOBAL_LSB+:GLOBAL_STATE_W] = global_state_i;
  assign state_value[STATE_ISOLATE_LSB-1:STATE_GLOBAL_LSB+GLOBAL_STATE_W] = 0;
  assign state_value[31:STATE_ISOLATE_LSB] = {
    {(32 - STATE_ISOLATE_LSB - NUM_PAIRS) {1'b0}}, pair_isolate_i
  };

  // per-pair fields, one nibble each
  genvar p;
  generate
    for (p = 0; p < 8; p = p + 1) begin : g_pair
      if (p < NUM_PAIRS) begin : g_used
        assign pair_state_value[4*p+:4]   = {1'b0, pair_state_i[p*PAIR_STATE_W+:PAIR_STATE_W]};
        assign pair_attempt_value[4*p+:4] = {1'b0, pair_attempt_i[p*ATTEMPT_W+:ATTEMPT_W]};
      end else begin : g_unused
        assign pair_state_value[4*p+:4]   = 4'd0;
        assign pair_attempt_value[4*p+:4] = 4'd0;
      end
    end
  endgenerate

  // log head and first fault, zero while empty
  assign log_head_value = log_head_valid_i ? {
    1'b1,
    {(ENTRY_VALID_BIT - ENTRY_ESC_BIT - 1) {1'b0}},
    log_head_esc_i,
    {(ENTRY_ESC_BIT - ENTRY_SEV_LSB - SEV_W) {1'b0}},
    log_head_sev_i,
    {(ENTRY_SEV_LSB - INDEX_W) {1'b0}},
    log_head_index_i
  } : 32'd0;

  assign ff_info_value = ff_valid_i ? {
    1'b1,
    {(ENTRY_VALID_BIT - ENTRY_ESC_BIT - 1) {1'b0}},
    ff_esc_i,
    {(ENTRY_ESC_BIT - ENTRY_SEV_LSB - SEV_W) {1'b0}},
    ff_sev_i,
    {(ENTRY_SEV_LSB - INDEX_W) {1'b0}},
    ff_index_i
  } : 32'd0;

  // escalation profile
  assign prof_value = {
    esc_leak_i[index_i[1:0]*TIMER_W+:TIMER_W],
    {(ESC_LEAK_LSB - BUCKET_W) {1'b0}},
    esc_threshold_i[index_i[1:0]*BUCKET_W+:BUCKET_W]
  };

  // small registers
  always @(*) begin
    misc_value = 32'd0;
    case (index_i[5:0])
      REG_ID[7:2]: misc_value = ID_VALUE;
      REG_PARAMS[7:2]: misc_value = PARAMS_VALUE;
      REG_CTRL[7:2]: begin
        misc_value[CTRL_ALARM_EN_BIT]   = alarm_en_i;
        misc_value[CTRL_RST_REQ_EN_BIT] = rst_req_en_i;
      end
      REG_ALARM_TIMEOUT[7:2]: misc_value[TIMER_W-1:0] = alarm_timeout_i;
      REG_ERR_CFG[7:2]: misc_value[0] = err_mode_i;
      REG_ERR_PERIOD[7:2]: misc_value[TIMER_W-1:0] = err_period_i;
      REG_ERR_MIN[7:2]: misc_value[TIMER_W-1:0] = err_min_i;
      REG_RST_TIMEOUT[7:2]: misc_value[TIMER_W-1:0] = rst_timeout_i;
      REG_RB_CFG[7:2]: begin
        misc_value[RB_LIMIT_LSB+:ATTEMPT_W] = rb_limit_i;
        misc_value[RB_SPARE_LSB+:PAIR_W]    = rb_spares_i;
      end
      REG_RB_WINDOW[7:2]: misc_value[TIMER_W-1:0] = rb_window_i;
      REG_RB_TIMEOUT[7:2]: misc_value[TIMER_W-1:0] = rb_timeout_i;
      REG_LOCK[7:2]: misc_value[0] = lock_i;
      REG_ESC_PROF0[7:2]: misc_value = prof_value;
      REG_ESC_PROF0[7:2] + 6'd1: misc_value = prof_value;
      REG_ESC_PROF0[7:2] + 6'd2: misc_value = prof_value;
      REG_ESC_PROF0[7:2] + 6'd3: misc_value = prof_value;
      REG_EVENTS[7:2]: misc_value[NUM_EVENTS-1:0] = events_i;
      REG_EVENT_EN[7:2]: misc_value[NUM_EVENTS-1:0] = event_en_i;
      REG_INTFAULT[7:2]: misc_value[NUM_INT-1:0] = intfault_i;
      REG_STATE[7:2]: misc_value = state_value;
      REG_PAIR_STATE[7:2]: misc_value = pair_state_value;
      REG_PAIR_ATTEMPT[7:2]: misc_value = pair_attempt_value;
      REG_LOG_STATUS[7:2]: misc_value[6:0] = log_count_i;
      REG_LOG_OVERFLOW[7:2]: misc_value = log_overflow_i;
      REG_LOG_HEAD[7:2]: misc_value = log_head_value;
      REG_LOG_HEAD_TS_LO[7:2]: misc_value = log_head_valid_i ? log_head_ts_i[31:0] : 32'd0;
      REG_LOG_HEAD_TS_HI[7:2]: misc_value = log_head_valid_i ? log_head_ts_i[63:32] : 32'd0;
      REG_FF_INFO[7:2]: misc_value = ff_info_value;
      REG_FF_TS_LO[7:2]: misc_value = ff_valid_i ? ff_ts_i[31:0] : 32'd0;
      REG_FF_TS_HI[7:2]: misc_value = ff_valid_i ? ff_ts_i[63:32] : 32'd0;
      default: misc_value = 32'd0;
    endcase
  end

  // per-fault words, padded to the largest build
  genvar k;
  genvar i;
  generate
    for (k = 0; k < MAX_WORDS; k = k + 1) begin : g_word
      if (32 * k + 32 <= NUM_FAULTS) begin : g_full
        assign status_words[k] = fault_status_i[32*k+:32];
        assign inject_words[k] = inject_i[32*k+:32];
        assign level_words[k]  = fault_level_i[32*k+:32];
      end else if (32 * k < NUM_FAULTS) begin : g_half
        assign status_words[k] = {16'd0, fault_status_i[32*k+:16]};
        assign inject_words[k] = {16'd0, inject_i[32*k+:16]};
        assign level_words[k]  = {16'd0, fault_level_i[32*k+:16]};
      end else begin : g_none
        assign status_words[k] = 32'd0;
        assign inject_words[k] = 32'd0;
        assign level_words[k]  = 32'd0;
      end
    end

    for (i = 0; i < MAX_FAULTS; i = i + 1) begin : g_policy
      if (i < NUM_FAULTS) begin : g_used
        assign policy_words[i] = policy_i[i*POL_W+:POL_W];
      end else begin : g_none
        assign policy_words[i] = {POL_W{1'b0}};
      end
    end
  endgenerate

  // policy word in register layout
  assign policy = policy_words[index_i];
  assign policy_value = {
    {(31 - POL_MODE_BIT) {1'b0}},
    policy[PK_MODE_BIT],
    policy[PK_FILTER_LSB+:FILTER_W],
    {(POL_FILTER_LSB - POL_PROFILE_LSB - PROFILE_W) {1'b0}},
    policy[PK_PROFILE_LSB+:PROFILE_W],
    {(POL_PROFILE_LSB - POL_PAIR_LSB - PAIR_W) {1'b0}},
    policy[PK_PAIR_LSB+:PAIR_W],
    {(POL_PAIR_LSB - POL_SEV_LSB - SEV_W) {1'b0}},
    policy[PK_SEV_LSB+:SEV_W]
  };

  // the selects are high only in cycle S of a mapped read, so the mux returns 0 otherwise
  assign prdata_d = ({32{rd_misc_i}} & misc_value) |
      ({32{rd_status_i}} & status_words[index_i[3:0]]) |
      ({32{rd_inject_i}} & inject_words[index_i[3:0]]) |
      ({32{rd_level_i}} & level_words[index_i[3:0]]) |
      ({32{rd_policy_i}} & policy_value);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= 32'd0;
      parity_q <= 1'b0;
    end else begin
      prdata_q <= prdata_d;
      parity_q <= ^prdata_d;
    end
  end

  assign prdata_o = prdata_q;
  assign parity_bad_o = ^{prdata_q, parity_q};

endmodule
