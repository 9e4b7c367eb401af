module jf_lsc_e2e_top #(
    parameter int NUM_FAULTS = 16,
    parameter int NUM_PAIRS  = 1,
    parameter int LOG_DEPTH  = 8
);

  import jf_lsc_tb_pkg::*;
  import jf_lsc_ref_pkg::*;
  import jf_lsc_tests_pkg::*;
  import jf_lsc_e2e_fcu_pkg::*;
  import jf_lsc_e2e_tests_pkg::*;

  // jf_lsc in its default build
  localparam int LAG = 2;
  localparam int STATE_WORDS = 40;
  localparam int MISC_W = 64;
  localparam int IN_W = 16;
  localparam int STORE_DEPTH = 8;
  localparam int RETIRE_DIST = 2;
  localparam int MAX_READS = 4;

  // FCU lines of the pair, and the monitor acknowledge on the FCU interface's inputs
  localparam int MISMATCH_LINE = 3;
  localparam int FATAL_LINE = 9;
  localparam int ERR_ACK_BIT = 0;

  jf_lsc_tb_if tb_if ();
  jf_lsc_tb_if fcu_if ();

  // The pair runs at 800 MHz and the FCU near 480 MHz. The FCU period is drawn off 5/3 of the
  // pair's by 0.1 to 0.4 percent, so the phase of the two clocks walks through every offset
  // within a few hundred cycles instead of repeating every three.
  localparam real LSC_HALF = 625.0;
  real fcu_half;
  real fcu_phase;

  initial begin
    int unsigned seed;
    real offset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed ^ 32'h00E2_E0C1);
    offset = real'($urandom_range(3000, 1000)) / 1.0e6;
    if ($urandom_range(1, 0) == 1) offset = -offset;
    fcu_half  = 1041.6667 * (1.0 + offset);
    fcu_phase = real'($urandom_range(100000, 0)) / 100000.0 * 2.0 * fcu_half;
    $display("clocks: jf_lsc 1250 ps, Jackfish-FCU %0.3f ps, FCU phase %0.3f ps", 2.0 * fcu_half,
             fcu_phase);
  end

  initial begin
    tb_if.clk = 0;
    tb_if.rst_n = 1;
    tb_if.in = '0;
    tb_if.rb_req = 0;
    tb_if.pair_isolate = 0;
    fcu_if.clk = 0;
    fcu_if.rst_n = 1;
    fcu_if.in = '0;
    #1 begin
      tb_if.rst_n  = 0;
      fcu_if.rst_n = 0;
    end
  end

  always #(LSC_HALF) tb_if.clk = ~tb_if.clk;

  initial begin
    #2;
    #(fcu_phase);
    forever #(fcu_half) fcu_if.clk = ~fcu_if.clk;
  end

  // between the two blocks
  logic [NUM_FAULTS-1:0] fault_lines;
  logic [ NUM_PAIRS-1:0] fcu_rb_req;
  logic [ NUM_PAIRS-1:0] fcu_rb_ack;
  logic [ NUM_PAIRS-1:0] fcu_isolate;
  logic                  fcu_rst_req;
  logic                  fcu_err_out_n;

  always_comb begin
    fault_lines = '0;
    fault_lines[MISMATCH_LINE] = tb_if.mismatch;
    fault_lines[FATAL_LINE] = tb_if.fatal;
    fcu_rb_ack = '0;
    fcu_rb_ack[0] = tb_if.rb_ack;
  end

  // reference model of jf_lsc, the FCU side, software and tests
  jf_lsc_ref_model model;
  jf_lsc_apb_host host;
  jf_lsc_apb_host fcu_host;
  jf_lsc_e2e_fcu fcu_model;
  jf_lsc_e2e_tests tests;

  // the pair's rollback lines come from the FCU
  wire pair_rb_req = fcu_rb_req[0];
  wire pair_isolate = fcu_isolate[0];

  `include "jf_lsc_env.svh"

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
      .rb_req_o      (fcu_rb_req),
      .rb_ack_i      (fcu_rb_ack),
      .pair_isolate_o(fcu_isolate),
      .rst_req_o     (fcu_rst_req),
      .rst_ack_i     (1'b0),
      .err_out_n_o   (fcu_err_out_n),
      .err_ack_i     (fcu_if.in[ERR_ACK_BIT])
  );

  initial begin
    fault_clear();
    model = new(LAG, STATE_WORDS, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST, MAX_READS);
    host  = new(tb_if);
    host.run();
    fcu_host = new(fcu_if);
    fcu_host.run();
    fcu_model = new(fcu_if, fcu_host, NUM_FAULTS, NUM_PAIRS, LOG_DEPTH, MISMATCH_LINE, FATAL_LINE);
    tests = new(
        tb_if,
        fcu_if,
        host,
        model,
        fcu_model,
        NUM_PAIRS,
        LAG,
        STATE_WORDS,
        MISC_W,
        IN_W,
        STORE_DEPTH,
        RETIRE_DIST,
        MAX_READS
    );
    tests.main_e2e();
  end

  // jf_lsc's edge, then the model takes it
  always @(posedge tb_if.clk) begin
    sample_t s;
    s = edge_sample();
    if (model != null) model.step(s);
    if (tests != null) begin
      tests.edge_hook(s);
      tests.e2e_edge(s);
    end
  end

  // the FCU's edge, on its own clock
  always @(posedge fcu_if.clk) begin
    fcu_sample_t s;
    s.rst_n = fcu_if.rst_n;
    s.mismatch = fault_lines[MISMATCH_LINE];
    s.fatal = fault_lines[FATAL_LINE];
    s.rb_ack = fcu_rb_ack[0];
    s.rb_req = 8'(fcu_rb_req);
    s.isolate = 8'(fcu_isolate);
    s.err_out_n = fcu_err_out_n;
    if (fcu_model != null) fcu_model.step(s);
  end

  always @(posedge fcu_if.clk or negedge fcu_if.rst_n) begin
    if (!fcu_if.rst_n) fcu_edge <= -3;
    else fcu_edge <= fcu_edge + 1;
  end

  // both cores' registers for the final comparison
  always @(negedge tb_if.clk) begin
    if (tests != null && tests.snap_request) begin
      tests.core_regs[0] = g_core[0].core.regs;
      tests.core_regs[1] = g_core[1].core.regs;
      tests.core_pc[0]   = g_core[0].core.pc;
      tests.core_pc[1]   = g_core[1].core.pc;
      tests.snap_request = 0;
    end
  end

endmodule
