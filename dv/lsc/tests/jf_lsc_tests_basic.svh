  // start-up: DRAIN on W + 1, RESTORE on W + 2 with an idle bus, RUN on W + SW + 5
  task test_startup_boot_pc();
    longint w;
    logic [31:0] status;
    bring_up();
    boot_pc = 32'h0000_4000 + 32'(4 * $urandom_range(255, 0));

    // rb_req_i is ignored while stopped
    vif.rb_req = 1;
    tick(12);
    rd_check(LSC_REG_STATUS, {29'h0, ST_STOPPED}, 32'h7);
    vif.rb_req = 0;
    tick(6);

    make_small_program(60);
    iss = new(SW, boot_pc, 0);
    iss.take_system();
    iss.run(200000);
    wr(LSC_REG_BOOT_PC, boot_pc);
    w = next_edge() + 2;
    write_at(w, LSC_REG_CTRL, 32'h1);
    program_start_edge = w;
    wait_state(ST_RUN, 4 * SW + 100, "start-up");
    check_eq("start-up: DRAIN entered on W + 1", w + 1, model.drain_edge);
    check_eq("start-up: RESTORE entered on W + 2", w + 2, model.restore_edge);
    check_eq("start-up: RUN on W + SW + 5", w + SW + 5, model.run_edge);
    rd(LSC_REG_STATUS, status);
    check_eq("start-up: STATUS.STATE", ST_RUN, status[2:0]);
    rd_check(LSC_REG_CTRL, 32'h1, 32'h1);
    run_to_halt();
    check_final_state();
    measure($sformatf("BOOT_PC 0x%08h, run from edge %0d after the CTRL write at %0d", boot_pc,
                      model.run_edge, w));
  endtask

  // reset values and read-write registers
  task test_registers();
    logic [31:0] value, params;
    bring_up_plain();
    params = {9'h0, 7'(SW), 3'(RETIRE_DIST), 5'(STORE_DEPTH), 4'(MAX_READS), 4'(LAG)};
    rd_check(LSC_REG_ID, 32'h4A46_4C53);
    rd_check(LSC_REG_PARAMS, params);
    foreach (reset_zero[k]) rd_check(reset_zero[k], 32'h0);

    // read back what was written
    for (int n = 0; n < 8; n++) begin
      value = $urandom();
      wr(LSC_REG_BOOT_PC, value);
      rd_check(LSC_REG_BOOT_PC, value);
      value = $urandom();
      wr(LSC_REG_DEV0_BASE + 12'(8 * (n % 2)), value);
      rd_check(LSC_REG_DEV0_BASE + 12'(8 * (n % 2)), value);
      value = $urandom();
      wr(LSC_REG_DEV0_MASK + 12'(8 * (n % 2)), value);
      rd_check(LSC_REG_DEV0_MASK + 12'(8 * (n % 2)), value);
      value = $urandom();
      wr(LSC_REG_IRQ_ENABLE, value);
      rd_check(LSC_REG_IRQ_ENABLE, value & 32'h7F);
    end
    wr(LSC_REG_CTRL, 32'h2);
    rd_check(LSC_REG_CTRL, 32'h2);
    wr(LSC_REG_CTRL, 32'h0);

    // counters clear on any write, events and sticky bits on a 1
    wr(LSC_REG_MISMATCH_COUNT, 32'hFFFF_FFFF);
    rd_check(LSC_REG_MISMATCH_COUNT, 0);
    wr(LSC_REG_ECC_CORRECTED, 32'h1234);
    rd_check(LSC_REG_ECC_CORRECTED, 0);
    wr(LSC_REG_SYNDROME, 32'h8000_0000);
    wr(LSC_REG_IRQ_STATUS, 32'h7F);
    wr(LSC_REG_BUS_ERROR, 32'h1);

    // the cycle counter reads t + 1 at [t], and CYCLE_LO latches the upper half
    for (int n = 0; n < 4; n++) begin
      longint s;
      s = next_edge() + 1;
      before_edge(s);
      host.read(LSC_REG_CYCLE_LO, value);
      check_eq("CYCLE_LO read with S", 32'(s + 1), value);
      rd_check(LSC_REG_CYCLE_HI, 0);
    end

    // an event raises irq_o through its enable, and a write of 1 clears it
    wr(LSC_REG_IRQ_ENABLE, 32'h1 << EV_SELFTEST_DONE);
    wr(LSC_REG_SELFTEST, 32'h1);
    tick(40);
    if (!vif.irq) tb_error("irq_o low with SELFTEST_DONE pending and enabled");
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_SELFTEST_DONE);
    wr(LSC_REG_IRQ_ENABLE, 32'h0);
    tick(2);
    if (vif.irq) tb_error("irq_o high with every event disabled");
    wr(LSC_REG_IRQ_STATUS, 32'h1 << EV_SELFTEST_DONE);
    rd_check(LSC_REG_IRQ_STATUS, 32'h0);
  endtask

  logic [11:0] reset_zero[] = '{LSC_REG_CTRL, LSC_REG_STATUS, LSC_REG_BOOT_PC, LSC_REG_DEV0_BASE,
                                LSC_REG_DEV0_MASK, LSC_REG_DEV1_BASE, LSC_REG_DEV1_MASK,
                                LSC_REG_SYNDROME, LSC_REG_MISMATCH_CYCLE_LO,
                                LSC_REG_MISMATCH_CYCLE_HI, LSC_REG_MISMATCH_COUNT,
                                LSC_REG_ECC_CORRECTED, LSC_REG_BUS_ERROR, LSC_REG_SELFTEST,
                                LSC_REG_IRQ_ENABLE, LSC_REG_IRQ_STATUS};

  task bring_up_plain();
    sys_reset_contents();
    reset_block(4);
  endtask

  // pslverr rules, judged from the state before the transfer
  task test_register_rules();
    logic [31:0] rdata, value;
    bit err, ok;
    logic [11:0] read_only[] = '{LSC_REG_ID, LSC_REG_PARAMS, LSC_REG_STATUS,
                                 LSC_REG_MISMATCH_CYCLE_LO, LSC_REG_MISMATCH_CYCLE_HI,
                                 LSC_REG_CYCLE_LO, LSC_REG_CYCLE_HI};
    bring_up();

    // address, access, strobes and protection
    foreach (read_only[k]) wr_rej(read_only[k], 32'hFFFF_FFFF);
    wr_rej(12'h050, 32'h1);
    wr_rej(12'hFFC, 32'h1);
    wr_rej(LSC_REG_BOOT_PC + 12'h1, 32'h1);
    wr_rej(LSC_REG_BOOT_PC + 12'h2, 32'h1);
    host.read(12'h050, rdata, 1);
    check_eq("unmapped read data", 0, rdata);
    host.read(LSC_REG_ID + 12'h2, rdata, 1);
    check_eq("misaligned read data", 0, rdata);
    host.transfer(1, LSC_REG_BOOT_PC, 32'h1111_0000, 4'h7, 3'b001, rdata, err, ok);
    if (!err) tb_error("write with pstrb 4'h7 accepted");
    host.transfer(1, LSC_REG_BOOT_PC, 32'h2222_0000, 4'hF, 3'b000, rdata, err, ok);
    if (!err) tb_error("write with pprot[0] low accepted");
    host.transfer(0, LSC_REG_ID, 0, 4'h0, 3'b000, rdata, err, ok);
    if (err || rdata != LSC_ID_VALUE) tb_error("read with pprot[0] low refused");
    rd_check(LSC_REG_BOOT_PC, 32'h0);

    // device regions and the self-test only while the pair is stopped
    make_small_program(200);
    start_program();
    wr_rej(LSC_REG_DEV0_BASE, 32'h1);
    wr_rej(LSC_REG_DEV1_MASK, 32'h1);
    wr_rej(LSC_REG_SELFTEST, 32'h1);
    rd_check(LSC_REG_CTRL, 32'h1, 32'h1);
    wr(LSC_REG_CTRL, 32'h1);

    // FROZEN by a mismatch without a rollback, where the regions are writable again
    fault[1].out_edge = next_edge() + 1;
    fault[1].out_bit = CMP_MISC_LSB;
    fault[1].out_cycles = 1;
    wait_state(ST_FROZEN, 50, "freeze");
    tick(4);
    if (!vif.mismatch) tb_error("mismatch_o low in FROZEN");
    wr(LSC_REG_DEV0_BASE, DEV0_BASE);
    wr(LSC_REG_DEV1_MASK, DEV_MASK);
    wr_rej(LSC_REG_SELFTEST, 32'h1);
    rd(LSC_REG_SYNDROME, value);
    if (!value[31] || value[CMP_MISC_LSB/32] != 1)
      tb_error($sformatf("SYNDROME 0x%08h, expected VALID and group %0d", value, CMP_MISC_LSB / 32));
    rd_check(LSC_REG_MISMATCH_COUNT, 1);
    wr(LSC_REG_SYNDROME, 32'h0000_0001);
    rd(LSC_REG_SYNDROME, value);
    if (!value[31]) tb_error("SYNDROME cleared by a write without VALID");
    wr(LSC_REG_SYNDROME, 32'h8000_0000);
    rd_check(LSC_REG_SYNDROME, 32'h0);
    fcu_rollback();
    wait_state(ST_RUN, 200, "restart");
    wr_rej(LSC_REG_DEV0_MASK, 32'h0);

    // write responses with an error set BUS_ERROR.WRITE and its event
    wr(LSC_REG_IRQ_ENABLE, 32'h1 << EV_BUS_ERROR);
    sys_cfg.write_error_percent = 100;
    for (int n = 0; n < 3000 && !vif.irq; n++) tick();
    sys_cfg.write_error_percent = 0;
    if (!vif.irq) tb_error("irq_o low after write responses with an error");
    rd_check(LSC_REG_BUS_ERROR, 32'h1);
    tick(40);
    wr(LSC_REG_BUS_ERROR, 32'h1);
    wr(LSC_REG_IRQ_STATUS, 32'h1 << EV_BUS_ERROR);
    rd_check(LSC_REG_BUS_ERROR, 32'h0);
    run_to_halt();
    check_final_state();
  endtask

  // 33 patterns, BUSY from W to W + 34, DONE and PASS on W + 35
  task test_selftest(bit force_fail);
    longint w;
    logic [31:0] value;
    bring_up_plain();
    wr(LSC_REG_IRQ_ENABLE, 32'h1 << EV_SELFTEST_DONE);
    model.selftest_expect_pass = !force_fail;
    if (force_fail) begin
      force_groups = 1;
      tick(2);
    end
    w = next_edge() + 2;
    write_at(w, LSC_REG_SELFTEST, 32'h1);
    wr_rej(LSC_REG_SELFTEST, 32'h1);
    wr_rej(LSC_REG_CTRL, 32'h1);
    before_edge(w + 34);
    host.read(LSC_REG_SELFTEST, value);
    if (!value[LSC_SELFTEST_BUSY_BIT]) tb_error($sformatf("SELFTEST 0x%08h at W + 34, BUSY clear", value));
    host.read(LSC_REG_SELFTEST, value);
    if (value[LSC_SELFTEST_BUSY_BIT] || !value[LSC_SELFTEST_DONE_BIT] ||
        value[LSC_SELFTEST_PASS_BIT] != !force_fail)
      tb_error($sformatf("SELFTEST 0x%08h after W + 35, expected DONE and PASS %0d", value, !force_fail));
    if (force_fail) begin
      force_groups = 3;
      tick(2);
    end
    if (!vif.irq) tb_error("irq_o low after SELFTEST_DONE");
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_SELFTEST_DONE);
    rd_check(LSC_REG_STATUS, 32'h0);
    rd_check(LSC_REG_MISMATCH_COUNT, 32'h0);
    rd_check(LSC_REG_SYNDROME, 32'h0);
    if (model.last_mismatch_rise > 0 || mismatch_rise_edge > 0) tb_error("mismatch_o rose during the self-test");

    // a second run after the first, then the pair starts as usual
    model.selftest_expect_pass = 1;
    w = next_edge() + 2;
    write_at(w, LSC_REG_SELFTEST, 32'h1);
    tick(40);
    rd_check(LSC_REG_SELFTEST, 32'hC);
    config_devices();
    make_small_program(40);
    start_program();
    run_to_halt();
    check_final_state();
  endtask

  // a reset of jf_lsc alone, with the pair idle, then a full run
  task test_reset_alone();
    bring_up();
    wr(LSC_REG_BOOT_PC, 32'h1234_5678);
    wr(LSC_REG_IRQ_ENABLE, 32'h7F);
    wr(LSC_REG_CTRL, 32'h2);
    reset_block(3);
    foreach (reset_zero[k]) rd_check(reset_zero[k], 32'h0);
    config_devices();
    make_small_program(120);
    start_program();
    run_to_halt();
    check_final_state();
  endtask

  // a reset of jf_lsc in the middle of traffic and of a rollback, then a new run from the system
  task test_reset_mid_traffic();
    prog_cfg_t c;
    bring_up();
    c = default_program();
    c.length = 400;
    c.device_percent = 10;
    random_system(1);
    sys_cfg.latency_max += 10;
    make_program(c);
    fcu_auto = 1;
    start_program();
    for (int round = 0; round < 3; round++) begin
      tick($urandom_range(300, 60));
      if (round == 1) begin
        // in the middle of a rollback
        fault[round % 2].out_edge = next_edge() + 1;
        fault[round % 2].out_bit = $urandom_range(CMP_W - 1, 0);
        fault[round % 2].out_cycles = 1;
        tick(LAG + 4 + $urandom_range(12, 0));
      end
      fcu_auto = 0;
      vif.rb_req = 0;
      reset_block($urandom_range(6, 1));
      fault_clear();
      rd_check(LSC_REG_STATUS, 32'h0);
      for (int n = 0; n < 400 && sys_pending != 0; n++) tick();
      fcu_busy = 0;
      fcu_auto = 1;
      config_devices();
      start_program();
    end
    run_to_halt();
    check_final_state();
  endtask

  // accesses in the first cycle after reset: an APB read and write, a stray system response,
  // rb_req_i and pair_isolate_i held through the reset
  task test_reset_first_cycle();
    logic [31:0] value;
    bit err, ok;
    bring_up();
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.rb_req = 1;
    tick(3);
    vif.rst_n = 1;
    before_edge(-1);
    sys_stray_read = 1;
    @(negedge vif.clk);
    host.transfer(0, LSC_REG_ID, 0, 4'h0, 3'b001, value, err, ok);
    if (!ok || err || value != LSC_ID_VALUE) tb_error($sformatf("first read after reset: 0x%08h err %0d", value, err));
    check_eq("first read after reset completed at S + 2", 2, last_done());
    vif.rb_req = 0;
    config_devices();
    tick(8);
    rd_check(LSC_REG_STATUS, {29'h0, ST_STOPPED}, 32'h7);

    // a write whose setup is sampled at edge 0
    @(negedge vif.clk);
    vif.rst_n = 0;
    tick(2);
    vif.rst_n = 1;
    before_edge(0);
    host.write(LSC_REG_BOOT_PC, 32'h0000_0200);
    check_eq("first write after reset completed at W = 1", 1, last_done());
    rd_check(LSC_REG_BOOT_PC, 32'h0000_0200);

    // pair_isolate_i high out of reset is seen on edge 3
    @(negedge vif.clk);
    vif.rst_n = 0;
    vif.pair_isolate = 1;
    tick(2);
    vif.rst_n = 1;
    at_edge(8);
    check_eq("ISOLATED from reset", ST_ISOLATED, model.state);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    wr(LSC_REG_CTRL, 32'h1);
    tick(60);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    vif.pair_isolate = 0;
    tick(10);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);

    // and a normal run after a last reset
    reset_block(2);
    config_devices();
    boot_pc = 32'h0000_0200;
    make_small_program(60);
    start_program();
    run_to_halt();
    check_final_state();
  endtask

  // a reset of Jackfish-FCU alone lowers rb_req_i and pair_isolate_i
  task test_fcu_reset_alone();
    bring_up();
    make_small_program(300);
    start_program();
    tick(100);

    // rb_req_i falls during DRAIN or RESTORE: the pass ends in ACKED and RUN follows
    vif.rb_req = 1;
    wait_state(ST_RESTORE, 200, "rollback");
    tick($urandom_range(SW, 1));
    vif.rb_req = 0;
    wait_state(ST_ACKED, SW + 10, "acknowledge after the FCU reset");
    wait_state(ST_RUN, 10, "run after the FCU reset");
    check_eq("RUN on the edge after ACKED", model.last_ack_rise + 1, model.run_edge);
    run_to_halt();
    check_final_state();

    // isolation is left only by jf_lsc's own reset
    vif.pair_isolate = 1;
    wait_state(ST_ISOLATED, 10, "isolation");
    vif.pair_isolate = 0;
    tick(20);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    reset_block(2);
    rd_check(LSC_REG_STATUS, 32'h0);
  endtask
