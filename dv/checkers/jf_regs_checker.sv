module jf_regs_checker #(
    parameter int NUM_FAULTS = 256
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
    pslverr,
    prdata,
    irq_o,
    lock,
    events,
    event_en,
    commands,
    covered,
    parity_bad,
    cfg_parity_err,
    transfer_state_a,
    transfer_state_b,
    transfer_state_par
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_WORDS = (NUM_FAULTS + 31) / 32;
  localparam int COVERED_W = NUM_FAULTS * (POL_W + 1) + NUM_PROFILES * (TIMER_W + BUCKET_W) +
      NUM_EVENTS + 6 * TIMER_W + 10;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  input logic pready;
  input logic pslverr;
  input logic [31:0] prdata;
  input logic irq_o;
  input logic lock;
  input logic [NUM_EVENTS-1:0] events;
  input logic [NUM_EVENTS-1:0] event_en;
  input logic [NUM_FAULTS+NUM_PROFILES+5:0] commands;
  input logic [COVERED_W-1:0] covered;
  input logic parity_bad;
  input logic cfg_parity_err;
  input logic [1:0] transfer_state_a;
  input logic [1:0] transfer_state_b;
  input logic transfer_state_par;

  // lock-covered registers, decoded independently of the design
  function automatic logic is_covered(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (addr[1:0] != 2'b00) return 1'b0;
    if (word == REG_CTRL || word == REG_ALARM_TIMEOUT || word == REG_ERR_CFG) return 1'b1;
    if (word == REG_ERR_PERIOD || word == REG_ERR_MIN || word == REG_RST_TIMEOUT) return 1'b1;
    if (word == REG_RB_CFG || word == REG_RB_WINDOW || word == REG_RB_TIMEOUT) return 1'b1;
    if (word == REG_TEST || word == REG_EVENT_EN) return 1'b1;
    if (word >= REG_ESC_PROF0 && word < REG_ESC_PROF0 + 12'h10) return 1'b1;
    if (word >= REG_INJECT0 && word < REG_INJECT0 + 12'(4 * NUM_WORDS)) return 1'b1;
    if (word >= REG_POLICY0 && word - REG_POLICY0 < 12'(4 * NUM_FAULTS)) return 1'b1;
    return 1'b0;
  endfunction

  // own view of the transfer, cycle S of a write, cycles S and S + 1 of a read
  logic                 write_q;
  logic                 read_q;
  logic                 read_data_q;
  logic                 idle;
  logic                 start;
  logic [         11:0] addr_q;
  logic [         31:0] data_q;
  logic                 bad_request_q;
  logic                 locked_covered_q;

  // previous cycle
  logic                 past_valid;
  logic                 lock_past;
  logic                 irq_expected;
  logic                 parity_bad_past;
  logic                 violation_past;
  logic                 lock_write_past;
  logic                 unlock_write_past;
  logic [COVERED_W-1:0] covered_past;

  assign idle  = !(write_q || read_q || read_data_q);
  assign start = idle && psel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q           <= 1'b0;
      read_q            <= 1'b0;
      read_data_q       <= 1'b0;
      addr_q            <= '0;
      data_q            <= '0;
      bad_request_q     <= 1'b0;
      locked_covered_q  <= 1'b0;
      past_valid        <= 1'b0;
      lock_past         <= 1'b0;
      irq_expected      <= 1'b0;
      parity_bad_past   <= 1'b0;
      violation_past    <= 1'b0;
      lock_write_past   <= 1'b0;
      unlock_write_past <= 1'b0;
      covered_past      <= '0;
    end else begin
      write_q     <= start && pwrite;
      read_q      <= start && !pwrite;
      read_data_q <= read_q;
      if (start) begin
        addr_q <= paddr;
        data_q <= pwdata;
        bad_request_q <= paddr[1:0] != 2'b00 || (pwrite && (pstrb != 4'hF || !pprot[0]));
        locked_covered_q <= pwrite && lock && is_covered(paddr);
      end
      past_valid        <= 1'b1;
      lock_past         <= lock;
      irq_expected      <= |(events & event_en);
      parity_bad_past   <= parity_bad;
      violation_past    <= write_q && locked_covered_q;
      lock_write_past   <= write_q && !pslverr && addr_q == REG_LOCK;
      unlock_write_past <= write_q && !pslverr && addr_q == REG_KEY && data_q == KEY_SECOND;
      covered_past      <= covered;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // no response and no command while in reset
  a_reset_quiet :
  assert property (!rst_n |-> !pready && !pslverr && prdata == '0 && commands == '0);

  // the disable condition reads the asynchronous reset as a plain level
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // response timing: writes complete one edge after S, reads two
  a_ready_timing :
  assert property (pready == (write_q || read_data_q));

  a_error_needs_ready :
  assert property (pslverr |-> pready);

  a_data_needs_read :
  assert property (prdata != '0 |-> read_data_q);

  a_read_error_zero :
  assert property (read_data_q && pslverr |-> prdata == '0);

  a_bad_request :
  assert property ((write_q || read_data_q) && bad_request_q |-> pslverr);

  // master side: psel held from setup to the end of the access
  a_psel_held :
  assert property (psel && !(penable && pready) |=> psel);

  // controls held from setup to the end of the access
  a_controls_stable :
  assert property (psel && !(penable && pready) |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}));

  // penable only in the cycle after a setup cycle and until the access completes
  a_penable_needs_psel :
  assert property (penable |-> psel);

  a_penable_after_setup :
  assert property ($rose(penable) |-> $past(psel && !penable));

  a_access_follows_setup :
  assert property (psel && !penable |=> penable);

  a_penable_ends :
  assert property (penable && pready |=> !penable);

  // commands pulse only in cycle S of an accepted write
  a_command_accepted :
  assert property (commands != '0 |-> write_q && !pslverr);

  // lock
  a_locked_write_rejected :
  assert property (write_q && locked_covered_q |-> pslverr);

  a_locked_write_flagged :
  assert property (past_valid && violation_past |-> events[EV_LOCK_VIOLATION]);

  a_locked_stable :
  assert property (past_valid && lock_past |-> covered == covered_past);

  a_lock_rise :
  assert property (past_valid && lock && !lock_past |-> lock_write_past);

  a_lock_fall :
  assert property (past_valid && !lock && lock_past |-> unlock_write_past);

  // interrupt and parity detector
  a_irq :
  assert property (irq_o == irq_expected);

  a_parity_detector :
  assert property (cfg_parity_err == parity_bad_past);

  // transfer state copies, hold only while no upset is injected
  a_transfer_copies :
  assert property (transfer_state_a == transfer_state_b && transfer_state_par == ^transfer_state_a);

  // idle except in a write's response cycle and a read's two cycles
  a_transfer_state :
  assert property (transfer_state_a == (write_q ? 2'd1 : read_q ? 2'd2 : read_data_q ? 2'd3 : 2'd0));

  c_locked_write :
  cover property (write_q && locked_covered_q);

  c_unlock :
  cover property (past_valid && !lock && lock_past);

  c_read_error :
  cover property (read_data_q && pslverr);

endmodule
