    // test_ack_i edges that reach chain B one edge after chain A

    jf_lbist_ack_sync_model ack_model;
    bit ack_level_at[longint];
    bit ack_fault_at[longint];

    // The model samples test_ack_i at every edge, as the first flops do, and keeps the level and
    // the fault of every cycle. A cycle is recorded at the next edge, so deposits made in it count.
    task start_ack_model();
      if (ack_model != null) return;
      ack_model = new();
      fork
        forever begin
          @(posedge vif.clk);
          ack_level_at[cycle] = ack_model.level();
          ack_fault_at[cycle] = ack_model.fault();
          if (!vif.rst_n) ack_model.reset();
          else ack_model.step(vif.test_ack);
        end
      join_none
    endtask

    // first edge after edge e at which the model's acknowledge is seen at value
    function longint ack_seen(bit value, longint e);
      for (longint n = e + 1; n <= cycle; n++)
        if (ack_level_at.exists(n - 1) && ack_level_at[n-1] == value) return n;
      return -1;
    endfunction

    // edge at which the model raises error_o for ACK_SYNC, from cycle t on
    function longint ack_fault_edge(longint t);
      for (longint n = t; n <= cycle; n++)
        if (ack_fault_at.exists(n) && ack_fault_at[n]) return n + 1;
      return -1;
    endfunction

    // a synchronizer flop holds value in the cycle after the last edge
    function void deposit_sync(sync_flop_t flop, bit value);
      ack_sync_flop = flop;
      ack_sync_value = value;
      ->deposit_ack_sync;
      ack_model.deposit(flop, value);
    endfunction

    // chain B's first flop holds value in the cycle after edge e
    task chain_b_at(longint e, bit value);
      after_edge(e);
      deposit_sync(SYNC_B1, value);
    endtask

    // test_ack_i driven to value after edge m reaches chain B one edge late
    task late_edge(longint m, bit value);
      chain_b_at(m + 1, !value);
      chain_b_at(m + 2, value);
    endtask

    task expect_no_ack_fault(string what, longint from);
      tick(3);
      expect_eq({what, ": ACK_SYNC in the model"}, -1, ack_fault_edge(from));
      expect_eq({what, ": error_o rise"}, -1, first_after(ev_error_rise, from));
      rd_check(LB_REG_INTFAULT, 32'h0);
    endtask

    // A one-cycle acknowledge while REQUEST waits for it is seen for one cycle: SETUP is entered,
    // and the acknowledge seen low in the first cycle of SETUP aborts the session.
    task late_pulse_in_request(bit late);
      string what;
      longint q, m, setup, r, idle;
      what = late ? "one-cycle acknowledge in REQUEST, chain B late" :
          "one-cycle acknowledge in REQUEST";
      set_config(3, 2, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      system.set_mode(jf_lbist_system::NEVER);
      system.check_lent = 0;
      chk_counts = 0;
      clear_events();
      wr(LB_REG_CTRL, 32'h1);
      q = host.last_done;
      model.count_run();
      sessions++;

      // the pulse
      m = q + 5;
      after_edge(m);
      system.force_ack(1);
      after_edge(m + 1);
      system.force_ack(0);
      if (late) late_edge(m, 1);
      after_edge(m + 10);

      // SETUP and its abort, by the model
      setup = ack_seen(1, q + 1);
      r = ack_seen(0, setup);
      expect_eq({what, ": test_req_o rise"}, q + 1, first_after(ev_req_rise, q));
      expect_eq({what, ": SETUP in the model"}, m + ACK_TO_SETUP + late, setup);
      expect_eq({what, ": abort in the first cycle of SETUP"}, setup + 1, r);
      expect_eq({what, ": cut_test_mode_o rise"}, setup + CONTROL_LAG, first_after(ev_tm_rise, q));
      expect_eq({what, ": cut_iso_o rise"}, setup + CONTROL_LAG, first_after(ev_iso_rise, q));
      check_hand_back(what, r, r);
      expect_eq({what, ": cut_scan_en_o rise"}, 0, ev_se_rise.size());
      expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());

      // back to IDLE with the acknowledge low
      wait_done(what);
      idle = ack_seen(0, edge_handed_back(r));
      expect_eq({what, ": DONE interrupt"}, idle + 2, first_after(ev_irq_rise, r));
      model.pattern_done = 0;
      finish_session(what, LB_OUT_ABORTED, 0);
      rd_check(LB_REG_PATTERN_DONE, 32'h0);
      expect_no_ack_fault(what, q);
      system.check_lent = 1;
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // a one-cycle drop of the acknowledge in TEST aborts the session
    task late_drop_in_test(bit late);
      string what;
      longint setup, w, m, r, idle;
      what = late ? "one-cycle acknowledge drop in TEST, chain B late" :
          "one-cycle acknowledge drop in TEST";
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;
      system.set_mode(jf_lbist_system::ANSWER, 2, 6);
      start_and_wait_setup(what, setup);
      if (setup < 0) return;
      expect_eq({what, ": SETUP in the model"}, ack_seen(1, first_after(ev_req_rise, 0)), setup);

      // the drop, timed to abort mid-shift with agreeing chains
      w = abort_edge(IN_SHIFT, setup);
      m = w - ACK_TO_SETUP;
      after_edge(m);
      system.force_ack(0);
      after_edge(m + 1);
      system.force_ack(1);
      if (late) late_edge(m, 0);
      after_edge(m + 8);
      r = ack_seen(0, setup);
      expect_eq({what, ": abort in the model"}, w + late, r);
      check_hand_back(what, r, r + 1);
      expect_eq({what, ": patterns captured"}, patterns_before(setup, r), count_between(
                ev_se_rise, setup + CONTROL_LAG + 1, r));
      expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());

      wait_done(what);
      idle = ack_seen(0, edge_handed_back(r));
      expect_eq({what, ": DONE interrupt"}, idle + 2, first_after(ev_irq_rise, r));
      model.pattern_done = patterns_before(setup, r);
      finish_session(what, LB_OUT_ABORTED, 0);
      rd_check(LB_REG_PATTERN_DONE, 32'(model.pattern_done));
      expect_no_ack_fault(what, setup);
      chk_counts = 1;
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // A whole session whose acknowledge rise and fall each reach chain B one edge late. SETUP
    // and IDLE come one edge later than with agreeing chains, and the rest follows SETUP.
    task late_handshake(bit late);
      string what;
      scan_result_t scan;
      pulse_t expected[$];
      longint q, m, setup, reset_edge, f, idle;
      what = late ? "acknowledge edges late in chain B" : "acknowledge edges in both chains";
      set_config(3, 2, 2, 1, 2, '0, $urandom | 32'h1);
      scan = model.run_scan(no_fault(), 0);
      set_signature(scan.misr);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      arm_checker();
      system.set_mode(jf_lbist_system::ANSWER, 3, 3);
      system.fall_min = 5;
      system.fall_max = 5;
      clear_events();
      wr(LB_REG_CTRL, 32'h1);
      q = host.last_done;
      model.count_run();
      sessions++;

      // rise
      m = q + 1 + 3;
      if (late) chain_b_at(m + 1, 0);
      else after_edge(m + 1);
      expect_eq({what, ": acknowledge rise"}, m, system.ack_rise);
      if (late) chain_b_at(m + 2, 1);
      for (int n = 0; n < 40 && ev_tm_rise.size() == 0; n++) tick();
      if (ev_tm_rise.size() == 0) begin
        tb_error($sformatf("%s: no SETUP", what));
        return;
      end
      setup = ev_tm_rise[0] - CONTROL_LAG;
      expect_eq({what, ": SETUP by the model"}, ack_seen(1, q + 1), setup);
      expect_eq({what, ": SETUP after the acknowledge"}, m + ACK_TO_SETUP + late, setup);

      // the session against the schedule
      reset_edge = setup + model.scan_cycles() + OUTCOME_FIXED;
      check_hand_back(what, reset_edge, reset_edge + 1);
      expected_pulses(setup, reset_edge, expected);
      check_pulses(what, setup + 1, edge_handed_back(reset_edge), expected);
      check_scan_enable(what, setup, reset_edge);
      expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());

      // fall, after the CUT is handed back
      f = edge_release(reset_edge) + 5;
      if (late) chain_b_at(f + 1, 1);
      else after_edge(f + 1);
      expect_eq({what, ": acknowledge fall"}, f, system.ack_fall);
      if (late) chain_b_at(f + 2, 0);
      wait_done(what);
      idle = ack_seen(0, edge_handed_back(reset_edge));
      expect_eq({what, ": IDLE after the acknowledge"}, f + ACK_TO_SETUP + late, idle);
      expect_eq({what, ": DONE interrupt"}, idle + 2, first_after(ev_irq_rise, reset_edge));
      model.state = LB_ST_IDLE;
      model.finish_compare(scan.misr);
      check_registers_after(what);
      clear_all_events();
      expect_no_ack_fault(what, q);
      system.fall_min = 1;
      system.fall_max = 8;
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    task test_ack_late_chain();
      start_ack_model();
      for (int late = 0; late <= 1; late++) begin
        late_pulse_in_request(late[0]);
        late_drop_in_test(late[0]);
        late_handshake(late[0]);
      end
      set_config(3, 2, 2, 2, 2);
      session("after the late chain B");
      expect_no_ack_fault("after the late chain B", 0);
      expect_eq("swaps in the model, one for each late pulse", 2, ack_model.swaps);
    endtask

    // In IDLE, random acknowledge edges and one-cycle pulses meet one synchronizer flop written
    // with a random value in each of one to three cycles. A second flop is never written in a
    // trial, because two chains written together can show a false acknowledge that no check
    // sees. Each trial ends with the acknowledge low and nothing written, and error_o must rise
    // exactly where the model raises ACK_SYNC.
    task test_ack_sync_forces();
      int faults, quiet;
      start_ack_model();
      system.set_mode(jf_lbist_system::NEVER);
      faults = 0;
      quiet = 0;
      for (int trial = 0; trial < 300; trial++) begin
        longint from, expected;
        sync_flop_t flop;
        int first, hold;
        clear_events();
        from = cycle;
        flop = sync_flop_t'($urandom_range(SYNC_LEVEL, SYNC_A1));
        first = $urandom_range(8, 0);
        hold = $urandom_range(3, 1);
        for (int n = 0; n < 12; n++) begin
          if ($urandom_range(2, 0) == 0) system.force_ack(!vif.test_ack);
          if (n >= first && n < first + hold) deposit_sync(flop, 1'($urandom));
          tick();
        end
        if (vif.test_ack) system.force_ack(0);
        tick(8);
        expected = ack_fault_edge(from);
        expect_eq($sformatf("trial %0d: error_o rise", trial), expected,
                  first_after(ev_error_rise, from));
        expect_eq($sformatf("trial %0d: ACK_SYNC after the trial", trial), 0,
                  ack_fault_at[cycle-1]);
        if (expected >= 0) begin
          faults++;
          model.intfault[LB_INT_ACK_SYNC] = 1;
          rd_check(LB_REG_INTFAULT, 32'(model.intfault));
          write_clear(4'h1 << LB_EV_ERROR);
          wr(LB_REG_INTFAULT, 32'hF);
        end else quiet++;
      end
      expect_true("trials with and without ACK_SYNC, and swaps", faults > 0 && quiet > 0 &&
                  ack_model.swaps > 0);
      measure($sformatf("%0d trials raised ACK_SYNC as the model did, %0d raised nothing",
                        faults, quiet));
      measure($sformatf("%0d swaps in the trials", ack_model.swaps));
      rd_check(LB_REG_STATUS, status_value());
      expect_eq("sessions started by the trials", 0, ev_req_rise.size());
      system.set_mode(jf_lbist_system::ANSWER);
      set_config(3, 2, 2, 2, 2);
      session("after the synchronizer trials");
    endtask
