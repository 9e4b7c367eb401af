module jf_lbist_tb_top #(
    parameter int NUM_CHAINS  = 32,
    parameter int CHAIN_LEN_W = 10,
    parameter int PATTERN_W   = 20
);

  import jf_lbist_tb_pkg::*;
  import jf_lbist_ref_pkg::*;
  import jf_lbist_tests_pkg::*;

  localparam int OUT_W = 8;

  jf_lbist_tb_if tb_if ();

  logic [NUM_CHAINS-1:0] scan_in;
  logic [NUM_CHAINS-1:0] scan_out;
  logic [OUT_W-1:0] func_out;
  logic [OUT_W-1:0] sys_out;
  logic tainted;
  longint unsigned func_count;
  longint unsigned shift_count;
  longint unsigned capture_count;

  // rst_n falls at time 1, so the random power-up state is reset before the first clock edge
  initial begin
    tb_if.clk = 0;
    tb_if.rst_n = 1;
    #1 tb_if.rst_n = 0;
  end

  always #5 tb_if.clk = ~tb_if.clk;

  always @(posedge tb_if.clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(cycle_limit)) begin
      tb_error($sformatf("watchdog: %0d cycles", cycle));
      $fatal(1, "watchdog");
    end
  end

  jf_lbist #(
      .NUM_CHAINS (NUM_CHAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W)
  ) dut (
      .clk            (tb_if.clk),
      .rst_n          (tb_if.rst_n),
      .psel           (tb_if.psel),
      .penable        (tb_if.penable),
      .pwrite         (tb_if.pwrite),
      .paddr          (tb_if.paddr),
      .pwdata         (tb_if.pwdata),
      .pstrb          (tb_if.pstrb),
      .pprot          (tb_if.pprot),
      .pready         (tb_if.pready),
      .prdata         (tb_if.prdata),
      .pslverr        (tb_if.pslverr),
      .irq_o          (tb_if.irq),
      .cut_clk_o      (tb_if.cut_clk),
      .cut_test_mode_o(tb_if.cut_test_mode),
      .cut_scan_en_o  (tb_if.cut_scan_en),
      .cut_scan_in_o  (scan_in),
      .cut_scan_out_i (scan_out),
      .cut_iso_o      (tb_if.cut_iso),
      .cut_rst_n_o    (tb_if.cut_rst_n),
      .test_req_o     (tb_if.test_req),
      .test_ack_i     (tb_if.test_ack),
      .fail_o         (tb_if.fail),
      .timeout_o      (tb_if.timeout),
      .error_o        (tb_if.error)
  );

  jf_lbist_cut #(
      .NUM_CHAINS(NUM_CHAINS),
      .OUT_W     (OUT_W)
  ) u_cut (
      .clk_i          (tb_if.clk),
      .cut_clk_i      (tb_if.cut_clk),
      .test_mode_i    (tb_if.cut_test_mode),
      .scan_en_i      (tb_if.cut_scan_en),
      .iso_i          (tb_if.cut_iso),
      .rst_n_i        (tb_if.cut_rst_n),
      .scan_in_i      (scan_in),
      .scan_out_o     (scan_out),
      .func_out_o     (func_out),
      .sys_out_o      (sys_out),
      .tainted_o      (tainted),
      .func_count_o   (func_count),
      .shift_count_o  (shift_count),
      .capture_count_o(capture_count)
  );

  jf_lbist_cut_checker u_cut_checker (
      .clk      (tb_if.clk),
      .rst_n    (tb_if.rst_n),
      .cut_clk  (tb_if.cut_clk),
      .test_mode(tb_if.cut_test_mode),
      .scan_en  (tb_if.cut_scan_en),
      .iso      (tb_if.cut_iso),
      .cut_rst_n(tb_if.cut_rst_n),
      .tainted  (tainted)
  );

  // CUT counters and outputs for the tests, taken at falling edges
  assign tb_if.cut_scan_in = 64'(scan_in);

  always @(negedge tb_if.clk) begin
    cut_func_count = func_count;
    cut_shift_count = shift_count;
    cut_capture_count = capture_count;
    cut_sys_out = 32'(sys_out);
    cut_func_out = 32'(func_out);
  end

  // A configuration parity upset inverts the flop that parity_source names, by default one SEED
  // bit, and a second event inverts it back. The flop is written by the design with nonblocking
  // assignments, so the flip is a deposit that lasts until the flop is next loaded.
  always @(upset_config_parity)
    case (parity_source)
      PARITY_IRQ_ENABLE: dut.u_regs.irq_enable_q[parity_bit] = ~dut.u_regs.irq_enable_q[parity_bit];
      PARITY_LOCK: dut.u_regs.lock_q = ~dut.u_regs.lock_q;
      PARITY_WRITE_DATA: dut.u_regs.wr_data_q[parity_bit] = ~dut.u_regs.wr_data_q[parity_bit];
      PARITY_START: dut.u_regs.start_cmd_q = ~dut.u_regs.start_cmd_q;
      PARITY_ABORT: dut.u_regs.abort_cmd_q = ~dut.u_regs.abort_cmd_q;
      PARITY_WRITE_WORD: dut.u_regs.wr_word_q[0] = ~dut.u_regs.wr_word_q[0];
      PARITY_WRITE_PARITY: dut.u_regs.wr_parity_q = ~dut.u_regs.wr_parity_q;
      PARITY_COMMAND_PARITY: dut.u_regs.cmd_parity_q = ~dut.u_regs.cmd_parity_q;
      default: dut.u_regs.seed_q[0] = ~dut.u_regs.seed_q[0];
    endcase
  always @(upset_state_parity) dut.u_ctrl.state_parity_q = ~dut.u_ctrl.state_parity_q;
  always @(upset_clock_enable) dut.u_seq.clk_en_q = ~dut.u_seq.clk_en_q;

  // code 7 with a parity bit that agrees with it, so only the code check can see it
  always @(upset_state_code) begin
    dut.u_ctrl.state_parity_q = dut.u_ctrl.state_parity_q ^ (^dut.u_ctrl.state_q) ^ 1'b1;
    dut.u_ctrl.state_q = 3'd7;
  end

  // one copy of a voted group
  `define JF_LBIST_VOTED_COPY(group, copy, flop, width) \
  always @(upset_voted) \
    if (upset_group == group && upset_copy == copy) flop = flop ^ upset_mask[width-1:0]; \
  always @(stick_voted) \
    if (upset_group == group && upset_copy == copy) begin \
      if (stuck_value) force flop = '1; \
      else force flop = '0; \
    end \
  always @(unstick_voted) if (upset_group == group && upset_copy == copy) release flop;

  `define JF_LBIST_VOTED_GROUP(group, path, width) \
  `JF_LBIST_VOTED_COPY(group, 0, path.u_copy_a.value_q, width) \
  `JF_LBIST_VOTED_COPY(group, 1, path.u_copy_b.value_q, width) \
  `JF_LBIST_VOTED_COPY(group, 2, path.u_copy_c.value_q, width)

  `JF_LBIST_VOTED_GROUP(0, dut.u_ctrl.u_gate, 1)
  `JF_LBIST_VOTED_GROUP(1, dut.u_ctrl.u_test_mode, 1)
  `JF_LBIST_VOTED_GROUP(2, dut.u_ctrl.u_iso, 1)
  `JF_LBIST_VOTED_GROUP(3, dut.u_ctrl.u_cut_rst_n, 1)
  `JF_LBIST_VOTED_GROUP(4, dut.u_ctrl.u_hb, 2)
  `JF_LBIST_VOTED_GROUP(5, dut.u_ctrl.u_hb_count, 5)
  `JF_LBIST_VOTED_GROUP(6, dut.u_seq.u_phase, 3)
  `JF_LBIST_VOTED_GROUP(7, dut.u_seq.u_scan_en, 1)

  // synchronizer faults: chain a shows the wrong level for two cycles, or the held copies differ
  always @(upset_ack_chain) begin
    dut.u_ctrl.u_ack_sync.u_chain_a.stage1_q = ~tb_if.test_ack;
    dut.u_ctrl.u_ack_sync.u_chain_a.stage2_q = ~tb_if.test_ack;
  end
  always @(upset_ack_copy) dut.u_ctrl.u_ack_sync.held_a_q = ~dut.u_ctrl.u_ack_sync.held_b_q;
  always @(deposit_ack_sync)
    case (ack_sync_flop)
      SYNC_A1: dut.u_ctrl.u_ack_sync.u_chain_a.stage1_q = ack_sync_value;
      SYNC_A2: dut.u_ctrl.u_ack_sync.u_chain_a.stage2_q = ack_sync_value;
      SYNC_B1: dut.u_ctrl.u_ack_sync.u_chain_b.stage1_q = ack_sync_value;
      SYNC_B2: dut.u_ctrl.u_ack_sync.u_chain_b.stage2_q = ack_sync_value;
      SYNC_DIFFER: dut.u_ctrl.u_ack_sync.differ_q = ack_sync_value;
      SYNC_LAST_A: dut.u_ctrl.u_ack_sync.last_a_q = ack_sync_value;
      SYNC_HELD_A: dut.u_ctrl.u_ack_sync.held_a_q = ack_sync_value;
      SYNC_HELD_B: dut.u_ctrl.u_ack_sync.held_b_q = ack_sync_value;
      default: dut.u_ctrl.u_ack_sync.level_q = ack_sync_value;
    endcase
  always @(upset_reset_chain) begin
    dut.u_reset_sync.u_chain_a.stage1_q = 1'b0;
    dut.u_reset_sync.u_chain_a.stage2_q = 1'b0;
  end

  jf_lbist_ref_model model;
  jf_lbist_apb_host host;
  jf_lbist_system system;
  jf_lbist_tests tests;

  initial begin
    cut_fault = no_fault();
    model = new(NUM_CHAINS, CHAIN_LEN_W, PATTERN_W);
    host = new(tb_if);
    host.run();
    system = new(tb_if);
    fork
      system.run();
    join_none
    tests = new(tb_if, host, system, model, NUM_CHAINS, CHAIN_LEN_W, PATTERN_W);
    tests.main();
  end

endmodule
