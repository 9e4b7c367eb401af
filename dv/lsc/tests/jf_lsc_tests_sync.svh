  // the rollback synchronizer with one chain late or forced apart

  // deposits planned per cycle, made by the testbench top between edges
  sync_force_t sync_plan[$];

  function void sync_prune();
    sync_force_t later[$];
    later = sync_plan.find(d) with (d.cycle > edge_num);
    sync_plan = later;
  endfunction

  // a synchronizer flop that reads value in cycle [cycle]
  task sync_hold(int index, int flop, bit value, longint cycle);
    if (cycle <= edge_num) begin
      tb_error($sformatf("testbench: synchronizer deposit for cycle %0d planned at edge %0d", cycle,
                         edge_num));
      return;
    end
    sync_plan.push_back('{cycle: cycle, index: index, flop: flop, value: value});
    model.sync_force(index, flop, value, cycle);
  endtask

  // Chain b's first flop one edge behind chain a's, for a port whose value first sampled at e0 is
  // first: it reads the value before e0 in cycle e0 and first in cycle e0 + 1, then resumes.
  task chain_b_late(int index, longint e0, bit earlier, bit first);
    sync_hold(index, SYNC_B1, earlier, e0);
    sync_hold(index, SYNC_B1, first, e0 + 1);
  endtask

  function string sync_port_name(int index);
    return index == 0 ? "rb_req_i" : "pair_isolate_i";
  endfunction

  function string sync_flop_name(int flop);
    case (flop)
      SYNC_A1: return "u_chain_a.stage1_q";
      SYNC_A2: return "u_chain_a.stage2_q";
      SYNC_B1: return "u_chain_b.stage1_q";
      SYNC_B2: return "u_chain_b.stage2_q";
      SYNC_HELD_A: return "held_a_q";
      default: return "held_b_q";
    endcase
  endfunction

  task drive_sync_port(int index, bit value);
    if (index == 0) vif.rb_req = value;
    else vif.pair_isolate = value;
  endtask

  // the first sync error edge after a clear, -1 for none
  function longint first_sync_error();
    return model.sync_error_edges.size() > 0 ? model.sync_error_edges[0] : -1;
  endfunction

  task sync_traffic(int length);
    prog_cfg_t c;
    upset_bring_up();
    c = default_program();
    c.length = length;
    random_system(1);
    make_program(c);
    start_program();
    tick($urandom_range(80, 20));
  endtask

  // no SYNC_ERROR, no FATAL, and fatal_o low
  task check_no_sync_error(string what);
    logic [31:0] events;
    check_eq($sformatf("%s: sync errors predicted", what), 0, model.sync_error_edges.size());
    rd(LSC_REG_IRQ_STATUS, events);
    check_eq($sformatf("%s: IRQ_STATUS.SYNC_ERROR", what), 0, events[EV_SYNC_ERROR]);
    check_eq($sformatf("%s: IRQ_STATUS.FATAL", what), 0, events[EV_FATAL]);
    check_eq($sformatf("%s: fatal_o", what), 0, vif.fatal);
  endtask

  // A one-cycle pulse on a port, sampled high at e0 only. Seen on e0 + 3, or on e0 + 4 with chain
  // b one edge late, and for one edge either way.
  task sync_pulse(int index, bit late, output longint seen);
    longint e0;
    @(negedge vif.clk);
    e0 = next_edge() + 1;
    model.sync_error_edges.delete();
    if (late) chain_b_late(index, e0, 0, 1);
    before_edge(e0);
    drive_sync_port(index, 1);
    @(negedge vif.clk);
    drive_sync_port(index, 0);
    seen = e0 + 3 + late;
    at_edge(seen + 2);
    @(negedge vif.clk);
  endtask

  // A request seen for one edge in RUN freezes the pair and, with no second edge, the pair stays
  // in FROZEN without mismatch_o until a full request moves it on.
  task test_sync_rb_pulse_late();
    for (int late = 0; late < 2; late++) rb_pulse_pass(late);
  endtask

  task rb_pulse_pass(bit late);
    longint seen;
    string what;
    what = late ? "rb_req_i pulse, chain b one edge late" : "rb_req_i pulse, chains together";
    sync_traffic(500);
    wait_state(ST_RUN, 10, what);
    sync_pulse(0, late, seen);
    check_eq($sformatf("%s: FROZEN on", what), seen, model.last_freeze_edge);
    check_eq($sformatf("%s: request seen on", what), seen, model.last_rb_seen);
    tick(20);
    check_eq($sformatf("%s: state 20 cycles on", what), ST_FROZEN, model.state);
    rd_check(LSC_REG_STATUS, 32'(ST_FROZEN), STATUS_STATE_AND_CAUSES);
    check_eq($sformatf("%s: mismatch_o", what), 0, vif.mismatch);
    check_eq($sformatf("%s: rb_ack_o", what), 0, vif.rb_ack);
    rd_check(LSC_REG_IRQ_STATUS, 0, 32'h1 << EV_MISMATCH);
    check_no_sync_error(what);

    fcu_rollback();
    run_to_halt();
    check_final_state();
    check_no_sync_error(what);
    measure($sformatf("%s: seen on e0 + %0d, FROZEN until the next request, no error", what,
                      3 + late));
  endtask

  // an isolation seen for one edge isolates the pair for good
  task test_sync_isolate_pulse_late();
    for (int late = 0; late < 2; late++) isolate_pulse_pass(late);
  endtask

  task isolate_pulse_pass(bit late);
    longint seen;
    string what;
    what = late ? "pair_isolate_i pulse, chain b one edge late" :
        "pair_isolate_i pulse, chains together";
    sync_traffic(500);
    wait_state(ST_RUN, 10, what);
    sync_pulse(1, late, seen);
    check_eq($sformatf("%s: ISOLATED on", what), seen, model.last_isolate_edge);
    vif.rb_req = 1;
    tick(30);
    check_eq($sformatf("%s: state 30 cycles on", what), ST_ISOLATED, model.state);
    rd_check(LSC_REG_STATUS, 32'(ST_ISOLATED), STATUS_STATE_AND_CAUSES);
    check_eq($sformatf("%s: rb_ack_o", what), 0, vif.rb_ack);
    vif.rb_req = 0;
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, 32'h1 << EV_ISOLATED);
    check_no_sync_error(what);
    model.final_check();
    measure($sformatf("%s: ISOLATED on e0 + %0d, no error", what, 3 + late));
  endtask

  // four-phase handshakes whose rise and fall each reach chain b one edge late
  task test_sync_handshake_late();
    longint e0, f0, ack;
    string what;
    sync_traffic(800);
    for (int k = 0; k < 4; k++) begin
      what = $sformatf("handshake %0d, chain b one edge late", k);
      wait_state(ST_RUN, 200, what);
      tick($urandom_range(60, 5));
      model.sync_error_edges.delete();

      // the rise is seen on e0 + 4, from RUN: FROZEN, then DRAIN on the next edge
      @(negedge vif.clk);
      e0 = next_edge() + 1;
      chain_b_late(0, e0, 0, 1);
      before_edge(e0);
      fcu_busy = 1;
      vif.rb_req = 1;
      for (int n = 0; n < 4000 && !vif.rb_ack; n++) tick();
      ack = edge_num;
      check_eq($sformatf("%s: FROZEN on", what), e0 + 4, model.last_freeze_edge);
      check_eq($sformatf("%s: DRAIN on", what), e0 + 5, model.drain_edge);
      check_eq($sformatf("%s: rb_ack_o rise", what), e0 + 4 + model.last_drain_cycles + SW + 4, ack);

      // the fall is seen on f0 + 4, where ACKED gives way to RUN
      tick(draw(fcu_latency_min, fcu_latency_max));
      @(negedge vif.clk);
      f0 = next_edge() + 1;
      chain_b_late(0, f0, 1, 0);
      before_edge(f0);
      vif.rb_req = 0;
      before_edge(f0 + 4);
      check_eq($sformatf("%s: rb_ack_o at [f0 + 3]", what), 1, vif.rb_ack);
      @(negedge vif.clk);
      check_eq($sformatf("%s: rb_ack_o at [f0 + 4]", what), 0, vif.rb_ack);
      check_eq($sformatf("%s: RUN on", what), f0 + 4, model.run_edge);
      fcu_busy = 0;
      fcu_rollbacks++;
      check_no_sync_error(what);
      measure($sformatf("%s: request seen on e0 + 4, drain %0d, rb_ack_o on e0 + %0d, RUN on f0 + 4",
                        what, model.last_drain_cycles, ack - e0));
    end
    run_to_halt();
    check_final_state();
  endtask

  // Chain flops forced against the other chain for 1, 2 and 5 cycles, and a held copy for one,
  // with the port low in RUN and rb_req_i high in ACKED. Two cycles of the same difference set
  // SYNC_ERROR, one sets nothing, and no level moves.
  task test_sync_chains_apart();
    int flops[4] = '{SYNC_A1, SYNC_B1, SYNC_A2, SYNC_B2};
    int durations[3] = '{1, 2, 5};
    sync_traffic(1500);
    for (int index = 0; index < SYNC_BITS; index++) begin
      foreach (flops[f]) foreach (durations[d]) chain_apart_pass(index, flops[f], durations[d], 0);
      chain_apart_pass(index, SYNC_HELD_A, 1, 0);
      chain_apart_pass(index, SYNC_HELD_B, 1, 0);
    end

    // with rb_req_i high in ACKED, against the high level
    vif.rb_req = 1;
    fcu_busy = 1;
    wait_state(ST_ACKED, 4 * SW + 200, "acknowledge");
    chain_apart_pass(0, SYNC_B1, 2, 1);
    chain_apart_pass(0, SYNC_A2, 2, 1);
    chain_apart_pass(0, SYNC_HELD_B, 1, 1);
    vif.rb_req = 0;
    wait_state(ST_RUN, 10, "run after the acknowledge");
    fcu_busy = 0;
    run_to_halt();
    check_final_state();
  endtask

  task chain_apart_pass(int index, int flop, int cycles, bit high);
    longint t, due;
    bit [2:0] state;
    logic [31:0] events;
    string what;
    what = $sformatf("%s %s at %0d for %0d cycles", sync_port_name(index), sync_flop_name(flop),
                     !high, cycles);
    tick($urandom_range(8, 3));
    state = model.state;

    // forced in cycles t to t + cycles - 1, a first flop's difference shows one edge later
    @(negedge vif.clk);
    t = next_edge() + 1;
    model.sync_error_edges.delete();
    for (int c = 0; c < cycles; c++) sync_hold(index, flop, !high, t + c);
    if (flop inside {SYNC_HELD_A, SYNC_HELD_B}) due = t + 1;
    else if (cycles >= 2) due = t + (flop inside {SYNC_A1, SYNC_B1} ? 3 : 2);
    else due = -1;

    // irq_o follows IRQ_STATUS one edge later
    if (due >= 0) begin
      before_edge(due + 1);
      check_eq($sformatf("%s: irq_o at [due]", what), 0, vif.irq);
      @(negedge vif.clk);
      check_eq($sformatf("%s: irq_o at [due + 1]", what), 1, vif.irq);
    end
    at_edge(t + cycles + 6);
    @(negedge vif.clk);
    check_eq($sformatf("%s: first sync error", what), due, first_sync_error());
    rd(LSC_REG_IRQ_STATUS, events);
    check_eq($sformatf("%s: IRQ_STATUS.SYNC_ERROR", what), due >= 0, events[EV_SYNC_ERROR]);
    check_eq($sformatf("%s: state", what), state, model.state);
    rd_check(LSC_REG_STATUS, 32'(state), STATUS_STATE_AND_CAUSES);
    check_eq($sformatf("%s: fatal_o", what), 0, vif.fatal);
    wr(LSC_REG_IRQ_STATUS, 32'h1 << EV_SYNC_ERROR);
    measure($sformatf("%s: %s", what, due >= 0 ? $sformatf("SYNC_ERROR on t + %0d", due - t) :
                                                    "no error"));
  endtask
