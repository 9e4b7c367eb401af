  // jf_lsc with its two behavioral cores and the system memory, included in a top. The top
  // declares tb_if, the build parameters, model and tests, and the rollback lines pair_rb_req and
  // pair_isolate that it drives.

  // core ports, one set per copy
  logic                     req_valid      [2];
  logic                     req_ready      [2];
  logic                     req_write      [2];
  logic        [      31:0] req_addr       [2];
  logic        [      31:0] req_wdata      [2];
  logic        [       3:0] req_strb       [2];
  logic                     rsp_valid      [2];
  logic        [      31:0] rsp_data       [2];
  logic                     rsp_error      [2];
  logic                     ret_valid      [2];
  logic        [      31:0] ret_pc         [2];
  logic                     ret_wr_en      [2];
  logic        [       5:0] ret_wr_idx     [2];
  logic        [      31:0] ret_wr_data    [2];
  logic                     ret_bus        [2];
  logic        [MISC_W-1:0] misc           [2];
  logic        [  IN_W-1:0] core_in        [2];
  logic                     run            [2];
  logic                     rst_valid      [2];
  logic                     rst_pc         [2];
  logic        [       5:0] rst_idx        [2];
  logic        [      31:0] rst_data       [2];
  int unsigned              seq            [2];

  // system port
  logic                     sys_req_valid;
  logic                     sys_req_ready;
  logic                     sys_req_write;
  logic        [      31:0] sys_req_addr;
  logic        [      31:0] sys_req_wdata;
  logic        [       3:0] sys_req_strb;
  logic                     sys_rsp_valid;
  logic        [      31:0] sys_rsp_data;
  logic                     sys_rsp_error;
  logic                     sys_wrsp_valid;
  logic                     sys_wrsp_error;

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
      .rb_req_i         (pair_rb_req),
      .rb_ack_o         (tb_if.rb_ack),
      .pair_isolate_i   (pair_isolate)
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

  // jf_lsc's outputs of the cycle that ends at this edge
  function automatic sample_t edge_sample();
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
    s.rb_req = pair_rb_req;
    s.rb_ack = tb_if.rb_ack;
    s.isolate = pair_isolate;
    return s;
  endfunction

  // edge numbering as the block counts it
  always @(posedge tb_if.clk or negedge tb_if.rst_n) begin
    if (!tb_if.rst_n) edge_num <= -3;
    else edge_num <= edge_num + 1;
  end

  // watchdog, in cycles of the pair
  always @(posedge tb_if.clk) begin
    cycle_count++;
    if (cycle_count == cycle_limit) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      tests.finish_test();
    end
  end
