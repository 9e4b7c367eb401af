module jf_cover_points #(
    parameter integer NUM_FAULTS = 256,
    parameter integer NUM_PAIRS  = 8
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pready,
    pslverr,
    lock,
    status_clear,
    enable,
    level_mode,
    occ,
    gated,
    code,
    fatal_req,
    int_occ,
    rec_occ,
    nospare,
    int_live,
    alarm_en,
    alarm_ack,
    alarm_armed,
    fatal_set,
    release_cmd,
    err_min,
    start,
    asserted,
    release_pending,
    seen,
    reload,
    event_set,
    clear_bits,
    events_we,
    intfault_we,
    drain_write,
    arrival,
    head_drop,
    arrival_drop,
    log_count,
    log_pop,
    overflow_clear,
    overflow_grew,
    ff_valid,
    ff_clear,
    pair_state,
    rb_ack_s,
    rb_window,
    rb_timeout,
    global_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS = (NUM_FAULTS + 31) / 32;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic pready;
  input logic pslverr;
  input logic lock;
  input logic [NUM_FAULTS-1:0] status_clear;
  input logic [NUM_FAULTS-1:0] enable;
  input logic [NUM_FAULTS-1:0] level_mode;
  input logic [NUM_FAULTS-1:0] occ;
  input logic [NUM_FAULTS-1:0] gated;
  input logic [NUM_FAULTS*CODE_W-1:0] code;
  input logic fatal_req;
  input logic int_occ;
  input logic [NUM_PAIRS-1:0] rec_occ;
  input logic nospare;
  input logic [NUM_INT-1:0] int_live;
  input logic alarm_en;
  input logic alarm_ack;
  input logic alarm_armed;
  input logic fatal_set;
  input logic release_cmd;
  input logic [TIMER_W-1:0] err_min;
  input logic start;
  input logic asserted;
  input logic release_pending;
  input logic seen;
  input logic reload;
  input logic [NUM_EVENTS-1:0] event_set;
  input logic [CLEAR_W-1:0] clear_bits;
  input logic events_we;
  input logic intfault_we;
  input logic drain_write;
  input logic arrival;
  input logic head_drop;
  input logic arrival_drop;
  input logic [6:0] log_count;
  input logic log_pop;
  input logic overflow_clear;
  input logic overflow_grew;
  input logic ff_valid;
  input logic ff_clear;
  input logic [NUM_PAIRS*PAIR_STATE_W-1:0] pair_state;
  input logic [NUM_PAIRS-1:0] rb_ack_s;
  input logic [TIMER_W-1:0] rb_window;
  input logic [TIMER_W-1:0] rb_timeout;
  input logic [GLOBAL_STATE_W-1:0] global_state;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic lock_covered(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr == REG_CTRL || addr == REG_ALARM_TIMEOUT || addr == REG_ERR_CFG) return 1'b1;
    if (addr == REG_ERR_PERIOD || addr == REG_ERR_MIN || addr == REG_RST_TIMEOUT) return 1'b1;
    if (addr == REG_RB_CFG || addr == REG_RB_WINDOW || addr == REG_RB_TIMEOUT) return 1'b1;
    if (addr == REG_TEST || addr == REG_EVENT_EN) return 1'b1;
    if (addr >= REG_ESC_PROF0 && addr < REG_ESC_PROF0 + 12'h10) return 1'b1;
    if (addr >= REG_INJECT0 && addr < REG_INJECT0 + 12'(4 * WORDS)) return 1'b1;
    if (addr >= REG_POLICY0 && addr - REG_POLICY0 < 12'(4 * NUM_FAULTS)) return 1'b1;
    return 1'b0;
  endfunction

  // writes completing on the next edge
  logic write_done;
  logic key_first;
  logic key_second;
  logic key_armed_q;

  assign write_done = psel && penable && pready && pwrite;
  assign key_first  = paddr == REG_KEY && pwdata == KEY_FIRST && !pslverr;
  assign key_second = paddr == REG_KEY && pwdata == KEY_SECOND && !pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_armed_q <= 1'b0;
    else if (write_done) key_armed_q <= key_first;
  end

  // occurrences classified on this cycle
  logic [NUM_FAULTS-1:0] occurred;
  logic [NUM_FAULTS-1:0] code_plain_int;
  logic [NUM_FAULTS-1:0] code_plain_rec;
  logic [NUM_FAULTS-1:0] code_plain_fatal;
  logic [NUM_FAULTS-1:0] code_esc_rec;
  logic [NUM_FAULTS-1:0] code_esc_fatal;

  for (genvar i = 0; i < NUM_FAULTS; i++) begin : g_fault
    logic [CODE_W-1:0] fault_code;
    assign fault_code = code[i*CODE_W+:CODE_W];
    assign occurred[i] = fault_code != '0;
    assign code_plain_int[i] = fault_code == {1'b0, SEV_INTERRUPT};
    assign code_plain_rec[i] = fault_code == {1'b0, SEV_RECOVERABLE};
    assign code_plain_fatal[i] = fault_code == {1'b0, SEV_FATAL};
    assign code_esc_rec[i] = fault_code == {1'b1, SEV_RECOVERABLE};
    assign code_esc_fatal[i] = fault_code == {1'b1, SEV_FATAL};
  end

  logic fatal_occurred;
  logic occurrence_tie;

  assign fatal_occurred = |(code_plain_fatal | code_esc_fatal);
  assign occurrence_tie = |(occurred & (occurred - 1'b1));

  // alarm expiry alone, told apart from the other fatal sources
  logic expiry;
  assign expiry = fatal_set && !fatal_req && !nospare && !(|int_live);

  // minimum assertion time, counted from the first copy's start
  logic [TIMER_W-1:0] min_count_q;
  logic release_ready;
  logic release_attempt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) min_count_q <= '0;
    else if (start) min_count_q <= TIMER_W'(1);
    else if (min_count_q != TIMER_MAX) min_count_q <= min_count_q + 1'b1;
  end

  assign release_ready = asserted && release_pending && seen && min_count_q >= err_min;

  // a release due on this edge, or a request written while every other condition holds
  assign release_attempt = !reload && (release_ready ||
      (release_cmd && asserted && seen && min_count_q >= err_min));

  // pair sequencers, handshake and window timers counted from the state codes
  logic [NUM_PAIRS-1:0] in_handshake;
  logic [NUM_PAIRS-1:0] turned_permanent;
  logic [NUM_PAIRS-1:0] complete_at_timeout;
  logic [NUM_PAIRS-1:0] occurrence_at_window_end;
  logic [7:0] state_seen;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic [PAIR_STATE_W-1:0] state;
    logic [PAIR_STATE_W-1:0] state_q;
    logic [TIMER_W-1:0] handshake_count;
    logic [TIMER_W-1:0] handshake_count_q;
    logic [TIMER_W-1:0] window_count;
    logic [TIMER_W-1:0] window_count_q;
    logic now_handshake;
    logic started;

    assign state = pair_state[p*PAIR_STATE_W+:PAIR_STATE_W];
    assign now_handshake = state == PAIR_RB_WAIT || state == PAIR_RB_REQ || state == PAIR_RB_DROP;

    // a start enters RB_WAIT or RB_REQ from anything but RB_WAIT
    assign started = (state == PAIR_RB_WAIT || state == PAIR_RB_REQ) &&
        (state_q == PAIR_ACTIVE || state_q == PAIR_OBSERVE || state_q == PAIR_RB_DROP);

    // counts of the current cycle, 1 on the cycle after the start or the completion
    always_comb begin
      if (started) handshake_count = TIMER_W'(1);
      else if (now_handshake) handshake_count = handshake_count_q + 1'b1;
      else handshake_count = '0;
      if (state == PAIR_OBSERVE && state_q != PAIR_OBSERVE) window_count = TIMER_W'(1);
      else if (state == PAIR_OBSERVE) window_count = window_count_q + 1'b1;
      else window_count = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= PAIR_ACTIVE;
        handshake_count_q <= '0;
        window_count_q <= '0;
      end else begin
        state_q <= state;
        handshake_count_q <= handshake_count;
        window_count_q <= window_count;
      end
    end

    assign in_handshake[p] = now_handshake;
    assign turned_permanent[p] = (state == PAIR_ISOLATED || state == PAIR_FAILED) &&
        state_q != PAIR_ISOLATED && state_q != PAIR_FAILED;
    assign complete_at_timeout[p] = state == PAIR_RB_DROP && !rb_ack_s[p] &&
        handshake_count >= rb_timeout;
    assign occurrence_at_window_end[p] = state == PAIR_OBSERVE && rec_occ[p] &&
        window_count >= rb_window;
  end

  always_comb begin
    state_seen = '0;
    for (int p = 0; p < NUM_PAIRS; p++) state_seen[pair_state[p*PAIR_STATE_W+:PAIR_STATE_W]] = 1'b1;
  end

  logic overflow_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) overflow_clear_q <= 1'b0;
    else overflow_clear_q <= overflow_clear;
  end

  // collisions
  cp_status_clear_set :
  cover property (|(status_clear & enable & (occ | (level_mode & gated))));

  cp_alarm_ack_expiry :
  cover property (alarm_en && alarm_armed && alarm_ack && expiry);

  cp_alarm_ack_interrupt :
  cover property (alarm_en && alarm_armed && alarm_ack && int_occ && !expiry);

  cp_release_fatal_request :
  cover property (release_attempt && fatal_req && fatal_occurred);

  cp_release_level_fatal :
  cover property (release_attempt && fatal_req && !fatal_occurred);

  cp_release_alarm_expiry :
  cover property (release_attempt && alarm_armed && expiry);

  cp_release_nospare :
  cover property (release_attempt && nospare);

  cp_release_internal :
  cover property (release_attempt && |int_live);

  cp_release_request_fatal_set :
  cover property (release_cmd && asserted && fatal_set);

  cp_release_request_released :
  cover property (release_cmd && !asserted);

  cp_reload_release :
  cover property (reload && release_ready);

  cp_locked_write :
  cover property (write_done && lock && lock_covered(paddr));

  cp_key_interrupted :
  cover property (write_done && lock && key_armed_q && !key_second);

  cp_event_clear_set :
  cover property (events_we && |(clear_bits[NUM_EVENTS-1:0] & event_set));

  cp_intfault_clear_live :
  cover property (intfault_we && |(clear_bits[NUM_INT-1:0] & int_live));

  cp_log_drain_pop_arrival :
  cover property (drain_write && log_pop && log_count != '0 && arrival);

  cp_overflow_clear_add :
  cover property (overflow_clear_q && overflow_grew);

  cp_first_fault_clear_capture :
  cover property (ff_clear && ff_valid && |occurred);

  cp_first_fault_tie :
  cover property ((!ff_valid || ff_clear) && occurrence_tie);

  cp_fifo_full_queue_full :
  cover property (head_drop && arrival_drop);

  cp_two_pairs_permanent :
  cover property (|(turned_permanent & (turned_permanent - 1'b1)));

  cp_recurrence_in_rollback :
  cover property (|(rec_occ & in_handshake));

  cp_complete_at_timeout :
  cover property (|complete_at_timeout);

  cp_occurrence_at_window_end :
  cover property (|occurrence_at_window_end);

  cp_ignore_at_classification :
  cover property (|(occ & ~enable));

  // pair and global states
  cp_pair_active :
  cover property (state_seen[PAIR_ACTIVE]);

  cp_pair_rb_wait :
  cover property (state_seen[PAIR_RB_WAIT]);

  cp_pair_rb_req :
  cover property (state_seen[PAIR_RB_REQ]);

  cp_pair_rb_drop :
  cover property (state_seen[PAIR_RB_DROP]);

  cp_pair_observe :
  cover property (state_seen[PAIR_OBSERVE]);

  cp_pair_isolated :
  cover property (state_seen[PAIR_ISOLATED]);

  cp_pair_failed :
  cover property (state_seen[PAIR_FAILED]);

  cp_global_normal :
  cover property (global_state == GLOBAL_NORMAL);

  cp_global_rollback :
  cover property (global_state == GLOBAL_ROLLBACK);

  cp_global_degraded :
  cover property (global_state == GLOBAL_DEGRADED);

  cp_global_degraded_rollback :
  cover property (global_state == GLOBAL_DEGRADED_ROLLBACK);

  cp_global_safe_failure :
  cover property (global_state == GLOBAL_SAFE_FAILURE);

  // classified severities, an escalated code never reads interrupt
  cp_interrupt :
  cover property (|code_plain_int);

  cp_recoverable :
  cover property (|code_plain_rec);

  cp_recoverable_escalated :
  cover property (|code_esc_rec);

  cp_fatal :
  cover property (|code_plain_fatal);

  cp_fatal_escalated :
  cover property (|code_esc_fatal);

endmodule
