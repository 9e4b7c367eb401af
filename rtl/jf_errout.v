module jf_errout (
    clk,
    rst_n,
    fatal_i,
    fatal_set_i,
    seen_i,
    mode_i,
    period_i,
    min_i,
    release_cmd_i,
    reload_i,
    release_o,
    start_o,
    asserted_o,
    release_pending_o,
    pin_o,
    state_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STATE_W = 2 + TIMER_W + TIMER_W + 2;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};
  localparam [TIMER_W-1:0] TIMER_ONE = {{(TIMER_W - 1) {1'b0}}, 1'b1};
  localparam MODE_STATIC = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire fatal_i;
  input wire fatal_set_i;
  input wire seen_i;
  input wire mode_i;
  // the period is even, so its bit 0 is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIMER_W-1:0] period_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TIMER_W-1:0] min_i;
  input wire release_cmd_i;
  input wire reload_i;
  output wire release_o;
  output wire start_o;
  output wire asserted_o;
  output wire release_pending_o;
  output wire pin_o;
  output wire [STATE_W-1:0] state_o;

  reg                asserted_q;
  reg                relp_q;
  reg  [TIMER_W-1:0] min_count_q;
  reg  [TIMER_W-1:0] toggle_count_q;
  reg                phase_q;
  reg                pin_q;

  reg                asserted_d;
  reg                relp_d;
  reg  [TIMER_W-1:0] min_count_d;
  reg  [TIMER_W-1:0] toggle_count_d;
  reg                phase_d;
  reg                pin_d;

  wire               release_now;
  wire               start;
  wire [TIMER_W-1:0] half_last;
  wire [TIMER_W-1:0] min_count_inc;

  // release decision
  assign release_now = asserted_q & relp_q & (min_count_q >= min_i) & seen_i & ~fatal_set_i & ~reload_i;

  // a reload that finds the pin released is an assertion start
  assign start = (reload_i | ((asserted_q | fatal_i) & ~release_now)) & ~asserted_q;

  assign half_last = {1'b0, period_i[TIMER_W-1:1]} - TIMER_ONE;
  assign min_count_inc = (min_count_q == TIMER_MAX) ? min_count_q : min_count_q + TIMER_ONE;

  always @* begin
    asserted_d = (asserted_q | fatal_i) & ~release_now;
    min_count_d = start ? TIMER_ONE : min_count_inc;
    relp_d = ~release_now & ~fatal_set_i & (relp_q | (release_cmd_i & asserted_q));
    pin_d = ~asserted_q & ((mode_i == MODE_STATIC) | phase_q);

    // toggle timer
    if (release_now | asserted_q) begin
      toggle_count_d = {TIMER_W{1'b0}};
      phase_d = 1'b1;
    end else if (toggle_count_q >= half_last) begin
      toggle_count_d = {TIMER_W{1'b0}};
      phase_d = ~phase_q;
    end else begin
      toggle_count_d = toggle_count_q + TIMER_ONE;
      phase_d = phase_q;
    end

    // mismatch reload
    if (reload_i) begin
      asserted_d = 1'b1;
      relp_d = 1'b0;
      min_count_d = TIMER_ONE;
      toggle_count_d = {TIMER_W{1'b0}};
      phase_d = 1'b1;
      pin_d = 1'b0;
    end
  end

  // the pin powers up asserted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asserted_q <= 1'b1;
      relp_q <= 1'b0;
      min_count_q <= {TIMER_W{1'b0}};
      toggle_count_q <= {TIMER_W{1'b0}};
      phase_q <= 1'b1;
      pin_q <= 1'b0;
    end else begin
      asserted_q <= asserted_d;
      relp_q <= relp_d;
      min_count_q <= min_count_d;
      toggle_count_q <= toggle_count_d;
      phase_q <= phase_d;
      pin_q <= pin_d;
    end
  end

  assign release_o = release_now;
  assign start_o = start;
  assign asserted_o = asserted_q;
  assign release_pending_o = relp_q;
  assign pin_o = pin_q;
  assign state_o = {asserted_q, relp_q, min_count_q, toggle_count_q, phase_q, pin_q};

endmodule
