  // deposits into the checked flop groups, and the reset synchronizer chains

  // flops of the test access table that the testbench top deposits into
  localparam int FLOP_STORE_VALID = 0;
  localparam int FLOP_STORE_RD = 1;
  localparam int FLOP_STORE_WR = 2;
  localparam int FLOP_STORE_COUNT = 3;
  localparam int FLOP_CHECKED = 4;
  localparam int FLOP_RELEASED = 5;
  localparam int FLOP_WRITE_FIRST = 6;
  localparam int FLOP_QUEUE_COPY = 7;
  localparam int FLOP_REQ_HEAD_PARITY = 8;
  localparam int FLOP_REQ_READY = 9;
  localparam int FLOP_REQ_GONE = 10;
  localparam int FLOP_REQ_COPY = 11;
  localparam int FLOP_SYS_PARITY = 12;
  localparam int FLOP_SYS_ADDR = 13;
  localparam int FLOP_READ_PARITY = 14;
  localparam int FLOP_REPLAY_DATA = 15;
  localparam int FLOP_READ_FLIGHT = 16;
  localparam int FLOP_CONFIG_PARITY = 17;
  localparam int FLOP_BOOT_PC = 18;
  localparam int FLOP_DEV0_MASK = 19;
  localparam int FLOP_RESTORE_PARITY = 20;
  localparam int FLOP_RESTORE_DATA = 21;
  localparam int FLOP_RESTORE_IDX = 22;
  localparam int FLOP_REGS_PARITY = 33;
  localparam int FLOP_SCRUB_EN = 34;
  localparam int FLOP_COUNT_COPY = 35;
  localparam int FLOP_CTRL_PARITY = 36;
  localparam int FLOP_CTRL_FREEZE = 37;

  // reset chain flops, forced low
  localparam int CHAIN_A_STAGE1 = 0;
  localparam int CHAIN_A_STAGE2 = 1;
  localparam int CHAIN_B_STAGE1 = 2;
  localparam int CHAIN_B_STAGE2 = 3;

  localparam logic [31:0] STATUS_STATE_AND_CAUSES = 32'hFF00_0F07;

  bit deposit_pending = 0;
  int deposit_flop = 0;
  int deposit_bit = 0;
  longint deposit_edge = -1000;
  longint deposit_done = -1000;

  int chain_hold = 0;
  int chain_flop = 0;
  bit checkers_off = 0;

  function logic [31:0] status_with(bit [2:0] state, int cause);
    logic [31:0] value;
    value = 32'(state);
    if (cause < CAUSE_W) value[LSC_STATUS_CAUSE_LSB+cause] = 1;
    else value[LSC_STATUS_CAUSE_HI_LSB+cause-CAUSE_W] = 1;
    return value;
  endfunction

  // one bit of a checked flop inverted just after edge after, with the cause it must raise
  task deposit(int flop, int bit_index, longint after, int cause, bit follow_bus, string what,
               int effect = EFFECT_NONE);
    if (after < next_edge()) begin
      tb_error($sformatf("testbench: deposit into %s after edge %0d asked at edge %0d", what, after,
                         next_edge()));
      return;
    end
    tb_note($sformatf("deposit into %s after edge %0d", what, after));
    deposit_flop = flop;
    deposit_bit = bit_index;
    deposit_edge = after;
    deposit_done = -1000;
    deposit_pending = 1;
    if (!follow_bus) model.bus_follow = 0;
    if (flop == FLOP_REQ_HEAD_PARITY) model.upset(UPSET_REQUEST, 0, '0, after);
    else model.upset(UPSET_GROUP, cause, effect == EFFECT_CAUSE ? CODE_W'(1) << bit_index : '0, after,
                     effect);
    at_edge(after + 1);
    if (deposit_pending || deposit_done != after) begin
      tb_error($sformatf("testbench: %s was not deposited just after edge %0d", what, after));
      deposit_pending = 0;
    end
  endtask

  // FAILED with the cause on its edge, fatal_o from the model's compare, nothing issued after
  task guard_failed(int cause, longint failed, string what, int also = -1);
    logic [31:0] status;
    tick(4);
    check_eq($sformatf("%s: FAILED entered", what), failed, model.failed_edge);
    check_eq($sformatf("%s: state", what), ST_FAILED, model.state);
    status = status_with(ST_FAILED, cause);
    if (also >= 0) status |= status_with(ST_FAILED, also);
    rd_check(LSC_REG_STATUS, status, STATUS_STATE_AND_CAUSES);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_FATAL, 32'h1 << EV_FATAL);
    vif.rb_req = 1;
    tick(SW + 20);
    vif.rb_req = 0;
    tick(10);
    rd_check(LSC_REG_STATUS, status, STATUS_STATE_AND_CAUSES);
    model.final_check();
    measure($sformatf("%s: FAILED on %0d", what, failed));
  endtask

  // the pair running a random program with bus traffic
  task guard_traffic();
    prog_cfg_t c;
    upset_bring_up();
    c = default_program();
    c.length = 400;
    random_system(1);
    make_program(c);
    start_program();
    tick($urandom_range(120, 30));
  endtask

  // one deposit in STOPPED, and one in RUN under traffic
  task guard_pass(int flop, int bit_index, int cause, bit traffic, bit follow_bus, string what,
                  int effect = EFFECT_NONE);
    longint after;
    if (traffic) guard_traffic();
    else upset_bring_up();
    after = next_edge() + 1;
    deposit(flop, bit_index, after, cause, follow_bus, what, effect);
    guard_failed(cause, after + 2, $sformatf("%s, %s", what, traffic ? "RUN" : "STOPPED"));
  endtask

  task test_queue_control_fatal();
    guard_pass(FLOP_QUEUE_COPY, 0, CAUSE_QUEUE_CONTROL, 1, 1, "control_copy_n_q[0] of the queue");
    guard_pass(FLOP_STORE_VALID, 0, CAUSE_QUEUE_CONTROL, 0, 0, "store_valid_q[0]");
    guard_pass(FLOP_STORE_RD, 0, CAUSE_QUEUE_CONTROL, 0, 0, "store_rd_q[0]");
    guard_pass(FLOP_STORE_WR, 0, CAUSE_QUEUE_CONTROL, 0, 0, "store_wr_q[0]");
    guard_pass(FLOP_STORE_COUNT, 0, CAUSE_QUEUE_CONTROL, 0, 0, "store_count_q[0]");
    guard_pass(FLOP_CHECKED, 0, CAUSE_QUEUE_CONTROL, 0, 0, "checked_q[0]");
    guard_pass(FLOP_RELEASED, 0, CAUSE_QUEUE_CONTROL, 0, 0, "released_q[0]");
    guard_pass(FLOP_WRITE_FIRST, 0, CAUSE_QUEUE_CONTROL, 0, 0, "write_first_q");
    guard_pass(FLOP_STORE_COUNT, 0, CAUSE_QUEUE_CONTROL, 1, 0, "store_count_q[0]");
  endtask

  // The control group is checked every edge. An entry is checked when it leaves, and a device
  // read waiting at the head for its check is the entry that is flipped here.
  task test_request_parity_fatal();
    int at, z;
    longint after, id;
    guard_pass(FLOP_REQ_COPY, 0, CAUSE_REQUEST_PARITY, 1, 1, "control_copy_n_q[0] of the buffer");
    guard_pass(FLOP_REQ_READY, 0, CAUSE_REQUEST_PARITY, 0, 0, "ready_q");
    guard_pass(FLOP_REQ_GONE, 0, CAUSE_REQUEST_PARITY, 0, 0, "gone_q[0]");

    for (int wait_cycles = 0; wait_cycles < 3; wait_cycles++) begin
      upset_bring_up();
      sys_cfg.ready_percent = 100;
      sys_cfg.latency_min = 2;
      sys_cfg.latency_max = 2;
      z = meet_zero();
      prog.delete();
      at = int'(boot_pc >> 2);
      for (int k = 0; k < 3; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 1)));
      put(at, encode_mem(OP_LW, 4, z, REGION_DEV0, 0));
      for (int k = 0; k < 6; k++) put(at, meet_filler());
      meet_end_program(at);
      start_program();
      id = -1;
      for (int n = 0; n < 400 && id < 0; n++) begin
        tick();
        if (model.bus_buffer.size() == 1 && model.requests[model.bus_buffer[0]].device)
          id = model.bus_buffer[0];
      end
      if (id < 0) begin
        tb_error("testbench: the device read never waited alone in the request buffer");
        return;
      end
      after = next_edge() + wait_cycles;
      deposit(FLOP_REQ_HEAD_PARITY, 70, after, CAUSE_REQUEST_PARITY, 1,
              "head_q parity of a waiting device read");
      for (int n = 0; n < 80 && model.request_fatal_due < 0; n++) tick();
      if (model.request_fatal_due < 0) begin
        tb_error("the model never saw the flipped device read reach the buffer head check");
        return;
      end
      guard_failed(CAUSE_REQUEST_PARITY, model.request_fatal_due,
                   $sformatf("device read entry flipped after %0d", after));
      if (dev0_pops != 0) tb_error($sformatf("the device read with a bad entry popped the device %0d times", dev0_pops));
    end
  endtask

  task test_port_parity_fatal();
    guard_pass(FLOP_SYS_PARITY, 0, CAUSE_PORT_PARITY, 1, 1, "system port parity", EFFECT_PORT);
    guard_pass(FLOP_SYS_PARITY, 0, CAUSE_PORT_PARITY, 0, 1, "system port parity", EFFECT_PORT);
    guard_pass(FLOP_SYS_ADDR, 2, CAUSE_PORT_PARITY, 0, 1, "sys_addr_q[2] with the port empty",
               EFFECT_PORT);
  endtask

  task test_read_parity_fatal();
    guard_pass(FLOP_READ_PARITY, 0, CAUSE_READ_PARITY, 1, 1, "read tracker parity");
    guard_pass(FLOP_REPLAY_DATA, 0, CAUSE_READ_PARITY, 0, 1, "replay_data_q[0]");
    guard_pass(FLOP_READ_FLIGHT, 0, CAUSE_READ_PARITY, 0, 0, "flight_q[0]");
  endtask

  task test_config_parity_fatal();
    for (int k = 0; k < 5; k++)
      guard_pass(FLOP_CONFIG_PARITY, k, CAUSE_CONFIG_PARITY, k % 2, 1,
                 $sformatf("config_parity_q[%0d]", k));
    guard_pass(FLOP_BOOT_PC, 0, CAUSE_CONFIG_PARITY, 0, 1, "boot_pc_q[0]");
    guard_pass(FLOP_DEV0_MASK, 0, CAUSE_CONFIG_PARITY, 0, 1, "dev0_mask_q[0]");
    guard_pass(FLOP_REGS_PARITY, 0, CAUSE_CONFIG_PARITY, 1, 1, "u_regs.control_parity_q");
    guard_pass(FLOP_SCRUB_EN, 0, CAUSE_CONFIG_PARITY, 0, 1, "scrub_en_q");
    guard_pass(FLOP_COUNT_COPY, 0, CAUSE_CONFIG_PARITY, 0, 1, "mismatch_count_n_q[0]");
  endtask

  task test_control_parity_fatal();
    guard_pass(FLOP_CTRL_PARITY, 0, CAUSE_CONTROL_PARITY, 1, 1, "u_ctrl.control_parity_q");
    guard_pass(FLOP_CTRL_PARITY, 0, CAUSE_CONTROL_PARITY, 0, 1, "u_ctrl.control_parity_q");
  endtask

  // a controller flop of the group itself, not only its parity
  task test_control_flop_fatal();
    // The controller's checker holds that the freeze flag is clear outside a freeze, which the
    // deposit breaks until the next reset.
    checkers_off = 1;
    guard_pass(FLOP_CTRL_FREEZE, 0, CAUSE_CONTROL_PARITY, 0, 1, "freeze_mismatch_q");

    // no count, capture or MISMATCH event before or after FAILED
    read_back();
  endtask

  // the beat register is checked on the next edge, so a restore that would end there fails
  task test_restore_parity_fatal();
    longint e0, r, after;
    guard_pass_restore(FLOP_RESTORE_PARITY, 0, 0, "restore beat parity, STOPPED");
    guard_pass_restore(FLOP_RESTORE_DATA, 0, 0, "restore_data_q[0], STOPPED");
    guard_pass_restore(FLOP_RESTORE_IDX, 0, 0, "restore_idx_q[0], STOPPED");
    checkers_off = 0;
    for (int k = 0; k < 4; k++) begin
      protection_start();
      e0 = next_edge() + 2;
      request_rollback(e0, r);
      case (k)
        0: after = r + 2;
        1: after = r + 2 + $urandom_range(SW - 2, 1);
        2: after = r + SW + 1;
        default: after = r + SW + 2;
      endcase
      at_edge(after);
      deposit(FLOP_RESTORE_PARITY, 0, after, CAUSE_RESTORE_PARITY, 1, "restore beat parity");
      guard_failed(CAUSE_RESTORE_PARITY, after + 1,
                   $sformatf("restore beat parity after edge R + %0d", after - r));
    end
  endtask

  // The beat flops keep a deposited value through FAILED, where the safe-state checker's rule
  // that beat outputs are zero between beats no longer holds, so the checkers are off until
  // the next reset.
  task guard_pass_restore(int flop, int bit_index, bit traffic, string what);
    longint after;
    if (traffic) guard_traffic();
    else upset_bring_up();
    checkers_off = 0;
    after = next_edge() + 1;
    if (flop != FLOP_RESTORE_PARITY) checkers_off = 1;
    deposit(flop, bit_index, after, CAUSE_RESTORE_PARITY, 1, what);
    guard_failed(CAUSE_RESTORE_PARITY, after + 1, what);
  endtask

  // Chain flops forced low for n cycles after release, under traffic or in a rollback. One
  // cycle of difference is allowed, two raise RESET_SYNC, and the block is never reset.
  task test_reset_sync_chains();
    for (int chain = 0; chain < 4; chain++)
      foreach (chain_cycles[k])
        for (int rollback = 0; rollback < 2; rollback++) chain_pass(chain, chain_cycles[k], rollback);
  endtask

  int chain_cycles[3] = '{1, 2, 5};

  function string chain_name(int flop);
    return $sformatf("chain %s stage %0d", flop < 2 ? "a" : "b", flop % 2 + 1);
  endfunction

  task chain_pass(int flop, int cycles, bit rollback);
    prog_cfg_t c;
    longint t, due;
    string what;
    upset_bring_up();
    c = default_program();
    c.length = 300;
    random_system(1);
    make_program(c);
    start_program();
    tick($urandom_range(80, 20));
    if (rollback) begin
      vif.rb_req = 1;
      for (int n = 0; n < 200 && !(model.state inside {ST_DRAIN, ST_RESTORE}); n++) tick();
      if (!(model.state inside {ST_DRAIN, ST_RESTORE})) begin
        tb_error("testbench: the rollback did not start");
        return;
      end
      if (model.state == ST_DRAIN) tick($urandom_range(2, 0));
    end
    what = $sformatf("%s low for %0d cycles%s", chain_name(flop), cycles,
                     rollback ? " in a rollback" : " under traffic");

    // low at [t] to [t + cycles - 1], a second flop's difference shows one edge earlier
    t = edge_num;
    due = t + (flop % 2 == 1 ? 2 : 3);
    if (cycles >= 2) model.group_fatal_due[CAUSE_RESET_SYNC] = due;
    chain_flop = flop;
    chain_hold = cycles;
    tick(cycles + 4);

    if (cycles >= 2) begin
      vif.rb_req = 0;
      guard_failed(CAUSE_RESET_SYNC, due, what);
      return;
    end
    if (model.state == ST_FAILED) begin
      tb_error($sformatf("%s: FAILED", what));
      return;
    end
    if (rollback) begin
      for (int n = 0; n < 4 * SW + 200 && !vif.rb_ack; n++) tick();
      vif.rb_req = 0;
    end
    run_to_halt();
    check_final_state();
    rd_check(LSC_REG_STATUS, 32'(ST_RUN), STATUS_STATE_AND_CAUSES);
    measure($sformatf("%s: no reset, no fault, program ended as on the interpreter", what));
  endtask

  // chain b released 1 to 3 edges after chain a, counted from the edge both first sample rst_n
  task test_reset_sync_release();
    for (int late = 0; late <= 3; late++) begin
      sys_reset_contents();
      @(negedge vif.clk);
      fault_clear();
      vif.rst_n = 0;
      tick(3);
      vif.rst_n = 1;

      // edge e is the next one, edge 0 is e + 2 and a chain two edges late fails the pair on e + 3
      if (late >= 2) model.group_fatal_due[CAUSE_RESET_SYNC] = 1;
      tick();
      chain_flop = CHAIN_B_STAGE1;
      chain_hold = late;
      at_edge(4);
      @(negedge vif.clk);
      if (late >= 2) begin
        guard_failed(CAUSE_RESET_SYNC, 1, $sformatf("chain b released %0d edges late", late));
        continue;
      end
      rd_check(LSC_REG_STATUS, 32'h0, STATUS_STATE_AND_CAUSES);
      config_devices();
      make_small_program(60);
      start_program();
      run_to_halt();
      check_final_state();
      measure($sformatf("chain b released %0d edges late: edge 0 on time, no fault", late));
    end
  endtask

  // rst_n low for a whole cycle and for less than one, in the middle of traffic
  task test_reset_pulse();
    prog_cfg_t c;
    for (int short_pulse = 0; short_pulse < 2; short_pulse++) begin
      bring_up();
      c = default_program();
      c.length = 300;
      random_system(1);
      make_program(c);
      start_program();
      tick($urandom_range(200, 40));
      @(negedge vif.clk);
      fault_clear();
      if (short_pulse) begin
        #1 vif.rst_n = 0;
        model.async_reset();
        #2 vif.rst_n = 1;
      end else begin
        vif.rst_n = 0;
        tick();
        vif.rst_n = 1;
      end
      at_edge(0);
      @(negedge vif.clk);
      for (int n = 0; n < 400 && sys_pending != 0; n++) tick();
      rd_check(LSC_REG_STATUS, 32'h0);
      rd_check(LSC_REG_CTRL, 32'h0);
      rd_check(LSC_REG_BOOT_PC, LSC_RST_BOOT_PC);
      config_devices();
      start_program();
      run_to_halt();
      check_final_state();
      measure($sformatf("rst_n pulse of %s reset the block, the program ran again to the end",
                        short_pulse ? "2 time units" : "one cycle"));
    end
  endtask
