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

  // core ports, one set per copy
  logic                         req_valid      [2];
  logic                         req_ready      [2];
  logic                         req_write      [2];
  logic        [          31:0] req_addr       [2];
  logic        [          31:0] req_wdata      [2];
  logic        [           3:0] req_strb       [2];
  logic                         rsp_valid      [2];
  logic        [          31:0] rsp_data       [2];
  logic                         rsp_error      [2];
  logic                         ret_valid      [2];
  logic        [          31:0] ret_pc         [2];
  logic                         ret_wr_en      [2];
  logic        [           5:0] ret_wr_idx     [2];
  logic        [          31:0] ret_wr_data    [2];
  logic                         ret_bus        [2];
  logic        [    MISC_W-1:0] misc           [2];
  logic        [      IN_W-1:0] core_in        [2];
  logic                         run            [2];
  logic                         rst_valid      [2];
  logic                         rst_pc         [2];
  logic        [           5:0] rst_idx        [2];
  logic        [          31:0] rst_data       [2];
  int unsigned                  seq            [2];

  // system port
  logic                         sys_req_valid;
  logic                         sys_req_ready;
  logic                         sys_req_write;
  logic        [          31:0] sys_req_addr;
  logic        [          31:0] sys_req_wdata;
  logic        [           3:0] sys_req_strb;
  logic                         sys_rsp_valid;
  logic        [          31:0] sys_rsp_data;
  logic                         sys_rsp_error;
  logic                         sys_wrsp_valid;
  logic                         sys_wrsp_error;

  // between the two blocks
  logic        [NUM_FAULTS-1:0] fault_lines;
  logic        [ NUM_PAIRS-1:0] fcu_rb_req;
  logic        [ NUM_PAIRS-1:0] fcu_rb_ack;
  logic        [ NUM_PAIRS-1:0] fcu_isolate;
  logic                         fcu_rst_req;
  logic                         fcu_err_out_n;

  always_comb begin
    fault_lines = '0;
    fault_lines[MISMATCH_LINE] = tb_if.mismatch;
    fault_lines[FATAL_LINE] = tb_if.fatal;
    fcu_rb_ack = '0;
    fcu_rb_ack[0] = tb_if.rb_ack;
  end

  jf_lsc #(
      .LAG        (LAG),
      .STATE_WORDS(STATE_WORDS),
      .MISC_W     (MISC_W),
      .IN_W       (IN_W),
      .STORE_DEPTH(STORE_DEPTH),
      .RETIRE_DIST(RETIRE_DIST),
      .MAX_READS  (MAX_READS)
  ) dut (
      .clk              (tb_if.clk),
      .rst_n            (tb_if.rst_n),
      .m_req_valid_i    (req_valid[0]),
      .m_req_ready_o    (req_ready[0]),
      .m_req_write_i    (req_write[0]),
      .m_req_addr_i     (req_addr[0]),
      .m_req_wdata_i    (req_wdata[0]),
      .m_req_strb_i     (req_strb[0]),
      .m_rsp_valid_o    (rsp_valid[0]),
      .m_rsp_data_o     (rsp_data[0]),
      .m_rsp_error_o    (rsp_error[0]),
      .m_ret_valid_i    (ret_valid[0]),
      .m_ret_pc_i       (ret_pc[0]),
      .m_ret_wr_en_i    (ret_wr_en[0]),
      .m_ret_wr_idx_i   (ret_wr_idx[0]),
      .m_ret_wr_data_i  (ret_wr_data[0]),
      .m_ret_bus_i      (ret_bus[0]),
      .m_misc_i         (misc[0]),
      .m_in_o           (core_in[0]),
      .m_run_o          (run[0]),
      .m_restore_valid_o(rst_valid[0]),
      .m_restore_pc_o   (rst_pc[0]),
      .m_restore_idx_o  (rst_idx[0]),
      .m_restore_data_o (rst_data[0]),
      .c_req_valid_i    (req_valid[1]),
      .c_req_ready_o    (req_ready[1]),
      .c_req_write_i    (req_write[1]),
      .c_req_addr_i     (req_addr[1]),
      .c_req_wdata_i    (req_wdata[1]),
      .c_req_strb_i     (req_strb[1]),
      .c_rsp_valid_o    (rsp_valid[1]),
      .c_rsp_data_o     (rsp_data[1]),
      .c_rsp_error_o    (rsp_error[1]),
      .c_ret_valid_i    (ret_valid[1]),
      .c_ret_pc_i       (ret_pc[1]),
      .c_ret_wr_en_i    (ret_wr_en[1]),
      .c_ret_wr_idx_i   (ret_wr_idx[1]),
      .c_ret_wr_data_i  (ret_wr_data[1]),
      .c_ret_bus_i      (ret_bus[1]),
      .c_misc_i         (misc[1]),
      .c_in_o           (core_in[1]),
      .c_run_o          (run[1]),
      .c_restore_valid_o(rst_valid[1]),
      .c_restore_pc_o   (rst_pc[1]),
      .c_restore_idx_o  (rst_idx[1]),
      .c_restore_data_o (rst_data[1]),
      .sys_req_valid_o  (sys_req_valid),
      .sys_req_ready_i  (sys_req_ready),
      .sys_req_write_o  (sys_req_write),
      .sys_req_addr_o   (sys_req_addr),
      .sys_req_wdata_o  (sys_req_wdata),
      .sys_req_strb_o   (sys_req_strb),
      .sys_rsp_valid_i  (sys_rsp_valid),
      .sys_rsp_data_i   (sys_rsp_data),
      .sys_rsp_error_i  (sys_rsp_error),
      .sys_wrsp_valid_i (sys_wrsp_valid),
      .sys_wrsp_error_i (sys_wrsp_error),
      .in_i             (tb_if.in[IN_W-1:0]),
      .psel             (tb_if.psel),
      .penable          (tb_if.penable),
      .pwrite           (tb_if.pwrite),
      .paddr            (tb_if.paddr),
      .pwdata           (tb_if.pwdata),
      .pstrb            (tb_if.pstrb),
      .pprot            (tb_if.pprot),
      .pready           (tb_if.pready),
      .prdata           (tb_if.prdata),
      .pslverr          (tb_if.pslverr),
      .irq_o            (tb_if.irq),
      .mismatch_o       (tb_if.mismatch),
      .fatal_o          (tb_if.fatal),
      .rb_req_i         (fcu_rb_req[0]),
      .rb_ack_o         (tb_if.rb_ack),
      .pair_isolate_i   (fcu_isolate[0])
  );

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

  for (genvar c = 0; c < 2; c++) begin : g_core
    jf_lsc_core #(
        .ID         (c),
        .STATE_WORDS(STATE_WORDS),
        .MISC_W     (MISC_W),
        .IN_W       (IN_W),
        .RETIRE_DIST(RETIRE_DIST)
    ) core (
        .clk            (tb_if.clk),
        .req_valid_o    (req_valid[c]),
        .req_ready_i    (req_ready[c]),
        .req_write_o    (req_write[c]),
        .req_addr_o     (req_addr[c]),
        .req_wdata_o    (req_wdata[c]),
        .req_strb_o     (req_strb[c]),
        .rsp_valid_i    (rsp_valid[c]),
        .rsp_data_i     (rsp_data[c]),
        .rsp_error_i    (rsp_error[c]),
        .ret_valid_o    (ret_valid[c]),
        .ret_pc_o       (ret_pc[c]),
        .ret_wr_en_o    (ret_wr_en[c]),
        .ret_wr_idx_o   (ret_wr_idx[c]),
        .ret_wr_data_o  (ret_wr_data[c]),
        .ret_bus_o      (ret_bus[c]),
        .misc_o         (misc[c]),
        .in_i           (core_in[c]),
        .run_i          (run[c]),
        .restore_valid_i(rst_valid[c]),
        .restore_pc_i   (rst_pc[c]),
        .restore_idx_i  (rst_idx[c]),
        .restore_data_i (rst_data[c]),
        .seq_o          (seq[c])
    );
  end

  jf_lsc_sysmem sys (
      .clk         (tb_if.clk),
      .req_valid_i (sys_req_valid),
      .req_ready_o (sys_req_ready),
      .req_write_i (sys_req_write),
      .req_addr_i  (sys_req_addr),
      .req_wdata_i (sys_req_wdata),
      .req_strb_i  (sys_req_strb),
      .rsp_valid_o (sys_rsp_valid),
      .rsp_data_o  (sys_rsp_data),
      .rsp_error_o (sys_rsp_error),
      .wrsp_valid_o(sys_wrsp_valid),
      .wrsp_error_o(sys_wrsp_error)
  );

  // reference model of jf_lsc, the FCU side, software and tests
  jf_lsc_ref_model model;
  jf_lsc_apb_host  host;
  jf_lsc_apb_host  fcu_host;
  jf_lsc_e2e_fcu   fcu_model;
  jf_lsc_e2e_tests tests;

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

  function automatic logic [MAX_CMP_W-1:0] core_vector(int c);
    logic [MAX_CMP_W-1:0] v;
    v = '0;
    v[CMP_REQ_VALID] = req_valid[c];
    v[CMP_REQ_WRITE] = req_write[c];
    v[CMP_REQ_ADDR_LSB+:32] = req_addr[c];
    v[CMP_REQ_WDATA_LSB+:32] = req_wdata[c];
    v[CMP_REQ_STRB_LSB+:4] = req_strb[c];
    v[CMP_RET_VALID] = ret_valid[c];
    v[CMP_RET_PC_LSB+:32] = ret_pc[c];
    v[CMP_RET_WR_EN] = ret_wr_en[c];
    v[CMP_RET_IDX_LSB+:6] = ret_wr_idx[c];
    v[CMP_RET_DATA_LSB+:32] = ret_wr_data[c];
    v[CMP_RET_BUS] = ret_bus[c];
    v[CMP_MISC_LSB+:MISC_W] = misc[c];
    return v;
  endfunction

  // jf_lsc's edge: its outputs of the cycle that ends here, then the model takes the edge
  always @(posedge tb_if.clk) begin
    sample_t s;
    s.rst_n = tb_if.rst_n;
    s.m_vec = core_vector(0);
    s.c_vec = core_vector(1);
    s.m_seq = seq[0];
    s.m_req_ready = req_ready[0];
    s.m_rsp_valid = rsp_valid[0];
    s.m_rsp_data = rsp_data[0];
    s.m_rsp_error = rsp_error[0];
    s.m_in = 32'(core_in[0]);
    s.m_run = run[0];
    s.c_req_ready = req_ready[1];
    s.c_rsp_valid = rsp_valid[1];
    s.c_rsp_data = rsp_data[1];
    s.c_rsp_error = rsp_error[1];
    s.c_in = 32'(core_in[1]);
    s.c_run = run[1];
    s.m_restore_valid = rst_valid[0];
    s.m_restore_pc = rst_pc[0];
    s.m_restore_idx = rst_idx[0];
    s.m_restore_data = rst_data[0];
    s.c_restore_valid = rst_valid[1];
    s.c_restore_pc = rst_pc[1];
    s.c_restore_idx = rst_idx[1];
    s.c_restore_data = rst_data[1];
    s.sys_req_valid = sys_req_valid;
    s.sys_req_ready = sys_req_ready;
    s.sys_req_write = sys_req_write;
    s.sys_req_addr = sys_req_addr;
    s.sys_req_wdata = sys_req_wdata;
    s.sys_req_strb = sys_req_strb;
    s.sys_rsp_valid = sys_rsp_valid;
    s.sys_rsp_data = sys_rsp_data;
    s.sys_rsp_error = sys_rsp_error;
    s.sys_wrsp_valid = sys_wrsp_valid;
    s.sys_wrsp_error = sys_wrsp_error;
    s.in = tb_if.in;
    s.psel = tb_if.psel;
    s.penable = tb_if.penable;
    s.pwrite = tb_if.pwrite;
    s.paddr = tb_if.paddr;
    s.pwdata = tb_if.pwdata;
    s.pstrb = tb_if.pstrb;
    s.pprot = tb_if.pprot;
    s.pready = tb_if.pready;
    s.prdata = tb_if.prdata;
    s.pslverr = tb_if.pslverr;
    s.irq = tb_if.irq;
    s.mismatch = tb_if.mismatch;
    s.fatal = tb_if.fatal;
    s.rb_req = fcu_rb_req[0];
    s.rb_ack = tb_if.rb_ack;
    s.isolate = fcu_isolate[0];
    if (model != null) model.step(s);
    if (tests != null) begin
      tests.edge_hook(s);
      tests.e2e_edge(s);
    end
  end

  always @(posedge tb_if.clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) edge_num <= -3;
    else edge_num <= edge_num + 1;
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

  // watchdog, in cycles of the pair
  always @(posedge tb_if.clk) begin
    cycle_count++;
    if (cycle_count == cycle_limit) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      tests.finish_test();
    end
  end

endmodule
