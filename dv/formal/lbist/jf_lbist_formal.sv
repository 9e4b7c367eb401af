module jf_lbist_formal #(
    parameter bit FREE_RESET = 1'b0,
    parameter bit BOUND      = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        test_ack_i,
    input logic [ 7:0] cut_scan_out_i
);

  `include "jf_lbist_defs.vh"

  localparam int NUM_CHAINS = 8;
  localparam int CHAIN_LEN_W = 6;
  localparam int PATTERN_W = 8;

  // limits of the configuration, the system and the proof
  localparam int SHIFT_DIV_MAX = BOUND ? 3 : LB_SHIFT_DIV_MAX;
  localparam int SE_SETTLE_MAX = BOUND ? 2 : 15;
  localparam int CAPTURE_MAX = BOUND ? 2 : LB_CAPTURE_MAX;
  localparam int CHAIN_LEN_MAX = BOUND ? 2 : 63;
  localparam int PATTERNS_MAX = BOUND ? 2 : 255;
  localparam int PERIOD_MAX = 12;
  localparam int QUIESCE_MAX = 8;
  localparam int ACK_FALL = 2;

  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq_o;
  logic        cut_clk_o;
  logic        cut_test_mode_o;
  logic        cut_scan_en_o;
  logic [ 7:0] cut_scan_in_o;
  logic        cut_iso_o;
  logic        cut_rst_n_o;
  logic        test_req_o;
  logic        fail_o;
  logic        timeout_o;
  logic        error_o;

  jf_lbist #(
      .NUM_CHAINS (NUM_CHAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq_o          (irq_o),
      .cut_clk_o      (cut_clk_o),
      .cut_test_mode_o(cut_test_mode_o),
      .cut_scan_en_o  (cut_scan_en_o),
      .cut_scan_in_o  (cut_scan_in_o),
      .cut_scan_out_i (cut_scan_out_i),
      .cut_iso_o      (cut_iso_o),
      .cut_rst_n_o    (cut_rst_n_o),
      .test_req_o     (test_req_o),
      .test_ack_i     (test_ack_i),
      .fail_o         (fail_o),
      .timeout_o      (timeout_o),
      .error_o        (error_o)
  );

  // Reset in the first step only, or with FREE_RESET also in any later step.
  // BOUND starts instead from any IDLE state that the prove task's
  // properties allow, without reset, because every session starts in IDLE.
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (FREE_RESET) begin
      assume (!first || !rst_n);
    end else if (BOUND) begin
      assume (rst_n);
    end else begin
      assume (rst_n == !first);
    end
  end

  if (BOUND) begin : g_start
    always @* begin
      if (first) begin
        assume (u_dut.state == LB_ST_IDLE && !test_req_o && u_dut.u_seq.phase_q == LB_SEQ_IDLE);
        assume (!u_dut.u_ctrl.state_fault && !u_dut.u_props.state_upset && !u_dut.u_props.upset_seen);
      end
    end
  end

  // The register file's outputs are cut in the sby file and given back here
  // as software may set them: fields in range and held from the cycle after
  // IDLE is left until IDLE is entered again, because a configuration write
  // is refused while the block is busy. Writes that stop periodic sessions
  // are the exception: PERIODIC may fall and PERIOD may go to 0 at any time.
  wire [2:0] state = u_dut.state;

  logic [127:0] config_prev;
  logic periodic_prev;
  logic [31:0] period_prev;
  logic [2:0] state_prev = LB_ST_IDLE;
  wire [127:0] config_now = {
    u_dut.quiesce_timeout,
    u_dut.shift_div,
    u_dut.se_settle,
    u_dut.capture,
    u_dut.chain_len,
    u_dut.patterns,
    u_dut.chain_mask,
    u_dut.seed,
    u_dut.signature
  };

  always @(posedge clk) begin
    config_prev   <= config_now;
    periodic_prev <= u_dut.periodic;
    period_prev   <= u_dut.period;
    state_prev    <= state;
  end

  always @* begin
    assume (u_dut.shift_div >= LB_SHIFT_DIV_MIN && u_dut.shift_div <= SHIFT_DIV_MAX);
    assume (u_dut.se_settle >= LB_SE_SETTLE_MIN && u_dut.se_settle <= SE_SETTLE_MAX);
    assume (u_dut.capture >= LB_CAPTURE_MIN && u_dut.capture <= CAPTURE_MAX);
    assume (u_dut.chain_len != '0 && u_dut.chain_len <= CHAIN_LEN_MAX);
    assume (u_dut.patterns != '0 && u_dut.patterns <= PATTERNS_MAX);
    if (BOUND) begin
      assume (u_dut.period <= PERIOD_MAX);
      assume (u_dut.quiesce_timeout <= QUIESCE_MAX);
    end
    if (!first && state_prev != LB_ST_IDLE) begin
      assume (config_now == config_prev);
      assume (!u_dut.periodic || periodic_prev);
      assume (u_dut.period == period_prev || u_dut.period == '0);
    end
  end

  // The system lowers test_ack_i so that the synchronizer's first flops
  // sample it low no later than ACK_FALL edges after test_req_o falls, and
  // keeps it low while test_req_o is low.
  logic [3:0] request_low = '0;
  always @(posedge clk) begin
    if (test_req_o) request_low <= '0;
    else if (request_low != 4'hF) request_low <= request_low + 1'b1;
  end

  // With that, a session with no state fault ends within the bound of the
  // specification, from the edge REQUEST is entered to the edge IDLE is
  // entered: T + TT + max(2S + NR + 3, S + NR + A + 4).
  localparam int NR = 16;
  wire [31:0] quiesce = (u_dut.quiesce_timeout == '0) ? 1 : 32'(u_dut.quiesce_timeout);
  wire [31:0] settle = 32'(u_dut.se_settle);
  wire [31:0] test_time = settle + (32'(u_dut.patterns) + 1) * 32'(u_dut.chain_len) * 32'(u_dut.shift_div) +
      32'(u_dut.patterns) * (2 * settle + 32'(u_dut.capture) + 1) + 3;
  wire [31:0] hand_back = (2 * settle + NR + 3 > settle + NR + ACK_FALL + 4) ? 2 * settle + NR + 3 :
      settle + NR + ACK_FALL + 4;
  wire [31:0] session_bound = quiesce + test_time + hand_back;

  if (BOUND) begin : g_bound
    always @* begin
      if (!test_req_o && request_low >= ACK_FALL - 1) begin
        assume (!test_ack_i);
      end
      if (rst_n && !first) begin
        p_session_bound : assert (u_dut.u_props.age <= session_bound);
      end
    end
  end

  // Invariants of the sequencer that make the properties inductive. Its
  // counts stay within the configuration, and a capture comes only while
  // patterns remain.
  wire [2:0] phase = u_dut.u_seq.phase_q;
  wire [4:0] seq_count = u_dut.u_seq.count_q;
  wire in_session = state == LB_ST_SETUP || state == LB_ST_TEST || state == LB_ST_COMPARE;

  always @* begin
    if (rst_n && !first) begin
      p_seq_idle : assert (in_session || phase == LB_SEQ_IDLE);
      p_seq_patterns : assert (phase == LB_SEQ_IDLE || u_dut.pattern_done <= u_dut.patterns);
      p_seq_capture_left :
      assert (!(phase == LB_SEQ_SETTLE_CAPTURE || phase == LB_SEQ_CAPTURE) || u_dut.pattern_done < u_dut.patterns);
      p_seq_final :
      assert (phase != LB_SEQ_SHIFT || !u_dut.u_seq.final_q ||
                            u_dut.pattern_done == u_dut.patterns);
      p_seq_shift_count : assert (phase != LB_SEQ_SHIFT || seq_count < u_dut.shift_div);
      p_seq_shift_bits : assert (phase != LB_SEQ_SHIFT || u_dut.u_seq.bits_q < u_dut.chain_len);
      p_seq_capture_count : assert (phase != LB_SEQ_CAPTURE || seq_count < 5'(u_dut.capture));
      p_seq_settle_count :
      assert (!(phase == LB_SEQ_SETUP || phase == LB_SEQ_SETTLE_CAPTURE || phase == LB_SEQ_SETTLE_SHIFT) ||
              seq_count <= 5'(u_dut.se_settle));
      p_seq_valid : assert (phase <= LB_SEQ_DONE);
    end
  end

  // reachability
  always @* begin
    if (rst_n && !first) begin
      c_timeout : cover (state == LB_ST_IDLE && state_prev == LB_ST_REQUEST);
      c_unload : cover (u_dut.u_misr.compact_i && u_dut.pattern_done == 8'd3);
      c_abort_test : cover (state == LB_ST_RESET && state_prev == LB_ST_TEST);
      c_session_end :
      cover (state == LB_ST_IDLE && state_prev == LB_ST_RELEASE && u_dut.outcome == LB_OUT_PASS);
    end
  end

  // the session state is never upset here
  always @* begin
    if (rst_n && !first) begin
      p_no_state_fault : assert (!u_dut.u_props.state_upset && state != 3'd7);
    end
  end

endmodule
