  // deposits into the control groups that joined a fatal cause, and the port register's gate

  localparam int FLOP_SAFE_STEP = 38;
  localparam int FLOP_SAFE_SCRUB_PTR = 39;
  localparam int FLOP_SAFE_READ_VALID = 40;
  localparam int FLOP_SAFE_READ_SCRUB = 41;
  localparam int FLOP_SAFE_READ_BEAT = 42;
  localparam int FLOP_SAFE_READ_ZERO = 43;
  localparam int FLOP_SAFE_READ_ADDR = 44;
  localparam int FLOP_SAFE_READ_STALE = 45;
  localparam int FLOP_SAFE_INITIALIZED = 46;
  localparam int FLOP_SAFE_OWED = 47;
  localparam int FLOP_SAFE_COPY = 48;
  localparam int FLOP_RESTORE_PC = 49;
  localparam int FLOP_FREEZE_COPY = 50;
  localparam int FLOP_BUS_ERROR = 51;
  localparam int FLOP_BUS_ERROR_COPY = 52;
  localparam int FLOP_SELFTEST_BUSY = 53;
  localparam int FLOP_SELFTEST_STEP = 54;
  localparam int FLOP_SELFTEST_PASS = 55;
  localparam int FLOP_SELFTEST_COPY = 56;
  localparam int FLOP_XFER = 57;
  localparam int FLOP_RD_WORD = 58;
  localparam int FLOP_READ_BAD = 59;
  localparam int FLOP_XFER_PARITY = 60;
  localparam int FLOP_PREADY = 61;
  localparam int FLOP_PSLVERR = 62;
  localparam int FLOP_PRDATA = 63;
  localparam int FLOP_RESPONSE_PARITY = 64;
  localparam int FLOP_WR = 65;
  localparam int FLOP_WR_WORD = 66;
  localparam int FLOP_WR_DATA = 67;
  localparam int FLOP_WRITE_PARITY = 68;
  localparam int FLOP_CMD_START = 69;
  localparam int FLOP_CMD_START_COPY = 70;
  localparam int FLOP_CMD_SELFTEST = 71;
  localparam int FLOP_CMD_SELFTEST_COPY = 72;
  localparam int FLOP_START = 73;
  localparam int FLOP_START_COPY = 74;
  localparam int FLOP_SELFTEST_START = 75;
  localparam int FLOP_SELFTEST_START_COPY = 76;
  localparam int FLOP_FLAGS_BEHIND = 77;
  localparam int FLOP_FLAGS_BEHIND_COPY = 78;
  localparam int FLOP_SYS_WDATA = 79;
  localparam int FLOP_SYS_VALID = 80;
  localparam int FLOP_CTRL_MISMATCH = 81;
  localparam int FLOP_CTRL_FATAL = 82;
  localparam int FLOP_CTRL_RB_ACK = 83;
  localparam int FLOP_CTRL_CAUSE = 84;

  function string control_name(int flop);
    case (flop)
      FLOP_SAFE_STEP: return "u_ckpt.step_q";
      FLOP_SAFE_SCRUB_PTR: return "u_ckpt.scrub_ptr_q";
      FLOP_SAFE_READ_VALID: return "u_ckpt.read_valid_q";
      FLOP_SAFE_READ_SCRUB: return "u_ckpt.read_scrub_q";
      FLOP_SAFE_READ_BEAT: return "u_ckpt.read_beat_q";
      FLOP_SAFE_READ_ZERO: return "u_ckpt.read_zero_q";
      FLOP_SAFE_READ_ADDR: return "u_ckpt.read_addr_q";
      FLOP_SAFE_READ_STALE: return "u_ckpt.read_stale_q";
      FLOP_SAFE_INITIALIZED: return "u_ckpt.initialized_q";
      FLOP_SAFE_OWED: return "u_ckpt.owed_q";
      FLOP_SAFE_COPY: return "u_ckpt.control_copy_n_q";
      FLOP_RESTORE_PC: return "u_ckpt.restore_pc_q";
      FLOP_FREEZE_COPY: return "u_ctrl.freeze_mismatch_n_q";
      FLOP_CTRL_FREEZE: return "u_ctrl.freeze_mismatch_q";
      FLOP_BUS_ERROR: return "u_bus.bus_error_q";
      FLOP_BUS_ERROR_COPY: return "u_bus.bus_error_n_q";
      FLOP_SELFTEST_BUSY: return "u_cmp.busy_q";
      FLOP_SELFTEST_STEP: return "u_cmp.step_q";
      FLOP_SELFTEST_PASS: return "u_cmp.pass_q";
      FLOP_SELFTEST_COPY: return "u_cmp.selftest_copy_n_q";
      FLOP_XFER: return "u_regs.xfer_q";
      FLOP_RD_WORD: return "u_regs.rd_word_q";
      FLOP_READ_BAD: return "u_regs.read_bad_q";
      FLOP_XFER_PARITY: return "u_regs.xfer_parity_q";
      FLOP_PREADY: return "u_regs.pready_q";
      FLOP_PSLVERR: return "u_regs.pslverr_q";
      FLOP_PRDATA: return "u_regs.prdata_q";
      FLOP_RESPONSE_PARITY: return "u_regs.response_parity_q";
      FLOP_WR: return "u_regs.wr_q";
      FLOP_WR_WORD: return "u_regs.wr_word_q";
      FLOP_WR_DATA: return "u_regs.wr_data_q";
      FLOP_WRITE_PARITY: return "u_regs.write_parity_q";
      FLOP_CMD_START: return "u_regs.cmd_start_q";
      FLOP_CMD_START_COPY: return "u_regs.cmd_start_n_q";
      FLOP_CMD_SELFTEST: return "u_regs.cmd_selftest_q";
      FLOP_CMD_SELFTEST_COPY: return "u_regs.cmd_selftest_n_q";
      FLOP_START: return "u_regs.start_q";
      FLOP_START_COPY: return "u_regs.start_n_q";
      FLOP_SELFTEST_START: return "u_regs.selftest_start_q";
      FLOP_SELFTEST_START_COPY: return "u_regs.selftest_start_n_q";
      FLOP_FLAGS_BEHIND: return "u_regs.flags_behind_q";
      FLOP_FLAGS_BEHIND_COPY: return "u_regs.flags_behind_n_q";
      FLOP_SYS_ADDR: return "u_bus.sys_addr_q";
      FLOP_SYS_WDATA: return "u_bus.sys_wdata_q";
      FLOP_SYS_VALID: return "u_bus.sys_valid_q";
      FLOP_CTRL_MISMATCH: return "u_ctrl.mismatch_q";
      FLOP_CTRL_FATAL: return "u_ctrl.fatal_q";
      FLOP_CTRL_RB_ACK: return "u_ctrl.rb_ack_q";
      FLOP_CTRL_CAUSE: return "u_ctrl.cause_q";
      default: return $sformatf("flop %0d", flop);
    endcase
  endfunction

  // counters, captures and events, each read against the model's prediction
  task read_back();
    logic [31:0] value;
    logic [11:0] registers[$];
    registers = '{LSC_REG_CTRL, LSC_REG_STATUS, LSC_REG_SYNDROME, LSC_REG_MISMATCH_CYCLE_LO,
                  LSC_REG_MISMATCH_COUNT, LSC_REG_ECC_CORRECTED, LSC_REG_BUS_ERROR,
                  LSC_REG_SELFTEST, LSC_REG_IRQ_STATUS, LSC_REG_BOOT_PC};
    foreach (registers[k]) rd(registers[k], value);
  endtask

  // one deposit in STOPPED or under traffic, FAILED on t + 2, then the registers
  task control_pass(int flop, int cause, bit traffic, int effect, int bit_index = 0);
    string what;
    what = control_name(flop);
    guard_pass(flop, bit_index, cause, traffic, 1, what, effect);
    read_back();
  endtask

  // The safe state's control in STOPPED, in RUN with the scrub on, and during a restore. The
  // safe-state checker holds the read and restore stream rules that these deposits break, so the
  // checkers are off for the whole test.
  task test_safe_control_fatal();
    int flops[$];
    longint e0, r, after;
    checkers_off = 1;
    flops = '{FLOP_SAFE_STEP, FLOP_SAFE_SCRUB_PTR, FLOP_SAFE_READ_VALID, FLOP_SAFE_READ_SCRUB,
              FLOP_SAFE_READ_BEAT, FLOP_SAFE_READ_ZERO, FLOP_SAFE_READ_ADDR, FLOP_SAFE_READ_STALE,
              FLOP_SAFE_INITIALIZED, FLOP_SAFE_COPY};
    foreach (flops[k]) control_pass(flops[k], CAUSE_RESTORE_PARITY, 0, EFFECT_BEATS);

    // the owed count: the correction it adds is counted on t + 2
    control_pass(FLOP_SAFE_OWED, CAUSE_RESTORE_PARITY, 0, EFFECT_OWED);

    flops = '{FLOP_SAFE_SCRUB_PTR, FLOP_SAFE_READ_ADDR, FLOP_SAFE_INITIALIZED, FLOP_SAFE_COPY};
    foreach (flops[k]) begin
      protection_start();
      start_scrub();
      tick($urandom_range(SW, 4));
      after = next_edge() + 1;
      deposit(flops[k], 0, after, CAUSE_RESTORE_PARITY, 1, control_name(flops[k]), EFFECT_BEATS);
      guard_failed(CAUSE_RESTORE_PARITY, after + 2, $sformatf("%s, RUN with the scrub on",
                                                              control_name(flops[k])));
      read_back();
    end

    // the step in a rollback's restore: the beats of t + 1 and t + 2 are not predicted, and a
    // restore that would end on t + 2 fails instead, so the cores never run
    for (int k = 0; k < 4; k++) begin
      protection_start();
      e0 = next_edge() + 2;
      request_rollback(e0, r);
      case (k)
        0: after = r + 1;
        1: after = r + 2 + $urandom_range(SW - 2, 0);
        2: after = r + SW;
        default: after = r + SW + 1;
      endcase
      at_edge(after);
      deposit(FLOP_SAFE_STEP, 0, after, CAUSE_RESTORE_PARITY, 1, "u_ckpt.step_q in RESTORE",
              EFFECT_BEATS);
      guard_failed(CAUSE_RESTORE_PARITY, after + 2, $sformatf(
                   "u_ckpt.step_q after edge R + %0d", after - r));
    end

    // the PC flag of the beat register, checked on the edge itself
    for (int k = 0; k < 2; k++) begin
      protection_start();
      e0 = next_edge() + 2;
      request_rollback(e0, r);
      after = k == 0 ? r + 2 + $urandom_range(SW - 1, 0) : r + SW + 2;
      at_edge(after);
      deposit(FLOP_RESTORE_PC, 0, after, CAUSE_RESTORE_PARITY, 1, "u_ckpt.restore_pc_q",
              EFFECT_BEAT_NOW);
      guard_failed(CAUSE_RESTORE_PARITY, after + 1, $sformatf(
                   "u_ckpt.restore_pc_q after edge R + %0d", after - r));
    end
  endtask

  // The freeze flag's copy, and a checked mismatch whose flag or copy is upset after its check.
  // The controller's checker expects the gated freeze flag to follow the check, which the
  // deposits break, so the checkers are off for the whole test.
  task test_freeze_copy_fatal();
    checkers_off = 1;
    control_pass(FLOP_FREEZE_COPY, CAUSE_CONTROL_PARITY, 0, EFFECT_NONE);
    control_pass(FLOP_FREEZE_COPY, CAUSE_CONTROL_PARITY, 1, EFFECT_NONE);
    freeze_after_check(FLOP_CTRL_FREEZE);
    freeze_after_check(FLOP_FREEZE_COPY);
  endtask

  task freeze_after_check(int flop);
    longint x;
    string what;
    upset_bring_up();
    make_small_program(60);
    start_program();
    tick($urandom_range(20, 8));
    fault[1].out_edge = next_edge() + 1;
    fault[1].out_bit = CMP_MISC_LSB;
    fault[1].out_cycles = 1;

    // the model registers the check two edges ahead
    x = -1;
    for (int n = 0; n < 40 && x < 0; n++) begin
      tick();
      foreach (model.checks[k]) if (model.checks[k].mismatch && k > next_edge() && x < 0) x = k;
    end
    if (x < 0) begin
      tb_error("testbench: no mismatch was checked");
      return;
    end
    what = $sformatf("%s after the mismatch checked on %0d", control_name(flop), x);
    deposit(flop, 0, x, CAUSE_CONTROL_PARITY, 1, what, EFFECT_FREEZE);
    guard_failed(CAUSE_CONTROL_PARITY, x + 2, what);
    read_back();
  endtask

  // the write response error flag and its copy, reloaded on t + 1, so BUS_ERROR is never set
  task test_write_error_fatal();
    control_pass(FLOP_BUS_ERROR, CAUSE_QUEUE_CONTROL, 0, EFFECT_NONE);
    control_pass(FLOP_BUS_ERROR_COPY, CAUSE_QUEUE_CONTROL, 0, EFFECT_NONE);
    control_pass(FLOP_BUS_ERROR_COPY, CAUSE_QUEUE_CONTROL, 1, EFFECT_NONE);
  endtask

  // the self-test sequencer, idle in STOPPED and in the middle of a self-test
  task test_selftest_control_fatal();
    int flops[$];
    longint w, after;
    flops = '{FLOP_SELFTEST_BUSY, FLOP_SELFTEST_STEP, FLOP_SELFTEST_PASS, FLOP_SELFTEST_COPY};
    foreach (flops[k]) control_pass(flops[k], CAUSE_CONFIG_PARITY, 0, EFFECT_SELFTEST);
    foreach (flops[k]) begin
      upset_bring_up();
      w = next_edge() + 2;
      write_at(w, LSC_REG_SELFTEST, 32'h1);
      after = w + $urandom_range(30, 2);
      at_edge(after);
      deposit(flops[k], 0, after, CAUSE_CONFIG_PARITY, 1, control_name(flops[k]), EFFECT_SELFTEST);
      guard_failed(CAUSE_CONFIG_PARITY, after + 2, $sformatf(
                   "%s after edge W + %0d of a self-test", control_name(flops[k]), after - w));
      read_back();
    end
  endtask

  // APB flops: the transfer in its wait cycle, the response in its cycle, a write between S and W
  task test_apb_flop_fatal();
    int flops[$];
    apb_read_pass(FLOP_RD_WORD, 0, EFFECT_WORD_SELECT);
    flops = '{FLOP_READ_BAD, FLOP_XFER_PARITY};
    foreach (flops[k]) apb_read_pass(flops[k], 0, EFFECT_READ_ERROR);
    apb_read_pass(FLOP_XFER, 0, EFFECT_XFER);
    flops = '{FLOP_PRDATA, FLOP_PSLVERR, FLOP_RESPONSE_PARITY};
    foreach (flops[k]) apb_read_pass(flops[k], 1, EFFECT_RESPONSE);
    flops = '{FLOP_WR_DATA, FLOP_WR_WORD, FLOP_WRITE_PARITY, FLOP_WR};
    foreach (flops[k]) apb_write_pass(flops[k]);

    // with no transfer in progress
    flops = '{FLOP_XFER_PARITY, FLOP_READ_BAD, FLOP_RESPONSE_PARITY, FLOP_PRDATA, FLOP_WR,
              FLOP_WRITE_PARITY};
    foreach (flops[k]) control_pass(flops[k], CAUSE_CONFIG_PARITY, k % 2, EFFECT_NONE);
    control_pass(FLOP_PREADY, CAUSE_CONFIG_PARITY, 0, EFFECT_PREADY);
  endtask

  // a read of BOOT_PC started on S, the flop deposited after S (wait cycle) or S + 1 (response)
  // The transfer state upset in the wait cycle restarts the read, which ends one or two cycles
  // late with its data. Every other flop makes the response an error on time.
  task apb_read_pass(int flop, int response_cycle, int effect);
    longint s, after;
    logic [31:0] value, boot;
    bit late;
    string what;
    upset_bring_up();
    boot = $urandom();
    wr(LSC_REG_BOOT_PC, boot);
    tick(2);
    s = next_edge();
    after = s + response_cycle;
    late = effect == EFFECT_XFER;
    what = $sformatf("%s after edge S + %0d of a read", control_name(flop), response_cycle);
    fork
      host.read(LSC_REG_BOOT_PC, value, !late);
      deposit(flop, $urandom_range(31, 0), after, CAUSE_CONFIG_PARITY, 1, what, effect);
    join
    if (late) begin
      if (value != boot) tb_error($sformatf("%s: prdata 0x%08h, BOOT_PC 0x%08h", what, value, boot));
      if (last_done() != s + 3 && last_done() != s + 4)
        tb_error($sformatf("%s: read started on %0d completed on %0d", what, s, last_done()));
      else measure($sformatf("%s: read ended on S + %0d", what, last_done() - s));
    end else begin
      if (value != 0) tb_error($sformatf("%s: prdata 0x%08h with pslverr", what, value));
      if (last_done() != s + 2)
        tb_error($sformatf("%s: read started on %0d completed on %0d", what, s, last_done()));
    end
    guard_failed(CAUSE_CONFIG_PARITY, after + 2, what);
    read_back();
  endtask

  // a write of BOOT_PC started on S, the flop deposited after S, so the write takes no effect
  task apb_write_pass(int flop);
    longint s;
    logic [31:0] old_value;
    string what;
    upset_bring_up();
    old_value = $urandom();
    wr(LSC_REG_BOOT_PC, old_value);
    tick(2);
    s = next_edge();
    what = $sformatf("%s after edge S of a write", control_name(flop));
    fork
      host.write(LSC_REG_BOOT_PC, ~old_value, 0);
      deposit(flop, $urandom_range(31, 0), s, CAUSE_CONFIG_PARITY, 1, what, EFFECT_NO_WRITE);
    join
    guard_failed(CAUSE_CONFIG_PARITY, s + 2, what);
    rd_check(LSC_REG_BOOT_PC, old_value);
    read_back();
  endtask

  // command flops and start pulses: nothing starts, and a finished self-test keeps its result
  task test_command_flop_fatal();
    int flops[$];
    flops = '{FLOP_CMD_START, FLOP_CMD_START_COPY, FLOP_START, FLOP_START_COPY, FLOP_CMD_SELFTEST,
              FLOP_CMD_SELFTEST_COPY, FLOP_SELFTEST_START, FLOP_SELFTEST_START_COPY};
    foreach (flops[k]) command_pass(flops[k], 0);
    foreach (flops[k]) if (k >= 4) command_pass(flops[k], 1);
  endtask

  task command_pass(int flop, bit selftest_first);
    longint w, after;
    logic [31:0] done_pass;
    string what;
    upset_bring_up();
    if (selftest_first) begin
      w = next_edge() + 2;
      write_at(w, LSC_REG_SELFTEST, 32'h1);
      at_edge(w + SELFTEST_CYCLES + 2);
      @(negedge vif.clk);
      rd_check(LSC_REG_SELFTEST, (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT));
    end
    after = next_edge() + 1;
    if (selftest_first) what = $sformatf("%s in STOPPED after a self-test", control_name(flop));
    else what = $sformatf("%s in STOPPED", control_name(flop));
    done_pass = selftest_first ?
        (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT) : 32'h0;

    // a start pulse would show in the state or in BUSY on t + 1
    fork
      deposit(flop, 0, after, CAUSE_CONFIG_PARITY, 1, what);
      if (flop inside {FLOP_CMD_START, FLOP_CMD_START_COPY, FLOP_START, FLOP_START_COPY})
        check_at(after + 1, LSC_REG_STATUS, 32'(ST_STOPPED), STATUS_STATE_AND_CAUSES, what);
      else check_at(after + 1, LSC_REG_SELFTEST, done_pass, '1, what);
    join
    guard_failed(CAUSE_CONFIG_PARITY, after + 2, what);
    rd_check(LSC_REG_SELFTEST, done_pass);
    read_back();
  endtask

  // the group flags behind the check and their copy
  task test_flags_behind_fatal();
    control_pass(FLOP_FLAGS_BEHIND, CAUSE_CONFIG_PARITY, 0, EFFECT_NONE);
    control_pass(FLOP_FLAGS_BEHIND, CAUSE_CONFIG_PARITY, 1, EFFECT_NONE);
    control_pass(FLOP_FLAGS_BEHIND_COPY, CAUSE_CONFIG_PARITY, 1, EFFECT_NONE);
  endtask

  // A request held on the port by the system is upset in the cycle the system becomes ready. The
  // port shows no request, the block counts it as taken, and FAILED follows on t + 2.
  localparam int HELD_WRITE = 0;
  localparam int HELD_READ = 1;
  localparam int HELD_DEVICE = 2;

  task test_port_upset_accepted();
    port_upset_pass(HELD_WRITE, FLOP_SYS_WDATA);
    port_upset_pass(HELD_WRITE, FLOP_SYS_ADDR);
    port_upset_pass(HELD_READ, FLOP_SYS_ADDR);
    port_upset_pass(HELD_DEVICE, FLOP_SYS_ADDR);
    port_upset_pass(HELD_WRITE, FLOP_SYS_PARITY);

    // the valid bit set on an empty register repeats nothing
    guard_pass(FLOP_SYS_VALID, 0, CAUSE_PORT_PARITY, 0, 1, "u_bus.sys_valid_q with the port empty",
               EFFECT_PORT);
    read_back();
  endtask

  task port_upset_pass(int kind, int flop);
    int at, z;
    longint id, after, lost;
    logic [31:0] target;
    int unsigned pops_before;
    string what, kind_text;
    upset_bring_up();
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = 2;
    sys_cfg.latency_max = 2;
    z = meet_zero();
    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 3; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 1)));
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    case (kind)
      HELD_WRITE: begin
        target = 32'h340;
        put(at, encode_mem(OP_SW, 0, z, REGION_MEM, target));
        put(at, encode_mem(OP_SW, 1, z, REGION_MEM, target + 4));
      end
      HELD_READ: begin
        target = 32'h380;
        put(at, encode_mem(OP_LW, 4, z, REGION_MEM, target));
      end
      default: begin
        target = DEV0_BASE;
        put(at, encode_mem(OP_LW, 4, z, REGION_DEV0, 0));
      end
    endcase
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    meet_end_program(at);
    pops_before = dev0_pops;
    start_program();
    sys_cfg.ready_percent = 0;

    // the request waits on the port
    id = -1;
    for (int n = 0; n < 400 && id < 0; n++) begin
      tick();
      if (model.port_held && model.bus_port >= 0 && model.requests.exists(model.bus_port) &&
          model.requests[model.bus_port].addr == target)
        id = model.bus_port;
    end
    if (id < 0) begin
      tb_error($sformatf("testbench: no request to 0x%08h waited on the system port", target));
      return;
    end

    // ready is drawn on each falling edge, so setting it just after this one makes the system
    // ready in exactly the cycle after the deposit
    #1;
    sys_cfg.ready_percent = 100;
    after = next_edge();
    if (kind == HELD_WRITE) kind_text = "a write to";
    else kind_text = "a read of";
    what = $sformatf("%s with %s 0x%08h on the port, the system ready", control_name(flop),
                     kind_text, target);
    deposit(flop, kind == HELD_WRITE && flop == FLOP_SYS_WDATA ? $urandom_range(31, 0) : 4, after,
            CAUSE_PORT_PARITY, 1, what, EFFECT_PORT);
    lost = model.port_lost;
    if (lost != id)
      tb_error($sformatf("testbench: %s, the model's port held request %0d, not %0d", what, lost,
                         id));
    guard_failed(CAUSE_PORT_PARITY, after + 2, what);
    tick(10);
    if (kind == HELD_WRITE && sys_mem.exists(30'(target >> 2)))
      tb_error($sformatf("%s: the write reached the memory", what));
    if (kind == HELD_DEVICE && dev0_pops != pops_before)
      tb_error($sformatf("%s: the device was read %0d times", what, dev0_pops - pops_before));
    read_back();
  endtask

  // A normal read waits at the buffer head behind a read the system holds on the port, and one
  // bit of its entry is inverted. It leaves on the edge the port frees, REQUEST_PARITY follows,
  // the port holds the read from the system and PORT_PARITY comes one edge later.
  task test_request_read_held();
    for (int k = 0; k < 4; k++) request_read_pass(k == 3 ? 70 : 1 + $urandom_range(67, 0));
  endtask

  task request_read_pass(int entry_bit);
    int at, z;
    longint after, found;
    longint unsigned reads_before;
    logic [31:0] second_addr;
    string what;
    upset_bring_up();
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = 2;
    sys_cfg.latency_max = 2;
    z = meet_zero();
    second_addr = 32'h3C0;
    prog.delete();
    at = int'(boot_pc >> 2);
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    put(at, encode_mem(OP_LW, 4, z, REGION_MEM, 32'h380));
    put(at, encode_mem(OP_LW, 5, z, REGION_MEM, second_addr));
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    meet_end_program(at);
    reads_before = sys_read_accepts;
    start_program();
    sys_cfg.ready_percent = 0;

    // the first read held on the port, the second alone at the buffer head
    found = -1;
    for (int n = 0; n < 400 && found < 0; n++) begin
      tick();
      if (model.port_held && model.bus_buffer.size() == 1 &&
          model.requests.exists(model.bus_buffer[0]) &&
          model.requests[model.bus_buffer[0]].addr == second_addr)
        found = model.bus_buffer[0];
    end
    if (found < 0) begin
      tb_error("testbench: the second read never waited at the buffer head behind the first");
      return;
    end
    after = next_edge();
    what = $sformatf("head_q[%0d] of a read of 0x%08h waiting for the port", entry_bit,
                     second_addr);
    deposit(FLOP_REQ_HEAD_PARITY, entry_bit, after, CAUSE_REQUEST_PARITY, 1, what);
    tick(3);
    sys_cfg.ready_percent = 100;
    for (int n = 0; n < 40 && model.request_fatal_due < 0; n++) tick();
    if (model.request_fatal_due < 0) begin
      tb_error($sformatf("%s: the model never had the read leave the buffer", what));
      return;
    end
    if (model.port_lost != found)
      tb_error($sformatf("testbench: %s left the buffer as request %0d, not %0d", what,
                         model.port_lost, found));
    tick(4);
    if (sys_read_accepts - reads_before != 1)
      tb_error($sformatf("%s: %0d reads reached the system, only the first may", what,
                         sys_read_accepts - reads_before));
    guard_failed(CAUSE_REQUEST_PARITY, model.request_fatal_due, what, CAUSE_PORT_PARITY);
    read_back();
  endtask

  // The recovery controller's output flops and recorded causes, in STOPPED and under traffic. An
  // output is inverted in the cycle after the upset, fatal_o stays high, a recorded cause reads
  // inverted from then on, and nothing else happens before FAILED. The controller's checker
  // holds the outputs to the state, which the deposits break, so the checkers are off.
  task test_control_outputs_fatal();
    int flops[$];
    int code;
    checkers_off = 1;
    flops = '{FLOP_CTRL_MISMATCH, FLOP_CTRL_RB_ACK, FLOP_CTRL_FATAL};
    foreach (flops[k])
      for (int traffic = 0; traffic < 2; traffic++)
        control_pass(flops[k], CAUSE_CONTROL_PARITY, traffic, flops[k] == FLOP_CTRL_MISMATCH ?
                     EFFECT_MISMATCH_OUT : flops[k] == FLOP_CTRL_RB_ACK ? EFFECT_RB_ACK_OUT :
                     EFFECT_FATAL_OUT);
    for (int traffic = 0; traffic < 2; traffic++) begin
      code = $urandom_range(CAUSE_RESTORE_PARITY, 0);
      cause_pass(code, traffic);
    end
  endtask

  task cause_pass(int code, bit traffic);
    longint after;
    string what;
    if (traffic) guard_traffic();
    else upset_bring_up();
    after = next_edge() + 1;
    what = $sformatf("u_ctrl.cause_q[%0d] in %s", code, traffic ? "RUN" : "STOPPED");
    fork
      deposit(FLOP_CTRL_CAUSE, code, after, CAUSE_CONTROL_PARITY, 1, what, EFFECT_CAUSE);
      check_at(after + 1, LSC_REG_STATUS, status_with(traffic ? ST_RUN : ST_STOPPED, code),
               STATUS_STATE_AND_CAUSES, what);
    join
    guard_failed(CAUSE_CONTROL_PARITY, after + 2, what, code);
    read_back();
  endtask
