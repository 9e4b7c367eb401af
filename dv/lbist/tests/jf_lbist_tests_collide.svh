    // requests that meet

    // START and a period expiry on one IDLE edge start one session, and a configuration write
    // landing on the edge REQUEST is entered applies to that session
    task collide_start_expiry();
      longint w0, e1, e2, period;
      logic [31:0] new_seed, old_seed;
      logic [63:0] sig_new;
      bit err;
      period = 400;
      set_config(3, 2, 2, 1, 2, '0, 32'h0000_5EED);
      set_signature(model.run_scan(no_fault(), 0).misr);
      wr(LB_REG_IRQ_ENABLE, 32'h0);
      system.set_mode(jf_lbist_system::ANSWER, 3, 3);
      clear_events();
      wr(LB_REG_PERIOD, 32'(period));
      wr(LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT);
      w0 = host.last_done;
      e1 = w0 + 1 + period;
      write_at(e1, LB_REG_CTRL, (32'h1 << LB_CTRL_PERIODIC_BIT) | 32'h1);
      model.count_run();
      sessions++;

      // the next session must use the seed written on its REQUEST edge
      old_seed = model.seed;
      new_seed = 32'h0BAD_5EED;
      model.seed = new_seed;
      sig_new = model.run_scan(no_fault(), 0).misr;
      model.seed = old_seed;
      after_edge(e1 + 150);
      set_signature(sig_new);
      e2 = e1 + period;
      err = model.write(LB_REG_SEED, new_seed);
      write_at(e2, LB_REG_SEED, new_seed, err);
      model.count_run();
      sessions++;

      // a configuration write judged in the cycle an expiry is accepted is refused
      after_edge(e2 + 150);
      write_at(e2 + period + 1, LB_REG_SEED, 32'h7777_0001, 1);
      model.count_run();
      sessions++;
      after_edge(e2 + period + 150);
      wr(LB_REG_CTRL, 32'h0);
      model.outcome = LB_OUT_PASS;
      model.pattern_done = model.patterns;
      model.misr = sig_new;
      model.events[LB_EV_DONE] = 1;
      expect_eq("requests for START and expiry on one edge, then two expiries", 3, ev_req_rise.size());
      if (ev_req_rise.size() == 3) begin
        expect_eq("request after START and expiry", e1 + 1, ev_req_rise[0]);
        expect_eq("request after the second expiry", e2 + 1, ev_req_rise[1]);
        expect_eq("request after the third expiry", e2 + period + 1, ev_req_rise[2]);
      end
      expect_eq("fail_o with the seed written on the REQUEST edge", 0, ev_fail_rise.size());
      check_registers_after("START and expiry on one edge");
      clear_all_events();
      model.events = '0;
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // START refused in REQUEST, SETUP, COMPARE, RESET and RELEASE, the session going on
    task collide_start_in_states();
      longint q, setup, r;
      longint targets[$];
      scan_result_t scan;
      set_config(3, 2, 2, MEET_SETTLE, 2, '0, 32'h57A7_0001);
      scan = model.run_scan(no_fault(), 0);
      set_signature(scan.misr);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      system.set_mode(jf_lbist_system::ANSWER, 12, 12);
      clear_events();
      wr(LB_REG_CTRL, 32'h1);
      q = host.last_done;
      model.count_run();
      sessions++;
      write_at(q + 4, LB_REG_CTRL, 32'h1);
      model.count_missed();
      for (int n = 0; n < 100 && system.ack_rise < q; n++) tick();
      setup = system.ack_rise + ACK_TO_SETUP;
      r = edge_compare(setup) + OUTCOME_FIXED;
      targets = '{setup + 2, edge_compare(setup) + 1, r + 3, edge_release(r)};
      foreach (targets[k]) begin
        write_at(targets[k], LB_REG_CTRL, 32'h1);
        model.count_missed();
      end
      after_edge(edge_handed_back(r) + 2);
      expect_eq("sessions for six STARTs", 1, ev_tm_rise.size());
      expect_eq("timeout_o for refused STARTs", 0, ev_timeout_rise.size());
      expect_eq("test time with refused STARTs", model.scan_cycles() + OUTCOME_FIXED,
                first_after(ev_tm_fall, setup) - CONTROL_LAG - setup);
      model.finish_compare(scan.misr);
      finish_session("STARTs refused in every busy state", LB_OUT_PASS, 1);
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // a write of 1 to EVENT.FAIL on the edge fail_o is set leaves it set
    task collide_clear_on_set();
      longint setup, r;
      set_config(3, 2, 2, 1, 2, '0, 32'hC1EA_0001);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      start_and_wait_setup("clear on the FAIL edge", setup, 0, 1);
      r = edge_compare(setup) + OUTCOME_FIXED;
      write_at(r, LB_REG_EVENT, 32'h1 << LB_EV_FAIL);
      tick(3);
      expect_eq("fail_o rise", r, first_after(ev_fail_rise, setup));
      expect_true("fail_o kept after a clear on its set edge", vif.fail);
      after_edge(edge_handed_back(r) + 2);
      model.finish_compare(model.run_scan(no_fault(), 0).misr);
      finish_session("clear on the FAIL edge", LB_OUT_FAIL, 1);
    endtask

    // an ABORT in REQUEST on the edge the acknowledge is seen high wins
    task collide_abort_on_ack();
      longint q, m;
      set_config(3, 2, 2, 1, 2);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      system.set_mode(jf_lbist_system::NEVER);
      clear_events();
      wr(LB_REG_CTRL, 32'h1);
      q = host.last_done;
      model.count_run();
      sessions++;
      m = q + 6;
      after_edge(m);
      system.force_ack(1);
      write_at(m + ACK_TO_SETUP, LB_REG_CTRL, 32'h2);
      tick(20);
      expect_eq("SETUP after an ABORT on the acknowledge edge", 0, ev_tm_rise.size());
      expect_eq("test_req_o fall", m + ACK_TO_SETUP, first_after(ev_req_fall, q));
      expect_eq("cut_iso_o after an ABORT in REQUEST", 0, ev_iso_rise.size());
      system.force_ack(0);
      finish_session("ABORT on the acknowledge edge", LB_OUT_ABORTED, 0);
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // RUN_COUNT and MISSED_COUNT stop at 0xFFFF
    task test_counters_saturate();
      longint q;
      system.set_mode(jf_lbist_system::NEVER);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'hFF_FFFF);
      host.set_gaps(0, 0);
      for (int k = 0; k < 65540; k++) begin
        host.write(LB_REG_CTRL, 32'h1);
        host.write(LB_REG_CTRL, 32'h2);
        model.count_run();
        if (k % 8192 == 0) begin
          tick(4);
          rd_check(LB_REG_RUN_COUNT, 32'(model.run_count));
        end
      end
      tick(4);
      rd_check(LB_REG_RUN_COUNT, 32'hFFFF);
      expect_eq("model RUN_COUNT", 32'hFFFF, model.run_count);
      host.write(LB_REG_CTRL, 32'h1);
      q = host.last_done;
      for (int k = 0; k < 65540; k++) begin
        host.write(LB_REG_CTRL, 32'h1);
        model.count_missed();
      end
      rd_check(LB_REG_MISSED_COUNT, 32'hFFFF);
      rd_check(LB_REG_RUN_COUNT, 32'hFFFF);
      expect_true("still in REQUEST", vif.test_req && !vif.cut_test_mode);
      measure("RUN_COUNT and MISSED_COUNT saturate at 0xFFFF after 65,540 counts");
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    task test_collisions();
      collide_start_expiry();
      collide_start_in_states();
      collide_clear_on_set();
      collide_abort_on_ack();
      set_config(2, 2, 2, 1, 2);
      session("after the collisions");
    endtask

    // a state parity error sends a session with the CUT clamped to RESET, and one without to
    // IDLE, with outcome ABORTED
    task state_parity_case(int where);
      string what;
      longint setup, q, u;
      what = $sformatf("state parity error in %s", state_text(where));
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;
      if (where == IN_REQUEST) begin
        system.set_mode(jf_lbist_system::ANSWER, 40, 40);
        clear_events();
        wr(LB_REG_CTRL, 32'h1);
        q = host.last_done;
        model.count_run();
        sessions++;
        u = q + 8;
        after_edge(u);
        ->upset_state_parity;
        tick(4);
        expect_eq({what, ": error_o rise"}, u + 1, first_after(ev_error_rise, q));
        expect_eq({what, ": test_req_o fall"}, u + 1, first_after(ev_req_fall, q));
        tick(60);
        expect_eq({what, ": SETUP"}, 0, ev_tm_rise.size());
        expect_eq({what, ": cut_iso_o rise"}, 0, ev_iso_rise.size());
      end else begin
        system.set_mode(jf_lbist_system::ANSWER, 2, 6);
        start_and_wait_setup(what, setup);
        if (setup < 0) return;
        u = abort_edge(where, setup) - 1;
        after_edge(u);
        ->upset_state_parity;
        check_hand_back(what, u + 1, u + 2);
        expect_eq({what, ": error_o rise"}, u + 1, first_after(ev_error_rise, setup));
        expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());
      end
      model.intfault[LB_INT_STATE_PARITY] = 1;
      finish_session(what, LB_OUT_ABORTED, 0);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      wr(LB_REG_INTFAULT, 32'hF);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    task test_state_parity_states();
      int states[4] = '{IN_REQUEST, IN_SETUP, IN_SHIFT, IN_CAPTURE};
      foreach (states[k]) state_parity_case(states[k]);
      set_config(3, 2, 2, 2, 2);
      session("after the state parity errors");
    endtask

    // synchronizer faults: chain a of the acknowledge or of the reset forced apart for two
    // cycles, or the acknowledge's held copies apart for one
    localparam int SYNC_ACK_CHAIN = 0;
    localparam int SYNC_ACK_COPY = 1;
    localparam int SYNC_RESET_CHAIN = 2;

    task sync_case(int kind, int where);
      string what;
      longint setup, t0, w;
      int bit_index;
      int latency;
      what = $sformatf("%s in %s", kind == SYNC_ACK_CHAIN ? "acknowledge chains apart" :
                       kind == SYNC_ACK_COPY ? "acknowledge copies apart" : "reset chains apart",
                       state_text(where));
      bit_index = kind == SYNC_RESET_CHAIN ? LB_INT_RESET_SYNC : LB_INT_ACK_SYNC;
      latency = kind == SYNC_ACK_COPY ? 1 : 2;
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;
      if (where == IN_IDLE) begin
        clear_events();
        t0 = cycle + 2;
      end else begin
        system.set_mode(jf_lbist_system::ANSWER, 2, 6);
        start_and_wait_setup(what, setup);
        if (setup < 0) return;
        t0 = abort_edge(where, setup) - latency;
      end
      w = t0 + latency;
      after_edge(t0);
      case (kind)
        SYNC_ACK_CHAIN: ->upset_ack_chain;
        SYNC_ACK_COPY: ->upset_ack_copy;
        default: ->upset_reset_chain;
      endcase
      if (where == IN_IDLE) begin
        tick(8);
        expect_eq({what, ": error_o rise"}, w, first_after(ev_error_rise, t0 - 2));
        expect_eq({what, ": cut_rst_n_o fall"}, 0, ev_crst_fall.size());
        expect_eq({what, ": test_req_o rise"}, 0, ev_req_rise.size());
        rd_check(LB_REG_STATUS, status_value());
        rd_check(LB_REG_SEED, model.seed);
      end else begin
        check_hand_back(what, w, w + 1);
        expect_eq({what, ": error_o rise"}, w, first_after(ev_error_rise, setup));
        model.pattern_done = patterns_before(setup, w);
        finish_session(what, LB_OUT_ABORTED, 0);
      end
      model.intfault[bit_index] = 1;
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      write_clear(4'hF);
      model.events = '0;
      wr(LB_REG_INTFAULT, 32'hF);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      chk_counts = 1;
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    task test_sync_faults();
      for (int kind = SYNC_ACK_CHAIN; kind <= SYNC_RESET_CHAIN; kind++) begin
        sync_case(kind, IN_IDLE);
        sync_case(kind, IN_SHIFT);
      end
      set_config(3, 2, 2, 2, 2);
      session("after the synchronizer faults");
    endtask
