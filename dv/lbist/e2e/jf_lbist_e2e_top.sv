module jf_lbist_e2e_top #(
    parameter int NUM_FAULTS = 16,
    parameter int NUM_PAIRS  = 1,
    parameter int LOG_DEPTH  = 8
);

  import jf_lbist_tb_pkg::*;
  import jf_lbist_ref_pkg::*;
  import jf_lbist_tests_pkg::*;
  import jf_lbist_e2e_pkg::*;

  // jf_lbist in its default build
  localparam int NUM_CHAINS = 32;
  localparam int CHAIN_LEN_W = 10;
  localparam int PATTERN_W = 20;
  localparam int OUT_W = 8;

  jf_lbist_tb_if tb_if ();
  jf_lbist_tb_if fcu_if ();

  // jf_lbist runs at 800 MHz and the FCU near 480 MHz. The FCU period is drawn off 5/3 of
  // jf_lbist's by 0.1 to 0.3 percent, so the phase of the two clocks walks through every offset
  // instead of repeating every three cycles.
  localparam real LBIST_HALF = 625.0;
  real fcu_half;
  real fcu_phase;

  initial begin
    int unsigned seed;
    real offset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed ^ 32'h00E2_E0B1);
    offset = real'($urandom_range(3000, 1000)) / 1.0e6;
    if ($urandom_range(1, 0) == 1) offset = -offset;
    fcu_half  = 1041.6667 * (1.0 + offset);
    fcu_phase = real'($urandom_range(100000, 0)) / 100000.0 * 2.0 * fcu_half;
    $display("clocks: jf_lbist 1250 ps, Jackfish-FCU %0.3f ps, FCU phase %0.3f ps", 2.0 * fcu_half,
             fcu_phase);
  end

  initial begin
    tb_if.clk = 0;
    tb_if.rst_n = 1;
    fcu_if.clk = 0;
    fcu_if.rst_n = 1;
    fcu_if.test_ack = 0;
    #1 begin
      tb_if.rst_n  = 0;
      fcu_if.rst_n = 0;
    end
    #20000 fcu_if.rst_n = 1;
  end

  always #(LBIST_HALF) tb_if.clk = ~tb_if.clk;

  initial begin
    #2;
    #(fcu_phase);
    forever #(fcu_half) fcu_if.clk = ~fcu_if.clk;
  end

  always @(posedge tb_if.clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(cycle_limit)) begin
      tb_error($sformatf("watchdog: %0d cycles", cycle));
      $fatal(1, "watchdog");
    end
  end

  logic [NUM_CHAINS-1:0] scan_in;
  logic [NUM_CHAINS-1:0] scan_out;
  logic [OUT_W-1:0] func_out;
  logic [OUT_W-1:0] sys_out;
  logic tainted;
  longint unsigned func_count;
  longint unsigned shift_count;
  longint unsigned capture_count;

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

  assign tb_if.cut_scan_in = 64'(scan_in);

  always @(negedge tb_if.clk) begin
    cut_func_count = func_count;
    cut_shift_count = shift_count;
    cut_capture_count = capture_count;
    cut_sys_out = 32'(sys_out);
    cut_func_out = 32'(func_out);
  end

  always @(upset_config_parity) dut.u_regs.seed_q[0] = ~dut.u_regs.seed_q[0];
  always @(upset_state_parity) dut.u_ctrl.state_parity_q = ~dut.u_ctrl.state_parity_q;

  // fault lines into Jackfish-FCU
  logic [NUM_FAULTS-1:0] fault_lines;
  logic fcu_err_out_n;

  always_comb begin
    fault_lines = '0;
    fault_lines[FAIL_LINE] = tb_if.fail;
    fault_lines[ERROR_LINE] = tb_if.error;
    fault_lines[TIMEOUT_LINE] = tb_if.timeout;
  end

  jf_fcu #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS),
      .LOG_DEPTH (LOG_DEPTH)
  ) fcu (
      .clk           (fcu_if.clk),
      .rst_n         (fcu_if.rst_n),
      .fault_i       (fault_lines),
      .psel          (fcu_if.psel),
      .penable       (fcu_if.penable),
      .pwrite        (fcu_if.pwrite),
      .paddr         (fcu_if.paddr),
      .pwdata        (fcu_if.pwdata),
      .pstrb         (fcu_if.pstrb),
      .pprot         (fcu_if.pprot),
      .pready        (fcu_if.pready),
      .prdata        (fcu_if.prdata),
      .pslverr       (fcu_if.pslverr),
      .irq_o         (fcu_if.irq),
      .rb_req_o      (),
      .rb_ack_i      ('0),
      .pair_isolate_o(),
      .rst_req_o     (),
      .rst_ack_i     (1'b0),
      .err_out_n_o   (fcu_err_out_n),
      .err_ack_i     (fcu_if.test_ack)
  );

  // FCU edges: the lines as the first synchronizer flops sample them, the pin and the interrupt
  // after each edge
  always @(posedge fcu_if.clk) begin
    fcu_edge = fcu_edge + 1;
    if (fcu_if.rst_n) begin
      if (tb_if.fail && line_high[0] < 0) line_high[0] = fcu_edge;
      if (tb_if.error && line_high[1] < 0) line_high[1] = fcu_edge;
      if (tb_if.timeout && line_high[2] < 0) line_high[2] = fcu_edge;
    end
  end

  always @(negedge fcu_if.clk) begin
    if (fcu_if.rst_n && !fcu_err_out_n && fcu_pin) pin_fall = fcu_edge;
    if (fcu_if.rst_n && fcu_if.irq && fcu_irq_rise < 0) fcu_irq_rise = fcu_edge;
    fcu_pin = fcu_err_out_n;
  end

  jf_lbist_ref_model model;
  jf_lbist_apb_host host;
  jf_lbist_apb_host fcu_host;
  jf_lbist_system system;
  jf_lbist_e2e_tests tests;

  initial begin
    cut_fault = no_fault();
    model = new(NUM_CHAINS, CHAIN_LEN_W, PATTERN_W);
    host = new(tb_if);
    host.run();
    fcu_host = new(fcu_if);
    fcu_host.run();
    system = new(tb_if);
    fork
      system.run();
    join_none
    tests = new(tb_if, fcu_if, host, fcu_host, system, model, NUM_CHAINS, CHAIN_LEN_W, PATTERN_W);
    tests.main();
  end

endmodule
