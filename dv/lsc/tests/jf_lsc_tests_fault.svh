  // random programs with no fault: no mismatch, and the end state of the interpreter
  task test_program(bit backpressure);
    prog_cfg_t c;
    bring_up();
    for (int round = 0; round < 2; round++) begin
      c = default_program();
      c.length = $urandom_range(500, 250);
      c.window_words = $urandom_range(64, 4);
      c.device_percent = $urandom_range(10, 1);
      c.read_errors = backpressure;
      random_system(backpressure);
      if (round > 0) begin
        reset_block(2);
        config_devices();
      end
      make_program(c);
      noise_on = 1;
      fork
        input_noise();
      join_none
      start_program();
      run_to_halt();
      noise_on = 0;
      check_eq("mismatches in a fault-free run", 0, model.mismatches_checked);
      rd_check(LSC_REG_MISMATCH_COUNT, 0);
      check_final_state();
    end
    measure($sformatf("%0d requests, %0d writes and %0d device reads reached the system",
                      model.requests_taken, model.writes_issued, model.device_reads_issued));
  endtask

  // an interrupt source on the first input, acknowledged by the handler's device write
  task test_program_interrupts();
    prog_cfg_t c;
    bring_up();
    c = default_program();
    c.length = 600;
    c.device_percent = 6;
    random_system($urandom_range(1, 0));
    make_program(c);
    start_program();
    fork
      irq_source(6);
    join_none
    tick(20);
    run_to_halt();
    check_eq("mismatches with interrupts", 0, model.mismatches_checked);
    check_final_state(1);
    measure($sformatf("%0d interrupts raised, %0d acknowledged", irq_raised, irq_acks));
  endtask

  // waits until the pair has run long enough after a restart for every cycle to be compared
  task wait_running(int settle = 0);
    for (int n = 0; n < 20000; n++) begin
      if (model.state == ST_RUN && next_edge() > model.run_edge + LAG + 8 + settle && !fcu_busy &&
          !vif.mismatch)
        return;
      tick();
    end
    tb_error("pair not running");
  endtask

  // a single output flip in one copy: checked on t + LAG + 2, mismatch_o on t + LAG + 3
  task test_detection();
    prog_cfg_t c;
    logic [31:0] value;
    int faults, copy, flip_bit;
    longint t, x;
    bring_up();
    c = default_program();
    c.length = 1500;
    c.device_percent = 5;
    random_system(1);
    make_program(c);
    fcu_latency_min = 20;
    fcu_latency_max = 30;
    fcu_auto = 1;
    start_program();
    faults = 0;
    while (faults < 16 && model.safe_pc != halt_pc) begin
      tick($urandom_range(80, 10));
      wait_running();
      if (model.safe_pc == halt_pc) break;
      copy = $urandom_range(1, 0);
      flip_bit = $urandom_range(CMP_W - 1, 0);
      fault[copy].out_edge = next_edge() + 1;
      fault[copy].out_bit = flip_bit;
      fault[copy].out_cycles = 1;
      t = copy == 0 ? fault[copy].out_edge : fault[copy].out_edge - LAG;
      x = t + LAG + 2;
      at_edge(x + 4);
      @(negedge vif.clk);
      check_eq($sformatf("copy %0d bit %0d at edge %0d: freeze edge", copy, flip_bit,
                         fault[copy].out_edge), x, model.last_freeze_edge);
      check_eq($sformatf("copy %0d bit %0d: mismatch_o rise edge", copy, flip_bit), x + 1,
               mismatch_rise_edge);
      rd(LSC_REG_MISMATCH_CYCLE_LO, value);
      check_eq("MISMATCH_CYCLE_LO", x, value);
      rd(LSC_REG_SYNDROME, value);
      check_eq("SYNDROME", 32'h8000_0000 | (32'h1 << (flip_bit / 32)), value);
      wr(LSC_REG_SYNDROME, 32'h8000_0000);
      faults++;
      wait_state(ST_RUN, 2000, "recovery");
    end
    if (faults < 8) tb_error($sformatf("only %0d faults injected", faults));
    fcu_latency_min = 2;
    fcu_latency_max = 12;
    run_to_halt();
    check_final_state();
    measure($sformatf("%0d single-cycle output faults, each checked on t + LAG + 2", faults));
  endtask

  // single faults of one kind at random cycles, each recovered by a rollback
  task test_recovery(int kind);
    prog_cfg_t c;
    int faults, copy;
    bring_up();
    c = default_program();
    c.length = 1200;
    c.device_percent = 6;
    random_system($urandom_range(1, 0));
    make_program(c);
    fcu_auto = 1;
    start_program();
    faults = 0;
    while (faults < 12 && model.safe_pc != halt_pc) begin
      tick($urandom_range(120, 5));
      if (model.state != ST_RUN) continue;
      copy = $urandom_range(1, 0);
      case (kind)
        0: begin
          fault[copy].reg_edge = next_edge();
          fault[copy].reg_idx = $urandom_range(SW - 1, 0);
          fault[copy].reg_bit = $urandom_range(31, 0);
        end
        1: begin
          fault[copy].out_edge = next_edge() + 1;
          fault[copy].out_bit = $urandom_range(CMP_W - 1, 0);
          fault[copy].out_cycles = $urandom_range(3, 1);
        end
        default: begin
          fault[copy].ret_pc = trace_pc(model.commits + $urandom_range(12, 2));
          fault[copy].ret_bit = CMP_RET_VALID + 1 + $urandom_range(CMP_RET_BUS - CMP_RET_VALID - 1, 0);
          fault[copy].ret_left = 1;
        end
      endcase
      faults++;
      tick(LAG + 30);
      fault[copy].ret_left = 0;
    end
    run_to_halt();
    check_final_state();
    measure($sformatf("%0d faults of kind %0d injected, %0d applied, %0d rollbacks", faults, kind,
                      faults_applied[0] + faults_applied[1], fcu_rollbacks));
    if (fcu_rollbacks == 0) tb_error("no fault led to a rollback");
  endtask

  // the PC of the instruction executed n-th on the interpreter
  function logic [31:0] trace_pc(longint unsigned n);
    jf_lsc_iss walk;
    walk = new(SW, boot_pc, sys_cfg.read_errors);
    walk.take_system();
    walk.run(n);
    return walk.pc;
  endfunction

  // a fault that comes back on every retry until it stops, then a permanent one
  task test_recovery_recurring();
    prog_cfg_t c;
    int rollbacks;
    bring_up();
    c = default_program();
    c.length = 500;
    random_system(0);
    make_program(c);
    fcu_auto = 1;
    start_program();
    for (int copy = 0; copy < 2; copy++) begin
      tick(60);
      rollbacks = fcu_rollbacks;
      fault[copy].ret_pc = trace_pc(model.commits + 20);
      fault[copy].ret_bit = CMP_RET_DATA_LSB + $urandom_range(31, 0);
      fault[copy].ret_left = 3;
      for (int n = 0; n < 20000 && fcu_rollbacks < rollbacks + 3; n++) tick();
      wait_state(ST_RUN, 2000, "recovery");
      tick(200);
      check_eq($sformatf("rollbacks for a fault recurring 3 times in copy %0d", copy), rollbacks + 3,
               fcu_rollbacks);
    end
    run_to_halt();
    check_final_state();

    // a permanent fault: the FCU gives up after its retry limit and isolates the pair
    fcu_limit = fcu_rollbacks + 3;
    fault[0].out_edge = next_edge() + 1;
    fault[0].out_bit = CMP_MISC_LSB + MISC_W - 1;
    fault[0].out_cycles = 1000000;
    wait_state(ST_ISOLATED, 20000, "isolation after the retry limit");
    tick(20);
    vif.rb_req = 1;
    tick(20);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    vif.rb_req = 0;
    fault_clear();
    model.final_check();
  endtask

  // rollbacks requested by the FCU for another fault of the pair, at random cycles
  task test_rollback_requests();
    prog_cfg_t c;
    bring_up();
    c = default_program();
    c.length = 800;
    c.device_percent = 8;
    random_system(1);
    make_program(c);
    start_program();
    for (int k = 0; k < 12; k++) begin
      tick($urandom_range(150, 1));
      if (model.safe_pc == halt_pc) break;
      fcu_rollback();
    end
    run_to_halt();
    check_final_state();
  endtask

  // rb_req_i at each cycle between a device read's issue and its response: one pop only
  task test_rollback_device_read();
    prog_cfg_t c;
    longint seen;
    int latency;
    bring_up();
    c = default_program();
    c.length = 1500;
    c.device_percent = 25;
    latency = 14;
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = latency;
    sys_cfg.latency_max = latency;
    make_program(c);
    start_program();
    for (int d = 0; d <= latency + 2; d++) begin
      seen = sys_device_read_edge;
      for (int n = 0; n < 5000 && sys_device_read_edge == seen; n++) tick();
      if (sys_device_read_edge == seen) break;
      if (d > 0) tick(d - 1);
      fcu_rollback();
      wait_state(ST_RUN, 200, "restart");
    end
    run_to_halt();
    check_final_state();
    measure($sformatf("%0d device reads reached the system, %0d answered from the replay",
                      model.device_reads_issued, model.replays_answered));
    if (model.replays_answered == 0) tb_error("no device read was answered from the replay");
  endtask

  // an interrupt raised while a device read is outstanding, and a fault in that read's retire
  task test_replay_interrupt();
    prog_cfg_t c;
    longint seen;
    int acks;
    logic [31:0] status;
    bring_up();
    c = default_program();
    c.length = 800;
    c.device_percent = 20;
    sys_cfg.latency_min = 10;
    sys_cfg.latency_max = 12;
    make_program(c);
    fcu_auto = 1;
    start_program();
    for (int k = 0; k < 4; k++) begin
      seen = sys_device_read_edge;
      for (int n = 0; n < 5000 && sys_device_read_edge == seen; n++) tick();
      if (sys_device_read_edge == seen) break;
      acks = irq_acks;
      vif.in[0] = 1;
      irq_raised++;
      fault[k % 2].ret_pc = ANY_DEVICE_READ;
      fault[k % 2].ret_bit = CMP_RET_DATA_LSB + $urandom_range(31, 0);
      fault[k % 2].ret_left = 1;
      wait_state(ST_FROZEN, 100, "freeze on the device read's retire");
      tick(2);
      rd(LSC_REG_STATUS, status);
      if (!status[LSC_STATUS_REPLAY_BIT] || !status[LSC_STATUS_HOLD_BIT])
        tb_error($sformatf("STATUS 0x%08h while frozen after a device read, REPLAY and HOLD expected",
                           status));
      for (int n = 0; n < 5000 && irq_acks == acks; n++) tick();
      vif.in[0] = 0;
      tick(100);
    end
    run_to_halt();
    check_final_state(1);
    measure($sformatf("%0d replays answered, %0d interrupts", model.replays_answered, irq_acks));
  endtask

  // rb_req_i seen on S to rb_ack_o: D + SW + 3 from FROZEN, D + SW + 4 from RUN
  task test_restore_time();
    prog_cfg_t c;
    longint e0, ack, from_frozen;
    bit ok;
    bring_up();
    make_small_program(60);
    start_program();
    run_to_halt();

    // from FROZEN with an idle bus
    fault[1].out_edge = next_edge() + 1;
    fault[1].out_bit = CMP_MISC_LSB;
    fault[1].out_cycles = 1;
    wait_state(ST_FROZEN, 40, "freeze");
    tick(3);
    e0 = next_edge();
    fcu_rollback_measured(ack);
    check_eq("restore time from FROZEN, idle bus, from e0", SW + 7, ack - e0);
    from_frozen = ack - e0 - 3;
    check_eq("drain cycles, idle bus", 1, model.last_drain_cycles);

    // from RUN with an idle bus
    wait_state(ST_RUN, 20, "restart");
    tick(10);
    e0 = next_edge();
    fcu_rollback_measured(ack);
    check_eq("restore time from RUN, idle bus, from e0", SW + 8, ack - e0);
    measure($sformatf("idle bus: rb_req_i seen to rb_ack_o %0d cycles from FROZEN, %0d from RUN, STATE_WORDS %0d",
                      from_frozen, ack - e0 - 3, SW));

    // from RUN with slow reads outstanding and writes queued
    reset_block(2);
    config_devices();
    c = default_program();
    c.length = 800;
    c.window_words = 256;
    sys_cfg.latency_min = 25;
    sys_cfg.latency_max = 40;
    sys_cfg.ready_percent = 60;
    make_program(c);
    start_program();
    for (int k = 0; k < 6; k++) begin
      tick($urandom_range(60, 20));
      if (model.safe_pc == halt_pc) break;
      for (int n = 0; n < 2000 && (read_edges.size() == 0 || read_edges[$] != next_edge() - 1); n++)
        tick();
      e0 = next_edge();
      fcu_rollback_measured(ack);
      check_eq("restore time from RUN with a busy bus", model.last_drain_cycles + SW + 4 + 3, ack - e0);
      if (model.last_drain_cycles < 2) tb_error("busy bus drained in one cycle");
      measure($sformatf("busy bus: drain %0d cycles, rb_req_i seen to rb_ack_o %0d cycles",
                        model.last_drain_cycles, ack - e0 - 3));
      wait_state(ST_RUN, 200, "restart");
    end
    run_to_halt();
    check_final_state();
  endtask

  // the handshake with the edge rb_ack_o rose, rb_req_i first sampled high at the next edge
  task fcu_rollback_measured(output longint ack);
    bit ok;
    fcu_busy = 1;
    fcu_handshake(ok);
    fcu_busy = 0;
    ack = rb_ack_rise_edge;
  endtask

  // isolation in RUN and during RESTORE
  task test_isolate();
    longint e0;
    bring_up();
    make_small_program(400);
    start_program();
    tick(80);
    @(negedge vif.clk);
    e0 = next_edge();
    vif.pair_isolate = 1;
    at_edge(e0 + 5);
    check_eq("ISOLATED on e0 + 3", e0 + 3, model.last_isolate_edge);
    check_eq("state after isolation", ST_ISOLATED, model.state);
    vif.rb_req = 1;
    tick(30);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    vif.rb_req = 0;
    vif.pair_isolate = 0;
    tick(10);

    // isolation while the safe state is restored
    reset_block(2);
    config_devices();
    start_program();
    tick(50);
    vif.rb_req = 1;
    wait_state(ST_RESTORE, 100, "restore");
    tick($urandom_range(SW - 4, 1));
    e0 = next_edge();
    vif.pair_isolate = 1;
    before_edge(e0 + 3);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    wait_state(ST_ISOLATED, 10, "isolation in RESTORE");
    measure($sformatf("isolated on edge %0d, %0d edges into RESTORE", model.last_isolate_edge,
                      model.last_isolate_edge - model.restore_edge));
    tick(SW + 10);
    if (vif.rb_ack) tb_error("rb_ack_o high after isolation in RESTORE");
    vif.rb_req = 0;
    vif.pair_isolate = 0;
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, 32'h1 << EV_ISOLATED);
    model.final_check();
  endtask
