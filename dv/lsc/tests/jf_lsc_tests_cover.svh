  // pair_isolate_i seen in STOPPED, FROZEN, DRAIN and ACKED
  task test_isolate_states();
    bit [2:0] states[] = '{ST_STOPPED, ST_FROZEN, ST_DRAIN, ST_ACKED};
    foreach (states[k]) isolate_state_pass(states[k]);
  endtask

  function string isolate_state_name(bit [2:0] st);
    case (st)
      ST_STOPPED: return "STOPPED";
      ST_RUN: return "RUN";
      ST_FROZEN: return "FROZEN";
      ST_DRAIN: return "DRAIN";
      ST_RESTORE: return "RESTORE";
      ST_ACKED: return "ACKED";
      ST_ISOLATED: return "ISOLATED";
      default: return "FAILED";
    endcase
  endfunction

  // brings the pair into state st and leaves it there for at least a few cycles
  task isolate_enter(bit [2:0] st);
    prog_cfg_t c;
    int n;
    case (st)
      ST_FROZEN: begin
        make_small_program(400);
        start_program();
        tick(60);
        fault[1].out_edge = next_edge() + 1;
        fault[1].out_bit = CMP_MISC_LSB;
        fault[1].out_cycles = 1;
        wait_state(ST_FROZEN, 50, "freeze");
        tick(4);
        if (!vif.mismatch) tb_error("mismatch_o low in FROZEN");
      end

      // a rollback requested just after a slow read was accepted drains until its response
      ST_DRAIN: begin
        c = default_program();
        c.length = 400;
        c.device_percent = 0;
        sys_cfg.ready_percent = 100;
        sys_cfg.latency_min = 40;
        sys_cfg.latency_max = 40;
        make_program(c);
        start_program();
        tick(30);
        for (n = 0; n < 4000 && (read_edges.size() == 0 || read_edges[$] != next_edge() - 1); n++)
          tick();
        if (n == 4000) tb_error("testbench: no read reached the system");
        vif.rb_req = 1;
        wait_state(ST_DRAIN, 20, "drain");
      end

      ST_ACKED: begin
        make_small_program(300);
        start_program();
        tick(50);
        vif.rb_req = 1;
        wait_state(ST_ACKED, 4 * SW + 200, "acknowledge");
        tick(2);
        if (!vif.rb_ack) tb_error("rb_ack_o low in ACKED");
      end

      default: ;
    endcase
  endtask

  task isolate_state_pass(bit [2:0] st);
    longint e0;
    string what;
    what = $sformatf("isolation in %s", isolate_state_name(st));
    bring_up();
    isolate_enter(st);

    // sampled first at e0 and seen on e0 + 3
    @(negedge vif.clk);
    e0 = next_edge();
    vif.pair_isolate = 1;
    before_edge(e0 + 3);
    if (model.state != st)
      tb_error($sformatf("testbench: %s, state %0d at [%0d]", what, model.state, e0 + 2));
    at_edge(e0 + 4);
    @(negedge vif.clk);
    check_eq($sformatf("%s: ISOLATED entered", what), e0 + 3, model.last_isolate_edge);
    check_eq($sformatf("%s: state", what), ST_ISOLATED, model.state);
    if (vif.rb_ack) tb_error($sformatf("%s: rb_ack_o high", what));
    if (vif.mismatch) tb_error($sformatf("%s: mismatch_o high", what));
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, 32'h1 << EV_ISOLATED);
    rd_check(LSC_REG_CTRL, 32'h1, 32'h1);

    // CTRL.RUN has no effect, the self-test is refused and the regions stay writable
    wr(LSC_REG_CTRL, 32'h1);
    wr_rej(LSC_REG_SELFTEST, 32'h1);
    wr(LSC_REG_DEV0_BASE, DEV0_BASE);
    wr(LSC_REG_DEV1_MASK, DEV_MASK);

    // the handshake is ignored, both ways
    vif.rb_req = !vif.rb_req;
    tick(SW + 20);
    vif.rb_req = !vif.rb_req;
    tick(SW + 20);
    if (vif.rb_ack) tb_error($sformatf("%s: rb_ack_o high after a handshake", what));
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);

    // a fall of pair_isolate_i does not leave ISOLATED
    vif.pair_isolate = 0;
    vif.rb_req = 0;
    tick(20);
    check_eq($sformatf("%s: state after pair_isolate_i fell", what), ST_ISOLATED, model.state);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    model.final_check();
    measure($sformatf("%s: ISOLATED on edge %0d", what, model.last_isolate_edge));
  endtask

  // a SYNDROME clear that takes effect d edges after the capture edge X + 1
  task test_syndrome_clear_capture();
    prog_cfg_t c;
    longint t, x, w;
    logic [31:0] value, captured;
    int copy, flip_bit;
    bring_up();
    c = default_program();
    c.length = 1500;
    c.device_percent = 0;
    random_system(0);
    make_program(c);
    fcu_latency_min = 20;
    fcu_latency_max = 30;
    fcu_auto = 1;
    start_program();
    for (int d = -2; d <= 2; d++) begin
      wait_running();
      if (model.safe_pc == halt_pc) begin
        tb_error($sformatf("program ended before the pass with d %0d", d));
        break;
      end

      // an output flip of either copy, checked on x
      copy = $urandom_range(1, 0);
      flip_bit = $urandom_range(CMP_W - 1, 0);
      captured = 32'h8000_0000 | (32'h1 << (flip_bit / 32));
      fault[copy].out_edge = next_edge() + 8;
      fault[copy].out_bit = flip_bit;
      fault[copy].out_cycles = 1;
      t = copy == 0 ? fault[copy].out_edge : fault[copy].out_edge - LAG;
      x = t + LAG + 2;
      w = x + 1 + d;
      write_at(w, LSC_REG_SYNDROME, 32'h8000_0000);
      at_edge(w + 2);
      @(negedge vif.clk);
      check_eq($sformatf("d %0d: freeze edge", d), x, model.last_freeze_edge);

      // an earlier clear leaves the capture, a later one clears it, and on the same edge
      // either outcome is allowed
      rd(LSC_REG_SYNDROME, value);
      if (d < 0) check_eq($sformatf("d %0d: SYNDROME", d), captured, value);
      else if (d > 0) check_eq($sformatf("d %0d: SYNDROME", d), 0, value);
      else if (value != captured && value != 0)
        tb_error($sformatf("d 0: SYNDROME 0x%08h, neither the capture 0x%08h nor clear", value,
                           captured));
      if (value != 0) rd_check(LSC_REG_MISMATCH_CYCLE_LO, 32'(x));
      measure($sformatf("clear on the capture edge %s: SYNDROME 0x%08h", meet_signed(d), value));
      wr(LSC_REG_SYNDROME, 32'h8000_0000);
      wait_state(ST_RUN, 2000, "recovery");
    end
    rd_check(LSC_REG_MISMATCH_COUNT, 5);
    fcu_latency_min = 2;
    fcu_latency_max = 12;
    run_to_halt();
    check_final_state();
  endtask
