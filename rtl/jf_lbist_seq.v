module jf_lbist_seq #(
    parameter integer CHAIN_LEN_W = 10,
    parameter integer PATTERN_W   = 20
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [            4:0] shift_div_i,
    input  wire [            3:0] se_settle_i,
    input  wire [            2:0] capture_i,
    input  wire [CHAIN_LEN_W-1:0] chain_len_i,
    input  wire [  PATTERN_W-1:0] patterns_i,
    input  wire                   start_i,
    input  wire                   stop_i,
    output wire                   clk_en_o,
    output wire                   scan_en_o,
    output wire                   prpg_step_o,
    output wire                   sample_o,
    output wire                   compact_o,
    output wire                   done_o,
    output wire [  PATTERN_W-1:0] pattern_done_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 5;

  reg  [    COUNT_W-1:0] count_q;
  reg  [CHAIN_LEN_W-1:0] bits_q;
  reg                    unload_q;
  reg                    final_q;
  reg  [  PATTERN_W-1:0] patterns_q;
  reg                    clk_en_q;
  reg                    step_q;
  reg                    sample_q;
  reg                    compact_q;

  reg  [   LB_SEQ_W-1:0] phase_d;
  reg                    scan_en_d;
  reg  [    COUNT_W-1:0] count_d;
  reg  [CHAIN_LEN_W-1:0] bits_d;
  reg                    unload_d;
  reg  [  PATTERN_W-1:0] patterns_d;
  reg                    window_d;

  wire [   LB_SEQ_W-1:0] phase_q;
  wire                   scan_en_q;
  wire [    COUNT_W-1:0] div_last;
  wire [    COUNT_W-1:0] settle_count;
  wire [    COUNT_W-1:0] settle_last;
  wire [    COUNT_W-1:0] capture_last;
  wire                   count_end;
  wire                   load_end;
  wire                   running;

  // counts run down to zero from these
  assign div_last = shift_div_i - 1'b1;
  assign settle_count = {1'b0, se_settle_i};
  assign settle_last = settle_count - 1'b1;
  assign capture_last = {2'b00, capture_i} - 1'b1;

  // An upset that leaves the phase idle, done or unused reads as done, so a
  // session in TEST ends and compares instead of waiting for ever.
  assign running = (phase_q == LB_SEQ_SETUP) | (phase_q == LB_SEQ_SHIFT) | (phase_q == LB_SEQ_SETTLE_CAPTURE) |
      (phase_q == LB_SEQ_CAPTURE) | (phase_q == LB_SEQ_SETTLE_SHIFT);

  assign count_end = (count_q == {COUNT_W{1'b0}});
  assign load_end = count_end & (bits_q == {CHAIN_LEN_W{1'b0}});

  // next phase
  always @(*) begin
    phase_d    = phase_q;
    count_d    = count_q - 1'b1;
    bits_d     = bits_q;
    unload_d   = unload_q;
    patterns_d = patterns_q;
    window_d   = 1'b0;

    case (phase_q)
      LB_SEQ_SETUP: begin
        if (count_end) begin
          phase_d  = LB_SEQ_SHIFT;
          count_d  = div_last;
          bits_d   = chain_len_i - 1'b1;
          window_d = 1'b1;
        end
      end

      LB_SEQ_SHIFT: begin
        if (load_end && final_q) begin
          phase_d = LB_SEQ_DONE;
          count_d = count_q;
        end else if (load_end) begin
          phase_d = LB_SEQ_SETTLE_CAPTURE;
          count_d = settle_last;
        end else if (count_end) begin
          count_d  = div_last;
          bits_d   = bits_q - 1'b1;
          window_d = 1'b1;
        end
      end

      LB_SEQ_SETTLE_CAPTURE: begin
        if (count_end) begin
          phase_d = LB_SEQ_CAPTURE;
          count_d = capture_last;
        end
      end

      LB_SEQ_CAPTURE: begin
        if (count_end) begin
          phase_d    = LB_SEQ_SETTLE_SHIFT;
          count_d    = settle_count;
          patterns_d = patterns_q + 1'b1;
        end
      end

      LB_SEQ_SETTLE_SHIFT: begin
        if (count_end) begin
          phase_d  = LB_SEQ_SHIFT;
          count_d  = div_last;
          bits_d   = chain_len_i - 1'b1;
          unload_d = 1'b1;
          window_d = 1'b1;
        end
      end

      default: begin
        count_d = count_q;
      end
    endcase

    if (start_i) begin
      phase_d    = LB_SEQ_SETUP;
      count_d    = settle_count;
      unload_d   = 1'b0;
      patterns_d = {PATTERN_W{1'b0}};
      window_d   = 1'b0;
    end else if (stop_i) begin
      phase_d  = LB_SEQ_IDLE;
      count_d  = count_q;
      window_d = 1'b0;
    end
  end

  // Scan enable rises one edge after SETUP or the settle after capture is
  // entered, which is one edge after the last pulse, and falls as the settle
  // before capture is entered. A stop keeps it for one edge, so it falls
  // together with test mode.
  always @(*) begin
    case (phase_q)
      LB_SEQ_SETUP:        scan_en_d = 1'b1;
      LB_SEQ_SHIFT:        scan_en_d = (phase_d != LB_SEQ_SETTLE_CAPTURE);
      LB_SEQ_SETTLE_SHIFT: scan_en_d = 1'b1;
      LB_SEQ_DONE:         scan_en_d = 1'b1;
      default:             scan_en_d = 1'b0;
    endcase

    if (stop_i) begin
      scan_en_d = scan_en_q & (phase_q != LB_SEQ_IDLE);
    end
  end

  // phase and scan enable, three voted copies each
  jf_lbist_tmr #(
      .WIDTH(LB_SEQ_W),
      .RESET(LB_SEQ_IDLE)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (phase_d),
      .q_o  (phase_q)
  );

  jf_lbist_tmr #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_scan_en (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (scan_en_d),
      .q_o  (scan_en_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= {COUNT_W{1'b0}};
      bits_q     <= {CHAIN_LEN_W{1'b0}};
      unload_q   <= 1'b0;
      final_q    <= 1'b0;
      patterns_q <= {PATTERN_W{1'b0}};
    end else begin
      count_q    <= count_d;
      bits_q     <= bits_d;
      unload_q   <= unload_d;
      patterns_q <= patterns_d;
      // compared a cycle ahead, it is read at least one settle later
      final_q    <= (patterns_q == patterns_i);
    end
  end

  // The pulse takes the first cycle of its window, the PRPG step and the
  // compaction the second, one cycle behind the sample.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en_q  <= 1'b0;
      step_q    <= 1'b0;
      sample_q  <= 1'b0;
      compact_q <= 1'b0;
    end else begin
      clk_en_q <= window_d | (phase_d == LB_SEQ_CAPTURE);
      step_q <= sample_q & ~stop_i;
      sample_q <= window_d;
      compact_q <= sample_q & unload_q & ~stop_i;
    end
  end

  assign clk_en_o       = clk_en_q;
  assign scan_en_o      = scan_en_q;
  assign prpg_step_o    = step_q;
  assign sample_o       = sample_q;
  assign compact_o      = compact_q;
  assign done_o         = ((phase_q == LB_SEQ_SHIFT) & load_end & final_q) | ~running;
  assign pattern_done_o = patterns_q;

endmodule
