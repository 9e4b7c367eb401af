module jf_regs_apb #(
    parameter integer NUM_FAULTS = 256,
    parameter integer NUM_PAIRS  = 8
) (
    clk,
    rst_n,
    psel,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    privileged_i,
    err_cfg_open_i,
    pready_o,
    pslverr_o,
    wr_data_o,
    index_o,
    we_ctrl_o,
    we_alarm_timeout_o,
    we_err_cfg_o,
    we_err_period_o,
    we_err_min_o,
    we_rst_timeout_o,
    we_rb_cfg_o,
    we_rb_window_o,
    we_rb_timeout_o,
    we_test_parity_o,
    we_event_en_o,
    we_events_o,
    we_intfault_o,
    we_inject_o,
    we_policy_o,
    lock_violation_o,
    lock_o,
    lock_bad_o,
    control_bad_o,
    cmd_esc_restart_o,
    cmd_alarm_ack_o,
    cmd_release_o,
    cmd_test_mismatch_o,
    cmd_log_pop_o,
    cmd_ff_clear_o,
    cmd_ovf_clear_o,
    cmd_status_clear_o,
    rd_misc_o,
    rd_status_o,
    rd_inject_o,
    rd_level_o,
    rd_policy_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NUM_WORDS = (NUM_FAULTS + 31) / 32;
  localparam integer WORD_W = 10;
  localparam integer ADDR_INDEX_W = 9;

  // transfer states
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] APB_IDLE = 2'd0;
  localparam [STATE_W-1:0] APB_WRITE = 2'd1;
  localparam [STATE_W-1:0] APB_READ_WAIT = 2'd2;
  localparam [STATE_W-1:0] APB_READ_DATA = 2'd3;

  // one parity bit covers every flop that reloads each cycle
  localparam integer CONTROL_W = STATE_W + 32 + ADDR_INDEX_W + NUM_PROFILES + NUM_FAULTS + 33;

  localparam [PAIR_W:0] PAIR_COUNT = NUM_PAIRS[PAIR_W:0];
  localparam [WORD_W-1:0] POLICY_COUNT = NUM_FAULTS[WORD_W-1:0];
  localparam [4:0] WORD_COUNT = NUM_WORDS[4:0];
  localparam [TIMER_W-1:0] WINDOW_MIN = MIN_RB_WINDOW[TIMER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire privileged_i;
  input wire err_cfg_open_i;
  output wire pready_o;
  output wire pslverr_o;
  output wire [31:0] wr_data_o;
  output wire [ADDR_INDEX_W-1:0] index_o;
  output wire we_ctrl_o;
  output wire we_alarm_timeout_o;
  output wire we_err_cfg_o;
  output wire we_err_period_o;
  output wire we_err_min_o;
  output wire we_rst_timeout_o;
  output wire we_rb_cfg_o;
  output wire we_rb_window_o;
  output wire we_rb_timeout_o;
  output wire we_test_parity_o;
  output wire we_event_en_o;
  output wire we_events_o;
  output wire we_intfault_o;
  output wire we_inject_o;
  output wire we_policy_o;
  output wire lock_violation_o;
  output wire lock_o;
  output wire lock_bad_o;
  output wire control_bad_o;
  output wire [NUM_PROFILES-1:0] cmd_esc_restart_o;
  output wire cmd_alarm_ack_o;
  output wire cmd_release_o;
  output wire cmd_test_mismatch_o;
  output wire cmd_log_pop_o;
  output wire cmd_ff_clear_o;
  output wire cmd_ovf_clear_o;
  output wire [NUM_FAULTS-1:0] cmd_status_clear_o;
  output wire rd_misc_o;
  output wire rd_status_o;
  output wire rd_inject_o;
  output wire rd_level_o;
  output wire rd_policy_o;

  reg  [     STATE_W-1:0] state_q;
  reg  [     STATE_W-1:0] state_d;
  reg                     state_par_q;
  wire [     STATE_W-1:0] state_b;
  wire                    state_bad;
  wire [     STATE_W-1:0] state;
  reg                     pready_q;
  reg                     pslverr_q;
  reg  [            31:0] wr_data_q;
  reg  [ADDR_INDEX_W-1:0] index_q;
  reg                     read_bad_q;
  reg                     key_armed_q;

  reg                     we_ctrl_q;
  reg                     we_alarm_timeout_q;
  reg                     we_err_cfg_q;
  reg                     we_err_period_q;
  reg                     we_err_min_q;
  reg                     we_rst_timeout_q;
  reg                     we_rb_cfg_q;
  reg                     we_rb_window_q;
  reg                     we_rb_timeout_q;
  reg                     we_test_parity_q;
  reg                     we_event_en_q;
  reg                     we_events_q;
  reg                     we_intfault_q;
  reg                     we_inject_q;
  reg                     we_policy_q;
  reg                     we_lock_q;
  reg                     unlock_q;
  reg                     lock_violation_q;

  reg  [NUM_PROFILES-1:0] cmd_esc_restart_q;
  reg                     cmd_alarm_ack_q;
  reg                     cmd_release_q;
  reg                     cmd_test_mismatch_q;
  reg                     cmd_log_pop_q;
  reg                     cmd_ff_clear_q;
  reg                     cmd_ovf_clear_q;
  reg  [  NUM_FAULTS-1:0] cmd_status_clear_q;

  reg                     rd_misc_q;
  reg                     rd_status_q;
  reg                     rd_inject_q;
  reg                     rd_level_q;
  reg                     rd_policy_q;

  wire                    start;
  wire                    start_write;
  wire                    start_read;
  wire [      WORD_W-1:0] word;
  wire [      WORD_W-1:0] policy_offset;
  wire                    aligned;
  wire [     TIMER_W-1:0] timer;
  wire                    timer_zero;
  wire                    lock_q;

  wire                    sel_id;
  wire                    sel_params;
  wire                    sel_ctrl;
  wire                    sel_alarm_timeout;
  wire                    sel_alarm_ack;
  wire                    sel_err_cfg;
  wire                    sel_err_period;
  wire                    sel_err_min;
  wire                    sel_err_release;
  wire                    sel_rst_timeout;
  wire                    sel_rb_cfg;
  wire                    sel_rb_window;
  wire                    sel_rb_timeout;
  wire                    sel_test;
  wire                    sel_lock;
  wire                    sel_key;
  wire                    sel_prof;
  wire                    sel_events;
  wire                    sel_event_en;
  wire                    sel_intfault;
  wire                    sel_state;
  wire                    sel_pair_state;
  wire                    sel_pair_attempt;
  wire                    sel_log_status;
  wire                    sel_log_overflow;
  wire                    sel_log_head;
  wire                    sel_log_head_ts_lo;
  wire                    sel_log_head_ts_hi;
  wire                    sel_log_pop;
  wire                    sel_ff_info;
  wire                    sel_ff_ts_lo;
  wire                    sel_ff_ts_hi;
  wire                    sel_status;
  wire                    sel_inject;
  wire                    sel_level;
  wire                    sel_policy;
  wire                    sel_misc;
  wire                    sel_read_only;
  wire                    sel_covered;

  wire                    mapped;
  wire                    bad_range;
  wire                    bad_asserted;
  wire                    locked_write;
  wire                    write_bad;
  wire                    write_ok;
  wire                    key_first;
  wire                    key_second;

  wire                    pready_d;
  wire                    pslverr_d;
  wire [            31:0] wr_data_d;
  wire [ADDR_INDEX_W-1:0] index_d;
  wire                    read_bad_d;
  wire                    we_ctrl_d;
  wire                    we_alarm_timeout_d;
  wire                    we_err_cfg_d;
  wire                    we_err_period_d;
  wire                    we_err_min_d;
  wire                    we_rst_timeout_d;
  wire                    we_rb_cfg_d;
  wire                    we_rb_window_d;
  wire                    we_rb_timeout_d;
  wire                    we_test_parity_d;
  wire                    we_event_en_d;
  wire                    we_events_d;
  wire                    we_intfault_d;
  wire                    we_inject_d;
  wire                    we_policy_d;
  wire                    we_lock_d;
  wire                    unlock_d;
  wire                    lock_violation_d;
  wire [NUM_PROFILES-1:0] cmd_esc_restart_d;
  wire                    cmd_alarm_ack_d;
  wire                    cmd_release_d;
  wire                    cmd_test_mismatch_d;
  wire                    cmd_log_pop_d;
  wire                    cmd_ff_clear_d;
  wire                    cmd_ovf_clear_d;
  wire [  NUM_FAULTS-1:0] cmd_status_clear_d;
  wire                    rd_misc_d;
  wire                    rd_status_d;
  wire                    rd_inject_d;
  wire                    rd_level_d;
  wire                    rd_policy_d;
  wire                    key_armed_d;
  wire [   CONTROL_W-1:0] control_d;
  wire [   CONTROL_W-1:0] control_q;
  reg                     control_parity_q;

  // The transfer state has a second copy without parity, used whenever the
  // first fails its own parity, so an upset of either copy changes no transfer.
  assign state_bad = state_par_q ^ (^state_q);
  assign state = state_bad ? state_b : state_q;

  // second copy in an instance of its own, so synthesis cannot merge it
  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(STATE_W)
  ) u_state_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (state_d),
      .q_o  (state_b)
  );

  assign start = (state == APB_IDLE) & psel;
  assign start_write = start & pwrite;
  assign start_read = start & ~pwrite;

  // address decode
  assign word = paddr[11:2];
  assign aligned = paddr[1:0] == 2'b00;
  assign policy_offset = word - REG_POLICY0[11:2];

  assign sel_id = word == REG_ID[11:2];
  assign sel_params = word == REG_PARAMS[11:2];
  assign sel_ctrl = word == REG_CTRL[11:2];
  assign sel_alarm_timeout = word == REG_ALARM_TIMEOUT[11:2];
  assign sel_alarm_ack = word == REG_ALARM_ACK[11:2];
  assign sel_err_cfg = word == REG_ERR_CFG[11:2];
  assign sel_err_period = word == REG_ERR_PERIOD[11:2];
  assign sel_err_min = word == REG_ERR_MIN[11:2];
  assign sel_err_release = word == REG_ERR_RELEASE[11:2];
  assign sel_rst_timeout = word == REG_RST_TIMEOUT[11:2];
  assign sel_rb_cfg = word == REG_RB_CFG[11:2];
  assign sel_rb_window = word == REG_RB_WINDOW[11:2];
  assign sel_rb_timeout = word == REG_RB_TIMEOUT[11:2];
  assign sel_test = word == REG_TEST[11:2];
  assign sel_lock = word == REG_LOCK[11:2];
  assign sel_key = word == REG_KEY[11:2];
  assign sel_prof = word[WORD_W-1:2] == REG_ESC_PROF0[11:4];
  assign sel_events = word == REG_EVENTS[11:2];
  assign sel_event_en = word == REG_EVENT_EN[11:2];
  assign sel_intfault = word == REG_INTFAULT[11:2];
  assign sel_state = word == REG_STATE[11:2];
  assign sel_pair_state = word == REG_PAIR_STATE[11:2];
  assign sel_pair_attempt = word == REG_PAIR_ATTEMPT[11:2];
  assign sel_log_status = word == REG_LOG_STATUS[11:2];
  assign sel_log_overflow = word == REG_LOG_OVERFLOW[11:2];
  assign sel_log_head = word == REG_LOG_HEAD[11:2];
  assign sel_log_head_ts_lo = word == REG_LOG_HEAD_TS_LO[11:2];
  assign sel_log_head_ts_hi = word == REG_LOG_HEAD_TS_HI[11:2];
  assign sel_log_pop = word == REG_LOG_POP[11:2];
  assign sel_ff_info = word == REG_FF_INFO[11:2];
  assign sel_ff_ts_lo = word == REG_FF_TS_LO[11:2];
  assign sel_ff_ts_hi = word == REG_FF_TS_HI[11:2];
  assign sel_status = (word[WORD_W-1:4] == REG_STATUS0[11:6]) & ({1'b0, word[3:0]} < WORD_COUNT);
  assign sel_inject = (word[WORD_W-1:4] == REG_INJECT0[11:6]) & ({1'b0, word[3:0]} < WORD_COUNT);
  assign sel_level = (word[WORD_W-1:4] == REG_LEVEL0[11:6]) & ({1'b0, word[3:0]} < WORD_COUNT);
  assign sel_policy = (word >= REG_POLICY0[11:2]) & (policy_offset < POLICY_COUNT);

  assign sel_misc = sel_id | sel_params | sel_ctrl | sel_alarm_timeout | sel_alarm_ack |
      sel_err_cfg | sel_err_period | sel_err_min | sel_err_release | sel_rst_timeout |
      sel_rb_cfg | sel_rb_window | sel_rb_timeout | sel_test | sel_lock | sel_key | sel_prof |
      sel_events | sel_event_en | sel_intfault | sel_state | sel_pair_state | sel_pair_attempt |
      sel_log_status | sel_log_overflow | sel_log_head | sel_log_head_ts_lo |
      sel_log_head_ts_hi | sel_log_pop | sel_ff_info | sel_ff_ts_lo | sel_ff_ts_hi;

  assign sel_read_only = sel_id | sel_params | sel_state | sel_pair_state | sel_pair_attempt |
      sel_log_status | sel_log_head | sel_log_head_ts_lo | sel_log_head_ts_hi | sel_ff_ts_lo |
      sel_ff_ts_hi | sel_level;

  assign sel_covered = sel_ctrl | sel_alarm_timeout | sel_err_cfg | sel_err_period |
      sel_err_min | sel_rst_timeout | sel_rb_cfg | sel_rb_window | sel_rb_timeout | sel_test |
      sel_prof | sel_event_en | sel_inject | sel_policy;

  assign mapped = aligned & (sel_misc | sel_status | sel_inject | sel_level | sel_policy);

  // field ranges
  assign timer = pwdata[TIMER_W-1:0];
  assign timer_zero = timer == {TIMER_W{1'b0}};
  assign bad_range = (sel_alarm_timeout & timer_zero) |
      (sel_err_period & (timer_zero | timer[0])) |
      (sel_rst_timeout & timer_zero) |
      (sel_rb_cfg & (pwdata[RB_LIMIT_LSB+:ATTEMPT_W] == {ATTEMPT_W{1'b0}})) |
      (sel_rb_cfg & ({1'b0, pwdata[RB_SPARE_LSB+:PAIR_W]} >= PAIR_COUNT)) |
      (sel_rb_window & (timer < WINDOW_MIN)) |
      (sel_rb_timeout & timer_zero) |
      (sel_policy & ({1'b0, pwdata[POL_PAIR_LSB+:PAIR_W]} >= PAIR_COUNT));

  assign bad_asserted = (sel_err_cfg | sel_err_period) & ~err_cfg_open_i;
  assign locked_write = aligned & sel_covered & lock_q;

  // write response
  assign write_bad = ~mapped | sel_read_only | (pstrb != 4'hF) | ~privileged_i | bad_range |
      bad_asserted | locked_write;
  assign write_ok = start_write & ~write_bad;

  // key sequence, disarmed by every write, armed only by an accepted first key
  assign key_first = aligned & sel_key & (pwdata == KEY_FIRST);
  assign key_second = aligned & sel_key & (pwdata == KEY_SECOND) & key_armed_q;

  // status clears and profile restarts
  genvar k;
  generate
    for (k = 0; k < NUM_WORDS; k = k + 1) begin : g_clear
      localparam integer BITS = (NUM_FAULTS - 32 * k) < 32 ? (NUM_FAULTS - 32 * k) : 32;
      wire hit;

      assign hit = write_ok & sel_status & (word[3:0] == k);
      assign cmd_status_clear_d[32*k+:BITS] = {BITS{hit}} & pwdata[BITS-1:0];
    end

    for (k = 0; k < NUM_PROFILES; k = k + 1) begin : g_restart
      assign cmd_esc_restart_d[k] = write_ok & sel_prof & (word[1:0] == k);
    end
  endgenerate

  // next state of the transfer, strobe and command flops
  assign pready_d = start_write | (state == APB_READ_WAIT);
  assign pslverr_d = (start_write & write_bad) | ((state == APB_READ_WAIT) & read_bad_q);
  assign wr_data_d = pwdata;
  assign index_d = paddr[10:2];
  assign read_bad_d = start_read & ~mapped;
  assign we_ctrl_d = write_ok & sel_ctrl;
  assign we_alarm_timeout_d = write_ok & sel_alarm_timeout;
  assign we_err_cfg_d = write_ok & sel_err_cfg;
  assign we_err_period_d = write_ok & sel_err_period;
  assign we_err_min_d = write_ok & sel_err_min;
  assign we_rst_timeout_d = write_ok & sel_rst_timeout;
  assign we_rb_cfg_d = write_ok & sel_rb_cfg;
  assign we_rb_window_d = write_ok & sel_rb_window;
  assign we_rb_timeout_d = write_ok & sel_rb_timeout;
  assign we_test_parity_d = write_ok & sel_test & pwdata[TEST_PARITY_BIT];
  assign we_event_en_d = write_ok & sel_event_en;
  assign we_events_d = write_ok & sel_events;
  assign we_intfault_d = write_ok & sel_intfault;
  assign we_inject_d = write_ok & sel_inject;
  assign we_policy_d = write_ok & sel_policy;
  assign we_lock_d = write_ok & sel_lock;
  assign unlock_d = write_ok & key_second;
  assign lock_violation_d = start_write & locked_write;
  assign cmd_alarm_ack_d = write_ok & sel_alarm_ack;
  assign cmd_release_d = write_ok & sel_err_release;
  assign cmd_test_mismatch_d = write_ok & sel_test & pwdata[TEST_MISMATCH_BIT];
  assign cmd_log_pop_d = write_ok & sel_log_pop;
  assign cmd_ff_clear_d = write_ok & sel_ff_info;
  assign cmd_ovf_clear_d = write_ok & sel_log_overflow;
  assign rd_misc_d = start_read & aligned & sel_misc;
  assign rd_status_d = start_read & aligned & sel_status;
  assign rd_inject_d = start_read & aligned & sel_inject;
  assign rd_level_d = start_read & aligned & sel_level;
  assign rd_policy_d = start_read & aligned & sel_policy;
  assign key_armed_d = start_write ? key_first & ~write_bad : key_armed_q;

  // transfer state
  always @(*) begin
    case (state)
      APB_IDLE:      state_d = start ? (pwrite ? APB_WRITE : APB_READ_WAIT) : APB_IDLE;
      APB_WRITE:     state_d = APB_IDLE;
      APB_READ_WAIT: state_d = APB_READ_DATA;
      APB_READ_DATA: state_d = APB_IDLE;
      default:       state_d = APB_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= APB_IDLE;
      state_par_q <= 1'b0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      wr_data_q   <= 32'd0;
      index_q     <= {ADDR_INDEX_W{1'b0}};
      read_bad_q  <= 1'b0;
      key_armed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      state_par_q <= ^state_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      wr_data_q <= wr_data_d;
      index_q <= index_d;
      read_bad_q <= read_bad_d;
      key_armed_q <= key_armed_d;
    end
  end

  // write strobes and commands, high in cycle S
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_ctrl_q           <= 1'b0;
      we_alarm_timeout_q  <= 1'b0;
      we_err_cfg_q        <= 1'b0;
      we_err_period_q     <= 1'b0;
      we_err_min_q        <= 1'b0;
      we_rst_timeout_q    <= 1'b0;
      we_rb_cfg_q         <= 1'b0;
      we_rb_window_q      <= 1'b0;
      we_rb_timeout_q     <= 1'b0;
      we_test_parity_q    <= 1'b0;
      we_event_en_q       <= 1'b0;
      we_events_q         <= 1'b0;
      we_intfault_q       <= 1'b0;
      we_inject_q         <= 1'b0;
      we_policy_q         <= 1'b0;
      we_lock_q           <= 1'b0;
      unlock_q            <= 1'b0;
      lock_violation_q    <= 1'b0;
      cmd_esc_restart_q   <= {NUM_PROFILES{1'b0}};
      cmd_alarm_ack_q     <= 1'b0;
      cmd_release_q       <= 1'b0;
      cmd_test_mismatch_q <= 1'b0;
      cmd_log_pop_q       <= 1'b0;
      cmd_ff_clear_q      <= 1'b0;
      cmd_ovf_clear_q     <= 1'b0;
      cmd_status_clear_q  <= {NUM_FAULTS{1'b0}};
    end else begin
      we_ctrl_q <= we_ctrl_d;
      we_alarm_timeout_q <= we_alarm_timeout_d;
      we_err_cfg_q <= we_err_cfg_d;
      we_err_period_q <= we_err_period_d;
      we_err_min_q <= we_err_min_d;
      we_rst_timeout_q <= we_rst_timeout_d;
      we_rb_cfg_q <= we_rb_cfg_d;
      we_rb_window_q <= we_rb_window_d;
      we_rb_timeout_q <= we_rb_timeout_d;
      we_test_parity_q <= we_test_parity_d;
      we_event_en_q <= we_event_en_d;
      we_events_q <= we_events_d;
      we_intfault_q <= we_intfault_d;
      we_inject_q <= we_inject_d;
      we_policy_q <= we_policy_d;
      we_lock_q <= we_lock_d;
      unlock_q <= unlock_d;
      lock_violation_q <= lock_violation_d;
      cmd_esc_restart_q <= cmd_esc_restart_d;
      cmd_alarm_ack_q <= cmd_alarm_ack_d;
      cmd_release_q <= cmd_release_d;
      cmd_test_mismatch_q <= cmd_test_mismatch_d;
      cmd_log_pop_q <= cmd_log_pop_d;
      cmd_ff_clear_q <= cmd_ff_clear_d;
      cmd_ovf_clear_q <= cmd_ovf_clear_d;
      cmd_status_clear_q <= cmd_status_clear_d;
    end
  end

  // read select, decoded at S for the read mux
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_misc_q   <= 1'b0;
      rd_status_q <= 1'b0;
      rd_inject_q <= 1'b0;
      rd_level_q  <= 1'b0;
      rd_policy_q <= 1'b0;
    end else begin
      rd_misc_q   <= rd_misc_d;
      rd_status_q <= rd_status_d;
      rd_inject_q <= rd_inject_d;
      rd_level_q  <= rd_level_d;
      rd_policy_q <= rd_policy_d;
    end
  end

  // parity of the control flops, from their next state
  assign control_d = {
    state_d,
    pready_d,
    pslverr_d,
    wr_data_d,
    index_d,
    read_bad_d,
    key_armed_d,
    we_ctrl_d,
    we_alarm_timeout_d,
    we_err_cfg_d,
    we_err_period_d,
    we_err_min_d,
    we_rst_timeout_d,
    we_rb_cfg_d,
    we_rb_window_d,
    we_rb_timeout_d,
    we_test_parity_d,
    we_event_en_d,
    we_events_d,
    we_intfault_d,
    we_inject_d,
    we_policy_d,
    we_lock_d,
    unlock_d,
    lock_violation_d,
    cmd_esc_restart_d,
    cmd_alarm_ack_d,
    cmd_release_d,
    cmd_test_mismatch_d,
    cmd_log_pop_d,
    cmd_ff_clear_d,
    cmd_ovf_clear_d,
    cmd_status_clear_d,
    rd_misc_d,
    rd_status_d,
    rd_inject_d,
    rd_level_d,
    rd_policy_d
  };
  assign control_q = {
    state_q,
    pready_q,
    pslverr_q,
    wr_data_q,
    index_q,
    read_bad_q,
    key_armed_q,
    we_ctrl_q,
    we_alarm_timeout_q,
    we_err_cfg_q,
    we_err_period_q,
    we_err_min_q,
    we_rst_timeout_q,
    we_rb_cfg_q,
    we_rb_window_q,
    we_rb_timeout_q,
    we_test_parity_q,
    we_event_en_q,
    we_events_q,
    we_intfault_q,
    we_inject_q,
    we_policy_q,
    we_lock_q,
    unlock_q,
    lock_violation_q,
    cmd_esc_restart_q,
    cmd_alarm_ack_q,
    cmd_release_q,
    cmd_test_mismatch_q,
    cmd_log_pop_q,
    cmd_ff_clear_q,
    cmd_ovf_clear_q,
    cmd_status_clear_q,
    rd_misc_q,
    rd_status_q,
    rd_inject_q,
    rd_level_q,
    rd_policy_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_parity_q <= 1'b0;
    end else begin
      control_parity_q <= ^control_d;
    end
  end

  assign control_bad_o = (^{control_q, control_parity_q}) | state_bad | (state_q != state_b);

  // lock, a one-bit word whose parity is its copy
  jf_regs_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_lock (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_lock_q | unlock_q),
      .d_i   (we_lock_q),
      .flip_i(1'b0),
      .q_o   (lock_q),
      .bad_o (lock_bad_o)
  );

  assign pready_o            = pready_q;
  assign pslverr_o           = pslverr_q;
  assign wr_data_o           = wr_data_q;
  assign index_o             = index_q;
  assign we_ctrl_o           = we_ctrl_q;
  assign we_alarm_timeout_o  = we_alarm_timeout_q;
  assign we_err_cfg_o        = we_err_cfg_q;
  assign we_err_period_o     = we_err_period_q;
  assign we_err_min_o        = we_err_min_q;
  assign we_rst_timeout_o    = we_rst_timeout_q;
  assign we_rb_cfg_o         = we_rb_cfg_q;
  assign we_rb_window_o      = we_rb_window_q;
  assign we_rb_timeout_o     = we_rb_timeout_q;
  assign we_test_parity_o    = we_test_parity_q;
  assign we_event_en_o       = we_event_en_q;
  assign we_events_o         = we_events_q;
  assign we_intfault_o       = we_intfault_q;
  assign we_inject_o         = we_inject_q;
  assign we_policy_o         = we_policy_q;
  assign lock_violation_o    = lock_violation_q;
  assign lock_o              = lock_q;
  assign cmd_esc_restart_o   = cmd_esc_restart_q;
  assign cmd_alarm_ack_o     = cmd_alarm_ack_q;
  assign cmd_release_o       = cmd_release_q;
  assign cmd_test_mismatch_o = cmd_test_mismatch_q;
  assign cmd_log_pop_o       = cmd_log_pop_q;
  assign cmd_ff_clear_o      = cmd_ff_clear_q;
  assign cmd_ovf_clear_o     = cmd_ovf_clear_q;
  assign cmd_status_clear_o  = cmd_status_clear_q;
  assign rd_misc_o           = rd_misc_q;
  assign rd_status_o         = rd_status_q;
  assign rd_inject_o         = rd_inject_q;
  assign rd_level_o          = rd_level_q;
  assign rd_policy_o         = rd_policy_q;

endmodule
