module jf_lbist_cover #(
    parameter int NUM_CHAINS  = 32,
    parameter int CHAIN_LEN_W = 10,
    parameter int PATTERN_W   = 20
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pready,
    prdata,
    pslverr,
    cut_clk,
    cut_test_mode,
    cut_scan_en,
    test_ack,
    timeout,
    error,
    state,
    gate_copies,
    test_mode_copies,
    iso_copies,
    cut_rst_n_copies,
    hand_back_copies,
    hand_back_count_copies,
    phase_copies,
    scan_en_copies,
    irq_enable_bad,
    apb_write_bad,
    command_bad
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  `include "jf_lbist_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic pready;
  input logic [31:0] prdata;
  input logic pslverr;
  input logic cut_clk;
  input logic cut_test_mode;
  input logic cut_scan_en;
  input logic test_ack;
  input logic timeout;
  input logic error;
  input logic [LB_STATE_W-1:0] state;
  input logic [2:0] gate_copies;
  input logic [2:0] test_mode_copies;
  input logic [2:0] iso_copies;
  input logic [2:0] cut_rst_n_copies;
  input logic [5:0] hand_back_copies;
  input logic [14:0] hand_back_count_copies;
  input logic [8:0] phase_copies;
  input logic [2:0] scan_en_copies;
  input logic irq_enable_bad;
  input logic apb_write_bad;
  input logic command_bad;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [63:0] CHAIN_BITS = NUM_CHAINS == 64 ? '1 : (64'h1 << NUM_CHAINS) - 1;
  localparam logic [LB_STATE_W-1:0] STATE_UNUSED = 3'd7;
  localparam logic [31:0] CHAIN_LEN_MAX = (32'h1 << CHAIN_LEN_W) - 1;
  localparam logic [31:0] PATTERNS_MAX = (32'h1 << PATTERN_W) - 1;
  localparam logic [31:0] SHIFT_CFG_RESET = (32'(LB_RST_SHIFT_DIV) << LB_SHIFT_CFG_DIV_LSB)
      | (32'(LB_RST_SE_SETTLE) << LB_SHIFT_CFG_SETTLE_LSB)
      | (32'(LB_RST_CAPTURE) << LB_SHIFT_CFG_CAPTURE_LSB);

  // APB transfers that complete without an error
  logic write_done;
  logic read_done;

  assign write_done = psel && penable && pready && pwrite && !pslverr;
  assign read_done  = psel && penable && pready && !pwrite && !pslverr;

  logic abort_write;
  logic start_write;

  assign abort_write = write_done && paddr == LB_REG_CTRL && pwdata[LB_CTRL_ABORT_BIT];
  assign start_write = write_done && paddr == LB_REG_CTRL && pwdata[LB_CTRL_START_BIT];

  // previous levels, and the configuration as the accepted writes left it
  logic out_of_reset;
  logic [LB_STATE_W-1:0] state_prev;
  logic timeout_prev;
  logic error_prev;
  logic start_prev;
  logic [63:0] mask;
  logic [31:0] shift_cfg;
  logic [31:0] chain_len;
  logic [31:0] patterns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      state_prev <= LB_ST_IDLE;
      timeout_prev <= 1'b0;
      error_prev <= 1'b0;
      start_prev <= 1'b0;
      mask <= '0;
      shift_cfg <= SHIFT_CFG_RESET;
      chain_len <= LB_RST_CHAIN_LEN;
      patterns <= LB_RST_PATTERNS;
    end else begin
      out_of_reset <= 1'b1;
      state_prev   <= state;
      timeout_prev <= timeout;
      error_prev   <= error;
      start_prev   <= start_write;
      if (write_done && paddr == LB_REG_CHAIN_MASK_LO) mask[31:0] <= pwdata;
      if (write_done && paddr == LB_REG_CHAIN_MASK_HI) mask[63:32] <= pwdata;
      if (write_done && paddr == LB_REG_SHIFT_CFG) shift_cfg <= pwdata;
      if (write_done && paddr == LB_REG_CHAIN_LEN) chain_len <= pwdata & CHAIN_LEN_MAX;
      if (write_done && paddr == LB_REG_PATTERNS) patterns <= pwdata & PATTERNS_MAX;
    end
  end

  // A state is entered on the edge it first shows. IDLE counts only when a
  // session ends, not out of reset.
  logic moved;
  logic [7:0] entered;
  logic [7:0] left;

  assign moved = out_of_reset && state != state_prev;

  always_comb begin
    entered = '0;
    left = '0;
    if (moved) begin
      entered[state]   = 1'b1;
      left[state_prev] = 1'b1;
    end
  end

  logic timeout_rise;
  logic error_rise;
  logic timed_out;

  assign timeout_rise = out_of_reset && timeout && !timeout_prev;
  assign error_rise = out_of_reset && error && !error_prev;
  assign timed_out = left[LB_ST_REQUEST] && entered[LB_ST_IDLE];

  // every session state entered
  cp_enter_idle :
  cover property (entered[LB_ST_IDLE]);

  cp_enter_request :
  cover property (entered[LB_ST_REQUEST]);

  cp_enter_setup :
  cover property (entered[LB_ST_SETUP]);

  cp_enter_test :
  cover property (entered[LB_ST_TEST]);

  cp_enter_compare :
  cover property (entered[LB_ST_COMPARE]);

  cp_enter_reset :
  cover property (entered[LB_ST_RESET]);

  cp_enter_release :
  cover property (entered[LB_ST_RELEASE]);

  // the one code that is no state, a state fault even with its parity right
  cp_state_code_7 :
  cover property (state == STATE_UNUSED);

  // early exits
  cp_request_idle :
  cover property (left[LB_ST_REQUEST] && entered[LB_ST_IDLE]);

  cp_setup_reset :
  cover property (left[LB_ST_SETUP] && entered[LB_ST_RESET]);

  cp_test_reset :
  cover property (left[LB_ST_TEST] && entered[LB_ST_RESET]);

  // a session started by the period timer, with no START write
  cp_periodic_start :
  cover property (left[LB_ST_IDLE] && entered[LB_ST_REQUEST] && !start_prev);

  // every outcome, as STATUS shows it
  cp_outcome_pass :
  cover property (read_done && paddr == LB_REG_STATUS
                  && prdata[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W] == LB_OUT_PASS);

  cp_outcome_fail :
  cover property (read_done && paddr == LB_REG_STATUS
                  && prdata[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W] == LB_OUT_FAIL);

  cp_outcome_timeout :
  cover property (read_done && paddr == LB_REG_STATUS
                  && prdata[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W] == LB_OUT_TIMEOUT);

  cp_outcome_aborted :
  cover property (read_done && paddr == LB_REG_STATUS
                  && prdata[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W] == LB_OUT_ABORTED);

  // CTRL.ABORT accepted in every state
  cp_abort_idle :
  cover property (abort_write && state == LB_ST_IDLE);

  cp_abort_request :
  cover property (abort_write && state == LB_ST_REQUEST);

  cp_abort_setup :
  cover property (abort_write && state == LB_ST_SETUP);

  cp_abort_test :
  cover property (abort_write && state == LB_ST_TEST);

  cp_abort_compare :
  cover property (abort_write && state == LB_ST_COMPARE);

  cp_abort_reset :
  cover property (abort_write && state == LB_ST_RESET);

  cp_abort_release :
  cover property (abort_write && state == LB_ST_RELEASE);

  // the acknowledge dropped while the CUT is lent
  cp_ack_low_setup :
  cover property (!test_ack && state == LB_ST_SETUP);

  cp_ack_low_test :
  cover property (!test_ack && state == LB_ST_TEST);

  cp_ack_low_compare :
  cover property (!test_ack && state == LB_ST_COMPARE);

  // an internal fault seen in every state
  cp_error_idle :
  cover property (error_rise && state_prev == LB_ST_IDLE);

  cp_error_request :
  cover property (error_rise && state_prev == LB_ST_REQUEST);

  cp_error_setup :
  cover property (error_rise && state_prev == LB_ST_SETUP);

  cp_error_test :
  cover property (error_rise && state_prev == LB_ST_TEST);

  cp_error_compare :
  cover property (error_rise && state_prev == LB_ST_COMPARE);

  cp_error_reset :
  cover property (error_rise && state_prev == LB_ST_RESET);

  cp_error_release :
  cover property (error_rise && state_prev == LB_ST_RELEASE);

  // each internal fault, as INTFAULT shows it
  cp_fault_cfg_parity :
  cover property (read_done && paddr == LB_REG_INTFAULT && prdata[LB_INT_CFG_PARITY]);

  cp_fault_state_parity :
  cover property (read_done && paddr == LB_REG_INTFAULT && prdata[LB_INT_STATE_PARITY]);

  cp_fault_ack_sync :
  cover property (read_done && paddr == LB_REG_INTFAULT && prdata[LB_INT_ACK_SYNC]);

  cp_fault_reset_sync :
  cover property (read_done && paddr == LB_REG_INTFAULT && prdata[LB_INT_RESET_SYNC]);

  // timeout, and a periodic start refused, told apart by the state
  cp_timeout :
  cover property (timeout_rise && timed_out);

  cp_missed_periodic :
  cover property (timeout_rise && !timed_out);

  // a START refused
  cp_start_refused :
  cover property (start_write && state != LB_ST_IDLE);

  // a session compared with a masked chain
  cp_masked_chain :
  cover property (entered[LB_ST_COMPARE] && (mask & CHAIN_BITS) != 0);

  // sessions compared at the ends of the ranges
  logic compared;
  logic [LB_SHIFT_DIV_W-1:0] shift_div;
  logic [LB_SE_SETTLE_W-1:0] se_settle;

  assign compared  = entered[LB_ST_COMPARE];
  assign shift_div = shift_cfg[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W];
  assign se_settle = shift_cfg[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W];

  cp_chain_len_1 :
  cover property (compared && chain_len == 1);

  cp_chain_len_max :
  cover property (compared && chain_len == CHAIN_LEN_MAX);

  cp_patterns_1 :
  cover property (compared && patterns == 1);

  cp_shift_div_max :
  cover property (compared && shift_div == LB_SHIFT_DIV_W'(LB_SHIFT_DIV_MAX));

  // shortest and longest settle at the fastest shift
  cp_settle_1_div_2 :
  cover property (compared && se_settle == 1 && shift_div == LB_SHIFT_DIV_W'(LB_SHIFT_DIV_MIN));

  cp_settle_15_div_2 :
  cover property (compared && se_settle == 15 && shift_div == LB_SHIFT_DIV_W'(LB_SHIFT_DIV_MIN));

  // one copy of every voted group outvoted by the other two, copies a, b and c
  // from the top bits down
  function automatic logic split(logic [14:0] copies, int width);
    for (int i = 0; i < width; i++) begin
      if (copies[i] != copies[width+i] || copies[width+i] != copies[2*width+i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  cp_outvoted_gate :
  cover property (split(15'(gate_copies), 1));

  cp_outvoted_test_mode :
  cover property (split(15'(test_mode_copies), 1));

  cp_outvoted_iso :
  cover property (split(15'(iso_copies), 1));

  cp_outvoted_cut_rst_n :
  cover property (split(15'(cut_rst_n_copies), 1));

  cp_outvoted_hand_back :
  cover property (split(15'(hand_back_copies), 2));

  cp_outvoted_hand_back_count :
  cover property (split(15'(hand_back_count_copies), 5));

  cp_outvoted_phase :
  cover property (split(15'(phase_copies), 3));

  cp_outvoted_scan_en :
  cover property (split(15'(scan_en_copies), 1));

  // the parity sources added to the configuration's, each upset once
  cp_parity_irq_enable :
  cover property (irq_enable_bad);

  cp_parity_apb_write :
  cover property (apb_write_bad);

  cp_parity_command :
  cover property (command_bad);

  // Capture runs are counted at falling edges of clk from the CUT pulses of
  // the rising edge before. A pulse takes the levels that the falling edge
  // before it sampled, as the CUT's own flops do.
  logic pulse_seen;
  logic scan_en_last;
  logic test_mode_last;
  int unsigned capture_run;
  int unsigned capture_done;

  always @(posedge cut_clk) pulse_seen = 1'b1;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_seen = 1'b0;
      scan_en_last = 1'b0;
      test_mode_last = 1'b0;
      capture_run = 0;
      capture_done = 0;
    end else begin
      capture_done = 0;
      if (pulse_seen) begin
        if (!test_mode_last) capture_run = 0;
        else if (!scan_en_last) capture_run = capture_run + 1;
        else begin
          capture_done = capture_run;
          capture_run  = 0;
        end
      end
      pulse_seen = 1'b0;
      scan_en_last = cut_scan_en;
      test_mode_last = cut_test_mode;
    end
  end

  // every CAPTURE_PULSES value, as a run of capture pulses ended by a shift pulse
  cp_capture_1 :
  cover property (@(negedge clk) capture_done == 1);

  cp_capture_2 :
  cover property (@(negedge clk) capture_done == 2);

  cp_capture_3 :
  cover property (@(negedge clk) capture_done == 3);

  cp_capture_4 :
  cover property (@(negedge clk) capture_done == 4);

endmodule

bind jf_lbist jf_lbist_cover #(
    .NUM_CHAINS (NUM_CHAINS),
    .CHAIN_LEN_W(CHAIN_LEN_W),
    .PATTERN_W  (PATTERN_W)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .cut_clk(cut_clk_o),
    .cut_test_mode(cut_test_mode_o),
    .cut_scan_en(cut_scan_en_o),
    .test_ack(test_ack_i),
    .timeout(timeout_o),
    .error(error_o),
    .state(u_ctrl.state_q),
    .gate_copies({
      u_ctrl.u_gate.u_copy_a.value_q, u_ctrl.u_gate.u_copy_b.value_q, u_ctrl.u_gate.u_copy_c.value_q
    }),
    .test_mode_copies({
      u_ctrl.u_test_mode.u_copy_a.value_q,
      u_ctrl.u_test_mode.u_copy_b.value_q,
      u_ctrl.u_test_mode.u_copy_c.value_q
    }),
    .iso_copies({
      u_ctrl.u_iso.u_copy_a.value_q, u_ctrl.u_iso.u_copy_b.value_q, u_ctrl.u_iso.u_copy_c.value_q
    }),
    .cut_rst_n_copies({
      u_ctrl.u_cut_rst_n.u_copy_a.value_q,
      u_ctrl.u_cut_rst_n.u_copy_b.value_q,
      u_ctrl.u_cut_rst_n.u_copy_c.value_q
    }),
    .hand_back_copies({
      u_ctrl.u_hb.u_copy_a.value_q, u_ctrl.u_hb.u_copy_b.value_q, u_ctrl.u_hb.u_copy_c.value_q
    }),
    .hand_back_count_copies({
      u_ctrl.u_hb_count.u_copy_a.value_q,
      u_ctrl.u_hb_count.u_copy_b.value_q,
      u_ctrl.u_hb_count.u_copy_c.value_q
    }),
    .phase_copies({
      u_seq.u_phase.u_copy_a.value_q, u_seq.u_phase.u_copy_b.value_q, u_seq.u_phase.u_copy_c.value_q
    }),
    .scan_en_copies({
      u_seq.u_scan_en.u_copy_a.value_q,
      u_seq.u_scan_en.u_copy_b.value_q,
      u_seq.u_scan_en.u_copy_c.value_q
    }),
    .irq_enable_bad((^u_regs.irq_enable_q) != u_regs.parity_q[9]),
    .apb_write_bad((^{u_regs.wr_word_q, u_regs.wr_data_q}) != (^u_regs.wr_parity_q)),
    .command_bad((^{u_regs.start_cmd_q, u_regs.abort_cmd_q, u_regs.wr_q}) != u_regs.cmd_parity_q)
);
