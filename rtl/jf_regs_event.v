module jf_regs_event (
    clk,
    rst_n,
    clear_i,
    we_events_i,
    we_intfault_i,
    event_en_i,
    lock_violation_i,
    int_occ_i,
    rb_done_i,
    rb_isolated_i,
    log_count_i,
    log_overflow_grew_i,
    core_rst_done_i,
    core_rst_timeout_i,
    int_live_i,
    events_o,
    intfault_o,
    irq_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [CLEAR_W-1:0] clear_i;
  input wire we_events_i;
  input wire we_intfault_i;
  input wire [NUM_EVENTS-1:0] event_en_i;
  input wire lock_violation_i;
  input wire int_occ_i;
  input wire rb_done_i;
  input wire rb_isolated_i;
  input wire [6:0] log_count_i;
  input wire log_overflow_grew_i;
  input wire core_rst_done_i;
  input wire core_rst_timeout_i;
  input wire [NUM_INT-1:0] int_live_i;
  output wire [NUM_EVENTS-1:0] events_o;
  output wire [NUM_INT-1:0] intfault_o;
  output wire irq_o;
  output wire parity_bad_o;

  reg  [NUM_EVENTS-1:0] events_q;
  reg  [   NUM_INT-1:0] intfault_q;
  reg                   irq_q;
  reg                   parity_q;
  wire [NUM_EVENTS-1:0] events_d;
  wire [   NUM_INT-1:0] intfault_d;
  wire                  irq_d;
  wire [NUM_EVENTS-1:0] event_set;
  wire [NUM_EVENTS-1:0] event_clear;
  wire [   NUM_INT-1:0] intfault_clear;

  // event sources
  assign event_set[EV_INTERRUPT]      = int_occ_i;
  assign event_set[EV_RB_DONE]        = rb_done_i;
  assign event_set[EV_PAIR_ISOLATED]  = rb_isolated_i;
  assign event_set[EV_LOG_NOT_EMPTY]  = |log_count_i;
  assign event_set[EV_LOG_OVERFLOW]   = log_overflow_grew_i;
  assign event_set[EV_LOCK_VIOLATION] = lock_violation_i;
  assign event_set[EV_RST_DONE]       = core_rst_done_i;
  assign event_set[EV_RST_TIMEOUT]    = core_rst_timeout_i;
  assign event_set[EV_INTERNAL]       = |int_live_i;

  assign event_clear                  = {NUM_EVENTS{we_events_i}} & clear_i[NUM_EVENTS-1:0];
  assign intfault_clear               = {NUM_INT{we_intfault_i}} & clear_i[NUM_INT-1:0];

  // sticky bits, a set wins over a clear
  assign events_d                     = event_set | (events_q & ~event_clear);
  assign intfault_d                   = int_live_i | (intfault_q & ~intfault_clear);
  assign irq_d                        = |(events_q & event_en_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q   <= {NUM_EVENTS{1'b0}};
      intfault_q <= {NUM_INT{1'b0}};
      irq_q      <= 1'b0;
      parity_q   <= 1'b0;
    end else begin
      events_q   <= events_d;
      intfault_q <= intfault_d;
      irq_q      <= irq_d;
      parity_q   <= ^{events_d, intfault_d, irq_d};
    end
  end

  assign events_o     = events_q;
  assign intfault_o   = intfault_q;
  assign irq_o        = irq_q;
  assign parity_bad_o = ^{events_q, intfault_q, irq_q, parity_q};

endmodule
