    // the first cycle of SETUP, before isolation and test mode have risen

    // a state fault seen in cycle E_S goes to IDLE with the controls held low, so the CUT misses
    // only the pulse at E_S + 1 and is handed back without a reset
    task state_fault_first_setup();
      string what;
      longint setup;
      what = "state parity error in the first cycle of SETUP";
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;
      system.set_mode(jf_lbist_system::ANSWER, 2, 6);
      start_and_wait_setup(what, setup, 1);
      if (setup < 0) return;
      chk_skip_edge = setup + 1;
      chk_skipped = 0;
      after_edge(setup);
      ->upset_state_parity;
      after_edge(setup + 40);
      expect_eq({what, ": error_o rise"}, setup + 1, first_after(ev_error_rise, setup - 4));
      expect_eq({what, ": test_req_o fall"}, setup + 1, first_after(ev_req_fall, setup - 4));
      expect_eq({what, ": cut_test_mode_o rise"}, 0, ev_tm_rise.size());
      expect_eq({what, ": cut_scan_en_o rise"}, 0, ev_se_rise.size());
      expect_eq({what, ": cut_iso_o rise"}, 0, ev_iso_rise.size());
      expect_eq({what, ": cut_rst_n_o fall"}, 0, ev_crst_fall.size());
      expect_eq({what, ": functional edges without a CUT pulse"}, 1, chk_skipped);
      chk_skip_edge = -1;
      model.intfault[LB_INT_STATE_PARITY] = 1;
      finish_session(what, LB_OUT_ABORTED, 0);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      wr(LB_REG_INTFAULT, 32'hF);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // an abort or a configuration parity error seen in cycle E_S: the controls rise at E_S + 1,
    // test mode and scan enable fall again at E_S + 2 and isolation stays up through the CUT reset
    task test_setup_first_cycle();
      for (int kind = 0; kind <= 2; kind += 2) begin
        abort_case(kind, IN_SETUP_FIRST);
        expect_eq("isolation rises in a session aborted in the first cycle of SETUP", 1,
                  ev_iso_rise.size());
        if (ev_iso_rise.size() > 0 && ev_tm_rise.size() > 0)
          expect_eq("isolation rise on the test mode rise", ev_tm_rise[0], ev_iso_rise[0]);
        expect_eq("scan enable rises in a session aborted in the first cycle of SETUP", 0,
                  ev_se_rise.size());
        if (kind == 2) begin
          model.intfault[LB_INT_CFG_PARITY] = 1;
          rd_check(LB_REG_INTFAULT, 32'(model.intfault));
          wr(LB_REG_INTFAULT, 32'hF);
          rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        end
      end
      state_fault_first_setup();
      set_config(3, 2, 2, 2, 2);
      session("after the faults in the first cycle of SETUP");
    endtask

    // voted copies of the CUT controls

    function string copy_text(int group, int copy);
      return $sformatf("%s copy %s", voted_group_name(group), copy == 0 ? "a" : copy == 1 ? "b" : "c");
    endfunction

    function logic [7:0] random_copy_mask(int group);
      return 8'($urandom_range((1 << voted_group_width(group)) - 1, 1));
    endfunction

    int unsigned copy_upsets = 0;

    // one upset of the chosen copy in the cycle after edge e
    task upset_copy_after(longint e);
      after_edge(e);
      upset_mask = random_copy_mask(upset_group);
      ->upset_voted;
      copy_upsets++;
    endtask

    // every control edge of one session exactly once, and no internal fault
    function void expect_one_session(string what);
      expect_eq({what, ": test_req_o rises"}, 1, ev_req_rise.size());
      expect_eq({what, ": test_req_o falls"}, 1, ev_req_fall.size());
      expect_eq({what, ": cut_test_mode_o rises"}, 1, ev_tm_rise.size());
      expect_eq({what, ": cut_test_mode_o falls"}, 1, ev_tm_fall.size());
      expect_eq({what, ": cut_iso_o rises"}, 1, ev_iso_rise.size());
      expect_eq({what, ": cut_iso_o falls"}, 1, ev_iso_fall.size());
      expect_eq({what, ": cut_rst_n_o falls"}, 1, ev_crst_fall.size());
      expect_eq({what, ": cut_rst_n_o rises"}, 1, ev_crst_rise.size());
      expect_eq({what, ": error_o rises"}, 0, ev_error_rise.size());
    endfunction

    localparam int UPSET_NONE = 0;
    localparam int UPSET_COPY = 1;
    localparam int UPSET_CLOCK_ENABLE = 2;

    int unsigned clock_enable_upsets = 0;

    // The bound checker of the sequencer holds the enable to its phase and counts its pulses,
    // which the upset breaks on purpose. Assertions are off from an upset until two edges after
    // it, or with hold_off set until the test turns them on again.
    int assert_holds = 0;
    bit hold_off = 0;

    task upset_clock_enable_after(longint e);
      after_edge(e);
      $assertoff;
      assert_holds++;
      ->upset_clock_enable;
      clock_enable_upsets++;
      fork
        begin
          tick(2);
          assert_holds--;
          if (assert_holds == 0 && !hold_off) $asserton;
        end
      join_none
    endtask

    // IDLE with the CUT running: no control edge, a CUT pulse at every edge
    task idle_window(string what, int cycles, int upsets);
      longint start_count, start_cycle;
      clear_events();
      start_count = longint'(cut_func_count);
      start_cycle = cycle;
      for (int n = 0; n < cycles; n++) begin
        if (upsets == UPSET_COPY && n % 3 == 1) upset_copy_after(cycle);
        else if (upsets == UPSET_CLOCK_ENABLE && n % 3 == 1) upset_clock_enable_after(cycle);
        else tick();
      end
      tick();
      expect_eq({what, ": CUT pulses in IDLE"}, cycle - start_cycle, longint'(cut_func_count) - start_count);
      expect_eq({what, ": control edges in IDLE"}, 0, ev_req_rise.size() + ev_tm_rise.size() +
                ev_tm_fall.size() + ev_se_rise.size() + ev_se_fall.size() + ev_iso_rise.size() +
                ev_iso_fall.size() + ev_crst_fall.size() + ev_crst_rise.size() + ev_error_rise.size());
      expect_eq({what, ": CUT pulses outside functional mode"}, 0, pulses.size());
    endtask

    // a session whose every edge is checked, with an upset of the chosen copy in every state
    task session_with_copy_upsets(string what);
      session_opt_t opt;
      session_t r;
      longint from;
      opt = '{default: 0};
      from = cycle;
      fork
        begin
          longint setup, b, ld, s, c, rst;
          longint edges[$];
          while (system.ack_rise < from) tick();
          setup = system.ack_rise + ACK_TO_SETUP;
          s = model.se_settle;
          c = model.capture;
          ld = longint'(model.chain_len) * model.shift_div;
          b = edge_test(setup);
          rst = edge_compare(setup) + OUTCOME_FIXED;

          // SETUP, shift, settle, capture, settle, COMPARE, RESET, RELEASE and back in IDLE
          edges = '{setup - 1, setup, setup + 1, b - 1, b, b + 1, b + model.shift_div, b + ld - 1,
                    b + ld, b + ld + s, b + ld + s + 1, b + ld + s + c, b + ld + s + c + 1,
                    edge_load(setup, 1), edge_compare(setup) - 1, edge_compare(setup),
                    rst - 1, rst, rst + 1, rst + s + 1, rst + s + 2, rst + s + 9,
                    edge_release(rst) - 1, edge_release(rst), edge_release(rst) + 1,
                    edge_handed_back(rst) - 1, edge_handed_back(rst), edge_handed_back(rst) + 1};
          foreach (edges[k]) upset_copy_after(edges[k]);
        end
      join_none
      run_session(what, opt, r);
      expect_eq({what, ": outcome"}, LB_OUT_PASS, r.outcome);
      expect_one_session(what);
      rd_check(LB_REG_INTFAULT, 32'h0);
    endtask

    // a reset at edge e in IDLE and the hand-back after it: isolation and the CUT reset each
    // asserted once by the reset and released once, nothing else
    function void expect_one_boot(string what, longint e);
      expect_eq({what, ": cut_iso_o rises"}, 1, count_between(ev_iso_rise, e + 1, cycle));
      expect_eq({what, ": cut_iso_o falls"}, 1, count_between(ev_iso_fall, e + 1, cycle));
      expect_eq({what, ": cut_rst_n_o falls"}, 1, count_between(ev_crst_fall, e + 1, cycle));
      expect_eq({what, ": cut_rst_n_o rises"}, 1, count_between(ev_crst_rise, e + 1, cycle));
      expect_eq({what, ": other control edges"}, 0, count_between(ev_tm_rise, e + 1, cycle) +
                count_between(ev_se_rise, e + 1, cycle) + count_between(ev_req_rise, e + 1, cycle));
    endfunction

    // a reset of jf_lbist, with the chosen copy upset through the hand-back that follows
    task boot_with_copy_upsets(string what);
      longint e, edge0;
      int offsets[11] = '{0, 1, 2, 8, 15, 16, 17, 18, 31, 32, 33};
      e = cycle + 1;
      reset_at(e, 3, edge0);
      foreach (offsets[k]) upset_copy_after(edge0 + offsets[k]);
      check_boot(what, e, edge0);
      expect_one_boot(what, e);
      rd_check(LB_REG_INTFAULT, 32'h0);
      expect_eq({what, ": error_o rises"}, 0, count_between(ev_error_rise, e, cycle));
    endtask

    task test_vote_upsets();
      for (int group = 0; group < VOTED_GROUPS; group++)
        for (int copy = 0; copy < 3; copy++) begin
          string what;
          what = $sformatf("upsets of %s", copy_text(group, copy));
          upset_group = group;
          upset_copy = copy;
          set_config(3, 2, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
          system.set_mode(jf_lbist_system::ANSWER, 2, 6);
          idle_window({what, " in IDLE"}, 30, 1);
          session_with_copy_upsets({what, " in a session"});
          idle_window({what, " in IDLE after the session"}, 30, 1);
          boot_with_copy_upsets({what, " after a reset"});
        end
      measure($sformatf("%0d upsets of one voted copy, every port as without them", copy_upsets));
    endtask

    // one copy held at all zeros or all ones through IDLE, a session and a reset
    task test_vote_stuck_copies();
      for (int group = 0; group < VOTED_GROUPS; group++)
        for (int copy = 0; copy < 3; copy++)
          for (int value = 0; value < 2; value++) begin
            string what;
            session_opt_t opt;
            session_t r;
            longint e, edge0;
            what = $sformatf("%s stuck at %s", copy_text(group, copy), value ? "ones" : "zeros");
            upset_group = group;
            upset_copy = copy;
            stuck_value = value;
            set_config(3, 2, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
            system.set_mode(jf_lbist_system::ANSWER, 2, 6);
            ->stick_voted;
            idle_window({what, " in IDLE"}, 20, 0);
            opt = '{default: 0};
            run_session(what, opt, r);
            expect_eq({what, ": outcome"}, LB_OUT_PASS, r.outcome);
            expect_one_session(what);
            e = cycle + 1;
            reset_at(e, 3, edge0);
            check_boot({what, " after a reset"}, e, edge0);
            expect_one_boot({what, " after a reset"}, e);
            rd_check(LB_REG_INTFAULT, 32'h0);
            expect_eq({what, ": error_o rises"}, 0, count_between(ev_error_rise, e, cycle));
            ->unstick_voted;
            tick(2);
          end
      set_config(3, 2, 2, 2, 2);
      session("after the stuck copies");
    endtask

    // parity of CTRL, IRQ_ENABLE and the APB write flops

    // a fault that lasts: error_o and INTFAULT.CFG_PARITY stay set through their clears
    task expect_lasting_parity_fault(string what);
      longint from;
      from = cycle;
      host.write(LB_REG_EVENT, 32'h1 << LB_EV_ERROR, 0);
      host.write(LB_REG_INTFAULT, 32'h1 << LB_INT_CFG_PARITY, 0);
      tick(4);
      expect_eq({what, ": error_o falls after its clear"}, 0, count_between(ev_error_fall, from, cycle));
      expect_true({what, ": error_o high after its clear"}, vif.error);
      rd_check(LB_REG_INTFAULT, 32'h1 << LB_INT_CFG_PARITY);
    endtask

    // An upset of LOCK, then a CTRL write on the next edge, which used to take the parity from
    // the upset flop. The fault stays until reset, locked or not.
    task lock_case(bit locked);
      string what;
      longint u, w;
      what = locked ? "LOCK upset from 1 to 0" : "LOCK upset from 0 to 1";
      reset_block();
      if (locked) wr(LB_REG_CTRL, 32'h1 << LB_CTRL_LOCK_BIT);
      rd_check(LB_REG_STATUS, status_value());
      clear_events();
      parity_source = PARITY_LOCK;
      w = cycle + 4;
      u = w - 1;
      fork
        begin
          after_edge(u);
          ->upset_config_parity;
        end
      join_none
      write_at(w, LB_REG_CTRL, 32'h0);
      tick(3);
      expect_eq({what, ": error_o rise"}, u + 2, first_after(ev_error_rise, u - 2));
      expect_lasting_parity_fault({what, ", then a CTRL write of 0"});
      host.write(LB_REG_CTRL, 32'h1 << LB_CTRL_LOCK_BIT, 0);
      expect_lasting_parity_fault({what, ", then a CTRL write of LOCK"});
      tick(40);
      expect_lasting_parity_fault({what, ", 40 cycles later"});
      parity_source = PARITY_SEED;

      // only reset clears it
      reset_block();
      clear_events();
      tick(10);
      expect_eq({what, ": error_o after reset"}, 0, ev_error_rise.size());
      rd_check(LB_REG_INTFAULT, 32'h0);
    endtask

    task test_parity_lock_ctrl();
      lock_case(1);
      lock_case(0);
      set_config(3, 2, 2, 2, 2);
      session("after the LOCK upsets");
    endtask

    // an IRQ_ENABLE upset is a configuration parity error, with the same outcome in every state
    task test_parity_irq_enable();
      parity_source = PARITY_IRQ_ENABLE;
      parity_bit = LB_EV_TIMEOUT;
      for (int where = IN_REQUEST; where <= IN_IDLE; where++) begin
        abort_case(2, where);
        model.intfault[LB_INT_CFG_PARITY] = 1;
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        wr(LB_REG_INTFAULT, 32'hF);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        rd_check(LB_REG_IRQ_ENABLE, 32'(model.irq_enable));
      end
      parity_source = PARITY_SEED;
      set_config(3, 2, 2, 2, 2);
      session("after the IRQ_ENABLE upsets");
    endtask

    // A word select or data upset lasts to the setup edge of the next write, so the first clear
    // of EVENT.ERROR meets the fault on its own edge and leaves error_o set. The second ends it.
    task clear_held_write_fault(string what);
      longint from;
      from = cycle;
      host.write(LB_REG_EVENT, 32'h1 << LB_EV_ERROR, 0);
      tick(2);
      expect_true({what, ": error_o set through the first clear"}, vif.error);
      expect_eq({what, ": error_o falls at the first clear"}, 0, count_between(ev_error_fall, from, cycle));
      host.write(LB_REG_EVENT, 32'h1 << LB_EV_ERROR, 0);
      tick(2);
      expect_eq({what, ": error_o fall at the second clear"}, host.last_done,
                first_after(ev_error_fall, from));
    endtask

    // A write data bit upset between the setup edge S and the write at W: the wrong value is
    // written and the fault is seen in cycle W. A START pulse made by an upset is aborted in
    // REQUEST before test_req_o rises.
    task test_parity_apb_write();
      int bits[3] = '{0, 13, 31};
      int idle_sources[3] = '{PARITY_WRITE_WORD, PARITY_WRITE_PARITY, PARITY_COMMAND_PARITY};
      foreach (bits[k]) begin
        string what;
        longint w;
        logic [31:0] value;
        what = $sformatf("SEED write with data bit %0d upset", bits[k]);
        value = 32'h5A5A_0F0F;
        clear_events();
        parity_source = PARITY_WRITE_DATA;
        parity_bit = bits[k];
        w = cycle + 4;
        fork
          begin
            after_edge(w - 1);
            ->upset_config_parity;
          end
        join_none
        void'(model.write(LB_REG_SEED, value));
        write_at(w, LB_REG_SEED, value);
        tick(3);
        parity_source = PARITY_SEED;
        model.seed = value ^ (32'h1 << bits[k]);
        expect_eq({what, ": error_o rise"}, w + 1, first_after(ev_error_rise, w - 2));
        rd_check(LB_REG_SEED, model.seed);
        rd_check(LB_REG_INTFAULT, 32'h1 << LB_INT_CFG_PARITY);

        clear_held_write_fault(what);
        wr(LB_REG_INTFAULT, 32'hF);
        rd_check(LB_REG_INTFAULT, 32'h0);
        tick(10);
        expect_true({what, ": error_o still low"}, !vif.error);

        // the session runs with the value that was written
        set_config(3, 2, 2, 1, 2, '0, model.seed);
        rd_check(LB_REG_SEED, model.seed);
        session({what, ", session with the written seed"});
      end

      // START made by an upset of its pulse flop in IDLE
      begin
        string what;
        longint u;
        logic [31:0] status;
        what = "START pulse upset in IDLE";
        wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
        clear_events();
        parity_source = PARITY_START;
        u = cycle + 2;
        after_edge(u);
        ->upset_config_parity;
        tick(30);
        parity_source = PARITY_SEED;
        model.count_run();
        sessions++;
        expect_eq({what, ": error_o rise"}, u + 2, first_after(ev_error_rise, u - 2));
        expect_eq({what, ": test_req_o rise"}, 0, ev_req_rise.size());
        expect_eq({what, ": cut_iso_o rise"}, 0, ev_iso_rise.size());
        expect_eq({what, ": cut_rst_n_o fall"}, 0, ev_crst_fall.size());
        expect_eq({what, ": DONE interrupt, IDLE again at u + 2"}, u + 4,
                  ev_irq_rise.size() > 0 ? ev_irq_rise[0] : -1);
        rd(LB_REG_STATUS, status);
        expect_eq({what, ": state"}, LB_ST_IDLE, status[LB_STATUS_STATE_LSB+:LB_STATE_W]);
        model.intfault[LB_INT_CFG_PARITY] = 1;
        finish_session(what, LB_OUT_ABORTED, 0);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        wr(LB_REG_INTFAULT, 32'hF);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      end

      // the other write flops in IDLE, with no transfer in flight: a fault, nothing written
      foreach (idle_sources[k]) begin
        string what;
        longint u;
        what = $sformatf("%s upset in IDLE", idle_sources[k] == PARITY_WRITE_WORD ? "wr_word_q" :
                         idle_sources[k] == PARITY_WRITE_PARITY ? "wr_parity_q" : "cmd_parity_q");
        set_config(3, 2, 2, 1, 2, '0, $urandom | 32'h1);
        wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
        clear_events();
        parity_source = idle_sources[k];
        u = cycle + 2;
        after_edge(u);
        ->upset_config_parity;
        tick(3);
        parity_source = PARITY_SEED;
        expect_eq({what, ": error_o rise"}, u + 2, first_after(ev_error_rise, u - 2));
        expect_eq({what, ": test_req_o rise"}, 0, ev_req_rise.size());
        if (idle_sources[k] != PARITY_COMMAND_PARITY) clear_held_write_fault(what);
        else begin
          // reloaded at the next edge, so the fault lasts one cycle
          host.write(LB_REG_EVENT, 32'h1 << LB_EV_ERROR, 0);
          tick(2);
          expect_eq({what, ": error_o fall at the first clear"}, host.last_done,
                    first_after(ev_error_fall, u));
        end
        model.intfault[LB_INT_CFG_PARITY] = 1;
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        wr(LB_REG_INTFAULT, 32'hF);
        check_all_registers();
      end

      // ABORT made by an upset of its pulse flop in mid-shift
      begin
        string what;
        longint setup, u, r;
        what = "ABORT pulse upset in TEST";
        set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
        system.set_mode(jf_lbist_system::ANSWER, 2, 6);
        chk_counts = 0;
        start_and_wait_setup(what, setup);
        u = abort_edge(IN_SHIFT, setup) - 1;
        parity_source = PARITY_ABORT;
        after_edge(u);
        ->upset_config_parity;
        tick(3);
        parity_source = PARITY_SEED;
        r = first_after(ev_crst_fall, setup);
        expect_eq({what, ": RESET, the pulse seen in the cycle of the upset"}, u + 1, r);
        expect_eq({what, ": error_o rise"}, u + 2, first_after(ev_error_rise, setup));
        check_hand_back(what, r, r + 1);
        model.pattern_done = patterns_before(setup, r);
        model.intfault[LB_INT_CFG_PARITY] = 1;
        finish_session(what, LB_OUT_ABORTED, 0);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        wr(LB_REG_INTFAULT, 32'hF);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        system.set_mode(jf_lbist_system::ANSWER);
      end
      set_config(3, 2, 2, 2, 2);
      session("after the APB write upsets");
    endtask

    // the sequencer's clock enable, a single flop ORed with the voted gate enable

    // upsets while the gate enable is on: REQUEST, the CUT reset, IDLE and the hand-back after a
    // reset of jf_lbist, with every port as without them
    task clock_enable_gate_on();
      session_opt_t opt;
      session_t r;
      longint from, e, edge0;
      int offsets[6] = '{0, 2, 8, 14, 33, 34};
      string what;
      what = "clock enable upsets with the gate on";
      set_config(3, 2, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      system.set_mode(jf_lbist_system::ANSWER, 6, 6);
      idle_window({what, ", IDLE"}, 30, UPSET_CLOCK_ENABLE);
      opt = '{default: 0};
      from = cycle;
      fork
        begin
          longint setup, rst;
          while (system.ack_rise < from) tick();
          setup = system.ack_rise + ACK_TO_SETUP;
          rst = edge_compare(setup) + OUTCOME_FIXED;
          upset_clock_enable_after(setup - 2);
          upset_clock_enable_after(rst + model.se_settle + 2);
          upset_clock_enable_after(rst + model.se_settle + 9);
          upset_clock_enable_after(edge_handed_back(rst));
          upset_clock_enable_after(edge_handed_back(rst) + 1);
        end
      join_none
      run_session({what, ", REQUEST and the CUT reset"}, opt, r);
      expect_eq({what, ": outcome"}, LB_OUT_PASS, r.outcome);
      expect_one_session(what);
      e = cycle + 1;
      reset_at(e, 3, edge0);
      foreach (offsets[k]) upset_clock_enable_after(edge0 + offsets[k]);
      check_boot({what, ", hand-back after a reset"}, e, edge0);
      expect_one_boot({what, ", hand-back after a reset"}, e);
      rd_check(LB_REG_INTFAULT, 32'h0);
    endtask

    localparam int ENABLE_SETUP = 0;
    localparam int ENABLE_SHIFT_ADD = 1;
    localparam int ENABLE_SHIFT_REMOVE = 2;
    localparam int ENABLE_CAPTURE_SETTLE = 3;
    localparam int ENABLE_LAST_UNLOAD = 4;
    localparam int ENABLE_COMPARE = 5;
    localparam int ENABLE_RESET_SETTLE = 6;
    localparam int ENABLE_RELEASE_SETTLE = 7;

    function string enable_case_text(int where);
      case (where)
        ENABLE_SETUP: return "SETUP";
        ENABLE_SHIFT_ADD: return "mid-shift between pulses";
        ENABLE_SHIFT_REMOVE: return "mid-shift before a pulse";
        ENABLE_CAPTURE_SETTLE: return "the settle before capture";
        ENABLE_LAST_UNLOAD: return "after the last shift pulse";
        ENABLE_COMPARE: return "COMPARE";
        ENABLE_RESET_SETTLE: return "the settle of RESET";
        default: return "the settle of RELEASE";
      endcase
    endfunction

    // One upset while the gate enable is off adds or removes the CUT pulse of the next edge and
    // nothing else. In TEST the signature fails, except after the last shift pulse.
    task clock_enable_gate_off(int where);
      session_opt_t opt;
      session_t r;
      longint from;
      string what;
      bit fails;
      what = $sformatf("clock enable upset in %s", enable_case_text(where));
      fails = where == ENABLE_SHIFT_ADD || where == ENABLE_SHIFT_REMOVE || where == ENABLE_CAPTURE_SETTLE;
      set_config(3, 2, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      system.set_mode(jf_lbist_system::ANSWER, 2, 6);
      upset_pulse_edge = -1;
      hold_off = 1;
      opt = '{default: 0};
      opt.pulse_upset = 1;
      opt.upset_fail = fails;
      from = cycle;
      fork
        begin
          longint setup, b, b1, ld, rst, u;
          while (system.ack_rise < from) tick();
          setup = system.ack_rise + ACK_TO_SETUP;
          b = edge_test(setup);
          b1 = edge_load(setup, 1);
          ld = longint'(model.chain_len) * model.shift_div;
          rst = edge_compare(setup) + OUTCOME_FIXED;
          case (where)
            ENABLE_SETUP: u = setup + 1;
            ENABLE_SHIFT_ADD: u = b1 + 1;
            ENABLE_SHIFT_REMOVE: u = b1 + 2;
            ENABLE_CAPTURE_SETTLE: u = b + ld + 1;
            ENABLE_LAST_UNLOAD: u = edge_compare(setup) - 1;
            ENABLE_COMPARE: u = edge_compare(setup);
            ENABLE_RESET_SETTLE: u = rst + 1;
            default: u = edge_release(rst) + 2;
          endcase
          upset_pulse_edge = u + 1;
          chk_odd_from = u + 1;
          chk_odd_to = u + 2 + model.shift_div + model.se_settle;
          upset_clock_enable_after(u);
        end
      join_none
      run_session(what, opt, r);
      expect_eq({what, ": outcome"}, fails ? LB_OUT_FAIL : LB_OUT_PASS, r.outcome);
      expect_one_session(what);
      rd_check(LB_REG_INTFAULT, 32'h0);
      chk_odd_from = -1;
      chk_odd_to = -1;
      upset_pulse_edge = -1;
      hold_off = 0;
      $asserton;
    endtask

    task test_clock_enable_upsets();
      clock_enable_gate_on();
      for (int where = ENABLE_SETUP; where <= ENABLE_RELEASE_SETTLE; where++) clock_enable_gate_off(where);
      set_config(3, 2, 2, 2, 2);
      session("after the clock enable upsets");
      measure($sformatf("%0d upsets of the sequencer's clock enable", clock_enable_upsets));
    endtask
