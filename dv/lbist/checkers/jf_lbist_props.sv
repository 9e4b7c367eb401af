module jf_lbist_props #(
    parameter int CHAIN_LEN_W = 10,
    parameter int PATTERN_W   = 20
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   gate_en,
    input logic                   scan_en,
    input logic                   test_mode,
    input logic                   iso,
    input logic                   cut_rst_n,
    input logic                   test_req,
    input logic                   ack_level,
    input logic [            2:0] state,
    input logic                   sample,
    input logic                   compact,
    input logic [  PATTERN_W-1:0] pattern_done,
    input logic [            4:0] shift_div,
    input logic [            3:0] se_settle,
    input logic [            2:0] capture,
    input logic [CHAIN_LEN_W-1:0] chain_len,
    input logic [  PATTERN_W-1:0] patterns,
    input logic [           23:0] quiesce_timeout,
    input logic                   state_upset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the CUT's reset pulses and the hand-back after a reset of jf_lbist, in
  // edges from the first edge at which rst_n is seen high
  localparam int RESET_PULSES = 16;
  localparam int BOOT_UNCLAMP = 3 + 17;
  localparam int BOOT_RELEASE = 3 + 32;

  // A CUT pulse at edge t is the gate enable of cycle t - 1, which the gate's
  // latch holds through the low phase before the edge.
  logic                 pulse;
  logic                 scan_en_prev;
  logic                 test_mode_prev;
  logic                 iso_prev;
  logic [          2:0] state_prev;
  logic                 test_req_prev;
  logic                 ack_level_prev;
  logic [PATTERN_W-1:0] pattern_done_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse             <= 1'b1;
      scan_en_prev      <= 1'b0;
      test_mode_prev    <= 1'b0;
      iso_prev          <= 1'b1;
      state_prev        <= LB_ST_IDLE;
      test_req_prev     <= 1'b0;
      ack_level_prev    <= 1'b0;
      pattern_done_prev <= '0;
    end else begin
      pulse             <= gate_en;
      scan_en_prev      <= scan_en;
      test_mode_prev    <= test_mode;
      iso_prev          <= iso;
      state_prev        <= state;
      test_req_prev     <= test_req;
      ack_level_prev    <= ack_level;
      pattern_done_prev <= pattern_done;
    end
  end

  // The properties assume no upset of the session state, as the proofs do,
  // so they stop at the first state fault until the next reset. Code 7 is
  // taken at once, because an upset to it changes the state a cycle before
  // the fault is flagged.
  logic upset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_seen <= 1'b0;
    end else if ((state_upset || state == 3'd7) && !upset_seen) begin
      upset_seen <= 1'b1;
      $display("jf_lbist_props: off after a state fault until reset");
    end
  end

  wire off = !rst_n || upset_seen || state_upset || state == 3'd7;

  /* verilator lint_off SYNCASYNCNET */

  // settle around the untimed controls: no pulse at the edge they change
  // and none at the SE_SETTLE edges after it
  wire controls_changed = {scan_en, test_mode, iso} != {scan_en_prev, test_mode_prev, iso_prev};
  logic [3:0] settle_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left <= '0;
    end else if (controls_changed) begin
      settle_left <= se_settle;
    end else if (settle_left != '0) begin
      settle_left <= settle_left - 1'b1;
    end
  end

  wire settling = controls_changed || settle_left != '0;

  p_settle :
  assert property (@(posedge clk) disable iff (off) !(settling && pulse))
  else $error("CUT pulse while the CUT controls settle (%0d edges left)", settle_left);

  // exactly one MISR word per shift pulse of an unload, taken the edge after
  // the pulse from the scan-out sample of the pulse edge, and none in the first
  // load, which runs while PATTERN_DONE is 0
  wire shift_enable = gate_en && scan_en && test_mode;
  wire shift_pulse = pulse && scan_en_prev && test_mode_prev;
  wire unload_pulse = shift_pulse && pattern_done_prev != '0;

  p_clock_off :
  assert property (@(posedge clk) disable iff (off)
      !(gate_en && (state == LB_ST_SETUP || state == LB_ST_COMPARE)))
  else $error("CUT clock enabled in state %0d", state);

  p_sample_on_pulse :
  assert property (@(posedge clk) disable iff (off) !sample || shift_enable)
  else $error("scan-out sampled without a shift pulse");

  p_sample_every_pulse :
  assert property (@(posedge clk) disable iff (off) !(shift_enable && state == LB_ST_TEST) || sample)
  else $error("shift pulse in TEST without a scan-out sample");

  p_compact_only_unload :
  assert property (@(posedge clk) disable iff (off) !compact || unload_pulse)
  else $error("MISR took a word without a shift pulse of an unload the edge before");

  p_compact_every_unload :
  assert property (@(posedge clk) disable iff (off) !(unload_pulse && state == LB_ST_TEST) || compact)
  else $error("MISR took no word for a shift pulse of an unload");

  // PATTERN_DONE is 0 in SETUP and counts each pattern on its last capture
  // pulse, and scan enable rises in TEST only after a capture
  wire  capture_pulse = pulse && !scan_en_prev && test_mode_prev;
  wire  scan_en_rise = scan_en && !scan_en_prev;
  logic captured;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured <= 1'b0;
    end else begin
      captured <= !scan_en && (captured || capture_pulse);
    end
  end

  p_pattern_done_setup :
  assert property (@(posedge clk) disable iff (off) state != LB_ST_SETUP || pattern_done == '0)
  else $error("PATTERN_DONE %0d in SETUP", pattern_done);

  p_pattern_done_step :
  assert property (@(posedge clk) disable iff (off)
      pattern_done == pattern_done_prev || state == LB_ST_SETUP ||
      (state_prev == LB_ST_TEST && capture_pulse && pattern_done == pattern_done_prev + 1'b1))
  else $error("PATTERN_DONE went from %0d to %0d", pattern_done_prev, pattern_done);

  p_pattern_done_limit :
  assert property (@(posedge clk) disable iff (off)
      !(state == LB_ST_SETUP || state == LB_ST_TEST || state == LB_ST_COMPARE) || pattern_done <= patterns)
  else $error("PATTERN_DONE %0d above PATTERNS %0d", pattern_done, patterns);

  p_rise_after_capture :
  assert property (@(posedge clk) disable iff (off)
      !(state == LB_ST_TEST && state_prev == LB_ST_TEST && scan_en_rise) || captured || capture_pulse)
  else $error("scan enable rose in TEST with no capture pulse since it fell");

  // a session ends in IDLE with the request low, REQUEST to RELEASE within
  // the time that the configuration gives, and RELEASE as soon as its settle
  // is over and the acknowledge is seen low
  localparam int AGE_W = 32;
  logic [AGE_W-1:0] age;
  logic [AGE_W-1:0] release_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age         <= '0;
      release_age <= '0;
    end else begin
      age         <= (state == LB_ST_IDLE) ? '0 : age + 1'b1;
      release_age <= (state == LB_ST_RELEASE) ? release_age + 1'b1 : '0;
    end
  end

  wire [AGE_W-1:0] settle = AGE_W'(se_settle);
  wire [AGE_W-1:0] loads = AGE_W'(patterns) + 1'b1;
  wire [AGE_W-1:0] load_time = AGE_W'(chain_len) * AGE_W'(shift_div);
  wire [AGE_W-1:0] test_time = settle + loads * load_time +
      AGE_W'(patterns) * (2 * settle + AGE_W'(capture) + 1) + 3;
  wire [AGE_W-1:0] quiesce = (quiesce_timeout == '0) ? 1 : AGE_W'(quiesce_timeout);
  wire [AGE_W-1:0] release_time = quiesce + test_time + settle + RESET_PULSES + 1;

  p_idle_no_request :
  assert property (@(posedge clk) disable iff (off) state != LB_ST_IDLE || !test_req)
  else $error("test_req_o high in IDLE");

  p_request_to_release :
  assert property (@(posedge clk) disable iff (off)
      !(state == LB_ST_RELEASE && state_prev != LB_ST_RELEASE) || age <= release_time)
  else $error("RELEASE entered %0d cycles after REQUEST, the limit is %0d", age, release_time);

  p_release_end :
  assert property (@(posedge clk) disable iff (off)
      !(state_prev == LB_ST_RELEASE && release_age > settle + 1 && !ack_level_prev) ||
      state == LB_ST_IDLE)
  else $error("RELEASE kept after its settle with the acknowledge seen low");

  // The session window runs from SETUP to RELEASE and opens only on the
  // acknowledge seen high with the request high. Outside it the CUT is in
  // functional mode, except in the hand-back after a reset of jf_lbist,
  // which ends where cut_rst_n_o first rises.
  wire in_window = state != LB_ST_IDLE && state != LB_ST_REQUEST;
  wire was_window = state_prev != LB_ST_IDLE && state_prev != LB_ST_REQUEST;
  logic handing_back;
  logic [5:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handing_back <= 1'b1;
      since_reset  <= '0;
    end else begin
      handing_back <= handing_back && !cut_rst_n;
      if (since_reset != '1) begin
        since_reset <= since_reset + 1'b1;
      end
    end
  end

  p_window_entry :
  assert property (@(posedge clk) disable iff (off)
      !(in_window && !was_window) ||
      (state == LB_ST_SETUP && state_prev == LB_ST_REQUEST && test_req_prev && ack_level_prev))
  else $error("state %0d entered from %0d without the acknowledge", state, state_prev);

  p_functional_outside :
  assert property (@(posedge clk) disable iff (off)
      in_window || handing_back || (!test_mode && !iso && cut_rst_n))
  else
    $error(
        "CUT controls test mode %0b, isolation %0b, reset %0b outside a session",
        test_mode,
        iso,
        !cut_rst_n
    );

  // hand-back after reset: clock on to edge 16, isolation off from edge 17,
  // clock off at edges 17 to 32 and the CUT's reset released at edge 32
  wire boot_clamped = since_reset < 6'(BOOT_UNCLAMP);
  wire boot_released = since_reset >= 6'(BOOT_RELEASE);

  p_boot_release :
  assert property (@(posedge clk) disable iff (off)
      !handing_back ||
      (cut_rst_n == boot_released && iso == boot_clamped && pulse == boot_clamped && !test_mode && !in_window))
  else
    $error(
        "hand-back after reset: edge %0d, isolation %0b, reset %0b, pulse %0b",
        32'(since_reset) - 3,
        iso,
        !cut_rst_n,
        pulse
    );

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jf_lbist jf_lbist_props #(
    .CHAIN_LEN_W(CHAIN_LEN_W),
    .PATTERN_W  (PATTERN_W)
) u_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .gate_en        (u_clock_gate.en_i),
    .scan_en        (cut_scan_en_o),
    .test_mode      (cut_test_mode_o),
    .iso            (cut_iso_o),
    .cut_rst_n      (cut_rst_n_o),
    .test_req       (test_req_o),
    .ack_level      (u_ctrl.u_ack_sync.level_o),
    .state          (state),
    .sample         (u_misr.sample_i),
    .compact        (u_misr.compact_i),
    .pattern_done   (pattern_done),
    .shift_div      (shift_div),
    .se_settle      (se_settle),
    .capture        (capture),
    .chain_len      (chain_len),
    .patterns       (patterns),
    .quiesce_timeout(quiesce_timeout),
    .state_upset    (int_fault[LB_INT_STATE_PARITY])
);
