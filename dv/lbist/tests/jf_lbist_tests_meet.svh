    // sessions that meet aborts, acknowledge drops, faults, starts and writes

    localparam int MEET_SETTLE = 3;

    // session edges, counted from SETUP
    function longint edge_test(longint setup);
      return setup + model.se_settle + 1;
    endfunction

    function longint edge_load(longint setup, int j);
      return edge_test(setup) + longint'(j) * (model.chain_len * model.shift_div + 2 * model.se_settle
                                               + model.capture + 1);
    endfunction

    function longint edge_compare(longint setup);
      return setup + model.scan_cycles();
    endfunction

    // hand-back edges, counted from RESET
    function longint edge_release(longint r);
      return r + model.se_settle + CUT_RESET_PULSES + 1;
    endfunction

    function longint edge_handed_back(longint r);
      return r + 2 * model.se_settle + CUT_RESET_PULSES + 2;
    endfunction

    // a session's end with the acknowledge falling in time, counted from SETUP
    function longint edge_session_end(longint setup);
      return edge_handed_back(edge_compare(setup) + OUTCOME_FIXED) + 2;
    endfunction

    // starts a session and returns once SETUP is seen, or at its absence with an error
    // With early set it returns as soon as the acknowledge rises, with SETUP's edge predicted.
    task start_and_wait_setup(string what, output longint setup, input bit early = 0,
                              input bit wrong_signature = 0);
      scan_result_t scan;
      longint w;
      setup = -1;
      scan = model.run_scan(cut_fault, 0);
      set_signature(wrong_signature ? scan.misr ^ 64'h10 : scan.misr);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      arm_checker();
      clear_events();
      wr(LB_REG_CTRL, (32'(model.periodic) << LB_CTRL_PERIODIC_BIT) | 32'h1);
      w = host.last_done;
      model.state = LB_ST_REQUEST;
      model.count_run();
      sessions++;
      if (early) begin
        for (int n = 0; n < 400 && system.ack_rise < w; n++) tick();
        if (system.ack_rise < w) tb_error($sformatf("%s: no acknowledge", what));
        else setup = system.ack_rise + ACK_TO_SETUP;
        model.state = LB_ST_SETUP;
        return;
      end
      for (int n = 0; n < 400 && ev_tm_rise.size() == 0; n++) tick();
      if (ev_tm_rise.size() == 0) tb_error($sformatf("%s: no SETUP", what));
      else setup = ev_tm_rise[0] - CONTROL_LAG;
      model.state = LB_ST_SETUP;
    endtask

    // the hand-back that follows RESET entered at r: reset pulses, isolation, request and the
    // CUT reset, and no other pulse from first_quiet on
    task check_hand_back(string what, longint r, longint first_quiet);
      pulse_t expected[$];
      pulse_t p;
      longint s;
      s = model.se_settle;
      after_edge(edge_handed_back(r) + 2);
      expect_eq({what, ": cut_test_mode_o fall"}, r + CONTROL_LAG, first_after(ev_tm_fall, r - 1));
      expect_eq({what, ": cut_rst_n_o fall"}, r, first_after(ev_crst_fall, r - 1));
      expect_eq({what, ": cut_iso_o fall"}, edge_release(r) + CONTROL_LAG, first_after(ev_iso_fall, r));
      expect_eq({what, ": test_req_o fall"}, edge_release(r), first_after(ev_req_fall, r));
      expect_eq({what, ": cut_rst_n_o rise"}, edge_handed_back(r), first_after(ev_crst_rise, r));
      for (int k = 1; k <= CUT_RESET_PULSES; k++) begin
        p.edge_num = r + s + 1 + k;
        p.scan_en = 0;
        p.test_mode = 0;
        p.iso = 1;
        p.cut_rst_n = 0;
        expected.push_back(p);
      end
      check_pulses({what, ": pulses after the abort"}, first_quiet, edge_handed_back(r), expected);
    endtask

    // end of a session: DONE, then the registers, then every event cleared
    task finish_session(string what, bit [2:0] outcome, bit check_misr);
      wait_done(what);
      model.state = LB_ST_IDLE;
      model.outcome = outcome;
      model.events[LB_EV_DONE] = 1;
      if (outcome == LB_OUT_TIMEOUT) model.events[LB_EV_TIMEOUT] = 1;
      rd_check(LB_REG_STATUS, status_value());
      if (check_misr) begin
        rd_check(LB_REG_MISR_LO, model.misr[31:0]);
        rd_check(LB_REG_PATTERN_DONE, 32'(model.pattern_done));
      end
      rd_check(LB_REG_RUN_COUNT, 32'(model.run_count));
      rd_check(LB_REG_FAIL_COUNT, 32'(model.fail_count));
      rd_check(LB_REG_MISSED_COUNT, 32'(model.missed_count));
      rd_check(LB_REG_EVENT, 32'(model.events), 32'hF & ~(32'h1 << LB_EV_ERROR));
      clear_all_events();
      model.events = '0;
      chk_counts = 1;
    endtask

    // patterns captured before edge r
    function int patterns_before(longint setup, longint r);
      int n;
      n = 0;
      for (int j = 0; j < model.patterns; j++)
        if (edge_load(setup, j) + model.chain_len * model.shift_div + model.se_settle + model.capture < r)
          n++;
      return n;
    endfunction

    // aborts, by ABORT or by the acknowledge, in each state
    localparam int IN_REQUEST = 0;
    localparam int IN_SETUP = 1;
    localparam int IN_SHIFT = 2;
    localparam int IN_CAPTURE = 3;
    localparam int IN_COMPARE = 4;
    localparam int IN_RESET = 5;
    localparam int IN_RELEASE = 6;
    localparam int IN_IDLE = 7;
    localparam int IN_SETUP_FIRST = 8;

    function string state_text(int where);
      case (where)
        IN_REQUEST: return "REQUEST";
        IN_SETUP: return "SETUP";
        IN_SHIFT: return "TEST mid-shift";
        IN_CAPTURE: return "TEST mid-capture";
        IN_COMPARE: return "COMPARE";
        IN_RESET: return "RESET";
        IN_RELEASE: return "RELEASE";
        IN_SETUP_FIRST: return "the first cycle of SETUP";
        default: return "IDLE";
      endcase
    endfunction

    // the edge at which an abort acts in a state, counted from SETUP
    function longint abort_edge(int where, longint setup);
      longint r;
      r = edge_compare(setup) + OUTCOME_FIXED;
      case (where)
        IN_SETUP: return setup + CONTROL_LAG + 2;
        IN_SETUP_FIRST: return setup + 1;
        IN_SHIFT: return edge_load(setup, 1) + 2 * model.shift_div + 1;
        IN_CAPTURE:
        return edge_load(setup, 0) + model.chain_len * model.shift_div + model.se_settle + 2;
        IN_COMPARE: return edge_compare(setup) + 1;
        IN_RESET: return r + model.se_settle + 4;
        default: return edge_release(r) + 2;
      endcase
    endfunction

    // kind 0: CTRL.ABORT, 1: the acknowledge dropped, 2: a configuration parity error
    task abort_case(int kind, int where);
      string what;
      longint setup, r, w, q;
      bit ends_session;
      what = $sformatf("%s in %s", kind == 0 ? "ABORT" : kind == 1 ? "acknowledge drop" : "parity error",
                       state_text(where));
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;

      if (where == IN_REQUEST || where == IN_IDLE) begin
        logic [31:0] status;
        system.set_mode(jf_lbist_system::ANSWER, 40, 40);
        clear_events();
        if (where == IN_REQUEST) begin
          wr(LB_REG_CTRL, 32'h1);
          q = host.last_done;
          model.count_run();
          sessions++;
        end else q = cycle;
        w = q + 12;
        act_at(kind, w, where);
        tick(60);
        if (kind == 2) repair_parity();
        expect_eq({what, ": SETUP entered"}, 0, ev_tm_rise.size());
        expect_eq({what, ": cut_iso_o rise"}, 0, ev_iso_rise.size());
        expect_eq({what, ": cut_rst_n_o fall"}, 0, ev_crst_fall.size());
        if (where == IN_REQUEST) begin
          expect_eq({what, ": test_req_o fall"}, w, first_after(ev_req_fall, q));
          finish_session(what, LB_OUT_ABORTED, 0);
        end else begin
          expect_eq({what, ": test_req_o rise"}, 0, ev_req_rise.size());
          rd(LB_REG_STATUS, status);
          expect_eq({what, ": state"}, LB_ST_IDLE, status[2:0]);
          clear_all_events();
        end
        system.set_mode(jf_lbist_system::ANSWER, 1, 8);
        return;
      end

      system.set_mode(jf_lbist_system::ANSWER, 2, 6);
      start_and_wait_setup(what, setup, (kind == 1 && where == IN_SETUP) || where == IN_SETUP_FIRST);
      if (setup < 0) return;
      w = abort_edge(where, setup);
      act_at(kind, w, where);
      ends_session = where == IN_SETUP || where == IN_SETUP_FIRST || where == IN_SHIFT ||
          where == IN_CAPTURE;
      r = ends_session ? w : edge_compare(setup) + OUTCOME_FIXED;
      check_hand_back(what, r, ends_session ? w + 1 : r + 1);
      expect_eq({what, ": SETUP"}, setup, ev_tm_rise.size() > 0 ? ev_tm_rise[0] - CONTROL_LAG : -1);
      if (ends_session)
        expect_eq({what, ": patterns captured"}, patterns_before(setup, r), count_between(
                  ev_se_rise, setup + CONTROL_LAG + 1, r));
      expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());
      if (kind == 2) repair_parity();
      if (where == IN_COMPARE || ends_session) begin
        model.pattern_done = patterns_before(setup, r);
        finish_session(what, LB_OUT_ABORTED, 0);
      end else begin
        model.finish_compare(model.signature);
        finish_session(what, LB_OUT_PASS, 1);
      end
      system.set_mode(jf_lbist_system::ANSWER, 1, 8);
    endtask

    // makes the abort of kind act at edge w
    task act_at(int kind, longint w, int where);
      if (kind == 0) write_at(w, LB_REG_CTRL, 32'h2);
      else if (kind == 1) begin
        after_edge(w - ACK_TO_SETUP);
        system.force_ack(0);
      end else begin
        after_edge(w - 2);
        ->upset_config_parity;
        after_edge(w + 1);
        expect_eq("error_o rise after the parity error", w, first_after(ev_error_rise, w - 4));
      end
    endtask

    task test_lb4_abort_states();
      for (int where = IN_REQUEST; where <= IN_IDLE; where++) abort_case(0, where);
      set_config(3, 2, 2, 2, 2);
      session("after the aborts");
    endtask

    task test_ack_drop_states();
      for (int where = IN_SETUP; where <= IN_RELEASE; where++) abort_case(1, where);
      set_config(3, 2, 2, 2, 2);
      session("after the acknowledge drops");
    endtask

    // the flipped bit is flipped back once the block has acted on it
    task repair_parity();
      ->upset_config_parity;
      tick(3);
    endtask

    task test_lb4_parity_states();
      for (int where = IN_REQUEST; where <= IN_IDLE; where++) begin
        abort_case(2, where);
        model.intfault[LB_INT_CFG_PARITY] = 1;
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
        wr(LB_REG_INTFAULT, 32'hF);
        rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      end
      set_config(3, 2, 2, 2, 2);
      session("after the parity errors");
    endtask

    // timeout, and the acknowledge that comes on the timeout edge
    task test_timeout();
      longint q;
      int timeouts[2] = '{50, 4};
      foreach (timeouts[k]) begin
        system.set_mode(jf_lbist_system::NEVER);
        wr(LB_REG_QUIESCE_TIMEOUT, 32'(timeouts[k]));
        wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
        clear_events();
        wr(LB_REG_CTRL, 32'h1);
        q = host.last_done;
        model.count_run();
        sessions++;
        after_edge(q + timeouts[k] + 4);
        expect_eq("test_req_o rise", q + 1, first_after(ev_req_rise, q));
        expect_eq("test_req_o fall at the timeout", q + timeouts[k], first_after(ev_req_fall, q));
        expect_eq("timeout_o rise", q + timeouts[k], first_after(ev_timeout_rise, q));
        expect_eq("DONE interrupt", q + timeouts[k] + 2, first_after(ev_irq_rise, q));
        expect_eq("SETUP after a timeout", 0, ev_tm_rise.size());
        expect_eq("cut_iso_o after a timeout", 0, ev_iso_rise.size());
        finish_session("timeout", LB_OUT_TIMEOUT, 0);
      end
      system.set_mode(jf_lbist_system::ANSWER);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'd1024);
      set_config(3, 2, 2, 2, 2);
      session("after the timeouts");
    endtask

    // LB-3: the acknowledge rises on the timeout edge or just after it, then START
    task test_lb3_ack_after_timeout();
      longint q, q2, f, t;
      int late[2] = '{0, 1};
      set_config(3, 2, 2, 2, 2);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'd40);
      foreach (late[k]) begin
        session_t r;
        scan_result_t scan;
        system.set_mode(jf_lbist_system::NEVER);
        scan = model.run_scan(no_fault(), 0);
        set_signature(scan.misr);
        wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
        arm_checker();
        clear_events();
        wr(LB_REG_CTRL, 32'h1);
        q = host.last_done;
        model.count_run();
        sessions++;
        t = q + 40;
        after_edge(t - ACK_TO_SETUP + late[k]);
        system.force_ack(1);
        system.fall_min = 30;
        system.fall_max = 30;
        if (late[k] == 0) begin
          // seen on the timeout edge: the session goes on
          after_edge(t + 1);
          expect_eq("SETUP on the timeout edge", t, first_after(ev_tm_rise, q) - CONTROL_LAG);
          expect_eq("no timeout_o", 0, ev_timeout_rise.size());
          after_edge(edge_session_end(t));
          model.finish_compare(scan.misr);
          finish_session("acknowledge on the timeout edge", LB_OUT_PASS, 1);
        end else begin
          // one edge late: a timeout, and the next START waits for the acknowledge to fall
          after_edge(t + 1);
          expect_eq("test_req_o fall at the timeout", t, first_after(ev_req_fall, q));
          expect_eq("timeout_o rise", t, first_after(ev_timeout_rise, q));
          finish_session("acknowledge after the timeout", LB_OUT_TIMEOUT, 0);
          system.set_mode(jf_lbist_system::ANSWER, 3, 3);
          clear_events();
          wr(LB_REG_CTRL, 32'h1);
          q2 = host.last_done;
          model.count_run();
          sessions++;
          expect_true("the acknowledge is still high at the new START", vif.test_ack);
          for (int n = 0; n < 200 && ev_req_rise.size() == 0; n++) tick();
          f = system.ack_fall;
          expect_eq("test_req_o rise after the acknowledge is seen low", f + ACK_TO_SETUP,
                    first_after(ev_req_rise, q2));
          for (int n = 0; n < 200 && ev_tm_rise.size() == 0; n++) tick();
          after_edge(edge_session_end(ev_tm_rise[0] - CONTROL_LAG));
          model.finish_compare(scan.misr);
          finish_session("session after the late acknowledge", LB_OUT_PASS, 1);
        end
        system.fall_min = 1;
        system.fall_max = 8;
      end
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // START during a session is refused and counted
    task test_start_during_session();
      longint setup;
      set_config(4, 3, 2, 2, 2);
      start_and_wait_setup("START in TEST", setup);
      write_at(edge_load(setup, 1) + 3, LB_REG_CTRL, 32'h1);
      model.count_missed();
      after_edge(edge_session_end(setup));
      expect_eq("one session for two STARTs", 1, ev_tm_rise.size());
      expect_eq("no timeout_o for a refused START", 0, ev_timeout_rise.size());
      model.finish_compare(model.signature);
      finish_session("START in TEST", LB_OUT_PASS, 1);
      set_config(2, 2, 2, 1, 1);
      session("after the refused START");
    endtask

    // configuration writes in every session state are refused and change nothing
    task test_config_during_session();
      longint setup, r;
      longint edges[$];
      set_config(3, 2, 2, 2, 2);
      system.set_mode(jf_lbist_system::ANSWER, 8, 8);
      start_and_wait_setup("configuration writes", setup);
      r = edge_compare(setup) + OUTCOME_FIXED;
      edges = '{setup + CONTROL_LAG + 2, edge_load(setup, 1) + 1, edge_compare(setup) + 1, r + 3,
                edge_release(r)};
      foreach (edges[k]) begin
        write_at(edges[k], LB_REG_SEED, 32'hDEAD_0001, 1);
        checks++;
      end
      after_edge(edge_handed_back(r) + 2);
      model.finish_compare(model.signature);
      finish_session("configuration writes", LB_OUT_PASS, 1);
      rd_check(LB_REG_SEED, model.seed);
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // with the lock set configuration writes are refused, START and ABORT still work
    task test_lock();
      set_config(3, 2, 2, 1, 2);
      session("before the lock");
      wr(LB_REG_CTRL, 32'h1 << LB_CTRL_LOCK_BIT);
      rd_check(LB_REG_STATUS, status_value());
      wr(LB_REG_SEED, 32'h1111_2222);
      wr(LB_REG_SHIFT_CFG, 32'h0001_0104);
      wr(LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT);
      wr(LB_REG_CTRL, 32'h0);
      rd_check(LB_REG_CTRL, model.read(LB_REG_CTRL));
      session("with the lock");
      reset_block();
      rd_check(LB_REG_STATUS, status_value());
      wr(LB_REG_SEED, 32'h1111_2222);
      rd_check(LB_REG_SEED, 32'h1111_2222);
    endtask

    // periodic requests exactly PERIOD apart, and expiries refused during a session
    task test_periodic();
      longint w, first;
      int unsigned period;
      int runs;
      longint prev;
      set_config(3, 2, 2, 1, 2);
      set_signature(model.run_scan(no_fault(), 0).misr);
      wr(LB_REG_IRQ_ENABLE, 32'h0);
      period = 300;
      system.set_mode(jf_lbist_system::ANSWER, 3, 3);
      clear_events();
      wr(LB_REG_PERIOD, period);
      wr(LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT);
      w = host.last_done;
      runs = 4;
      after_edge(w + 1 + runs * period + 2);
      first = w + 2 + period;
      expect_eq("periodic requests", runs, ev_req_rise.size());
      prev = -1;
      foreach (ev_req_rise[k]) begin
        expect_eq($sformatf("periodic request %0d", k), first + k * period, ev_req_rise[k]);
        if (prev >= 0) measure($sformatf("request %0d to %0d: %0d cycles, PERIOD %0d", k - 1, k,
                                         ev_req_rise[k] - prev, period));
        prev = ev_req_rise[k];
      end
      for (int k = 0; k < runs; k++) model.count_run();

      // stop it while IDLE, between two expiries
      after_edge(w + 1 + (runs + 1) * period - period / 2);
      wr(LB_REG_CTRL, 32'h0);
      model.periodic = 0;
      model.outcome = LB_OUT_PASS;
      model.events[LB_EV_DONE] = 1;
      tick(period + 10);
      expect_eq("requests after PERIODIC cleared", runs, ev_req_rise.size());
      expect_eq("periodic sessions ended", runs, ev_tm_fall.size());
      foreach (ev_tm_fall[k])
        expect_eq($sformatf("periodic session %0d test time", k), model.scan_cycles() + OUTCOME_FIXED,
                  ev_tm_fall[k] - ev_tm_rise[k]);
      expect_eq("fail_o during periodic sessions", 0, ev_fail_rise.size());
      rd_check(LB_REG_STATUS, status_value());
      rd_check(LB_REG_RUN_COUNT, 32'(model.run_count));
      rd_check(LB_REG_FAIL_COUNT, 0);
      clear_all_events();
      model.events = '0;

      // a period shorter than a session: refused expiries raise timeout_o
      period = 30;
      set_config(4, 2, 2, 1, 2);
      set_signature(model.run_scan(no_fault(), 0).misr);
      clear_events();
      wr(LB_REG_PERIOD, period);
      wr(LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT);
      w = host.last_done;
      after_edge(w + 1 + period + 1);
      expect_eq("first short-period request", w + 2 + period, first_after(ev_req_rise, w));
      for (int n = 0; n < 400 && ev_tm_fall.size() == 0; n++) tick();
      expect_true("timeout_o from an expiry refused during the session", ev_timeout_rise.size() > 0);
      if (ev_timeout_rise.size() > 0)
        expect_eq("timeout_o on an expiry edge", 0, (ev_timeout_rise[0] - (w + 1)) % period);
      measure($sformatf("short PERIOD %0d: first refused expiry raised timeout_o at edge %0d",
                        period, ev_timeout_rise.size() > 0 ? ev_timeout_rise[0] - w - 1 : -1));
    endtask

    // outside a session the CUT clock runs on every edge and its controls are functional
    task test_transparency();
      longint start_count, start_cycle;
      start_count = longint'(cut_func_count);
      start_cycle = cycle;
      for (int n = 0; n < 500; n++) begin
        tick();
        checks++;
        if (vif.cut_test_mode || vif.cut_scan_en || vif.cut_iso || !vif.cut_rst_n)
          tb_error("CUT controls not functional in IDLE");
        if (cut_sys_out != cut_func_out) tb_error("CUT outputs clamped in IDLE");
      end
      expect_eq("CUT functional pulses in IDLE", cycle - start_cycle,
                longint'(cut_func_count) - start_count);
      set_config(2, 2, 2, 1, 2);
      session("between the functional windows");
      start_count = longint'(cut_func_count);
      start_cycle = cycle;
      system.set_mode(jf_lbist_system::NEVER);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'd300);
      wr(LB_REG_CTRL, 32'h1);
      for (int n = 0; n < 200; n++) begin
        tick();
        if (cut_sys_out != cut_func_out) tb_error("CUT outputs clamped in REQUEST");
      end
      expect_eq("CUT functional pulses in IDLE and REQUEST", cycle - start_cycle,
                longint'(cut_func_count) - start_count);
      measure($sformatf("%0d functional cycles checked by the CUT interface checker",
                        chk_functional_cycles));
      expect_true("checker saw functional cycles", chk_functional_cycles > 500);
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    // LB-2: the settle before every pulse that follows a scan enable change, checked by the CUT
    // interface checker and by the scan enable edges of every session
    task test_lb2_scan_enable_settle();
      longint judged_before;
      int settles[2] = '{1, 15};
      int divs[2] = '{2, 16};
      judged_before = chk_stable_checks;
      foreach (settles[i])
        foreach (divs[j]) begin
          set_config(3, 3, divs[j], settles[i], 2, '0, $urandom | 32'h1);
          session($sformatf("SE_SETTLE %0d SHIFT_DIV %0d", settles[i], divs[j]));
        end
      expect_true("the checker judged pulses", chk_stable_checks > judged_before);
      measure($sformatf("%0d CUT pulses judged for the SE_SETTLE rule", chk_stable_checks - judged_before));
    endtask

    // The system takes the CUT back after a random number of granted cycles. The session is
    // aborted when the drop is seen in SETUP, TEST or COMPARE, and runs to PASS otherwise. Seen
    // in COMPARE it changes only the outcome.
    task drop_session(string what);
      longint setup, m, t_end, r;
      bit aborted;
      scan_result_t scan;
      scan = model.run_scan(no_fault(), 0);
      set_signature(scan.misr);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      system.set_mode(jf_lbist_system::DROP, 1, 6);
      system.drop_after = $urandom_range(model.scan_cycles() + 30, 8);
      chk_counts = 0;
      clear_events();
      wr(LB_REG_CTRL, 32'h1);
      model.count_run();
      sessions++;
      for (int n = 0; n < 400 && ev_tm_rise.size() == 0; n++) tick();
      if (ev_tm_rise.size() == 0) begin
        tb_error($sformatf("%s: no SETUP", what));
        return;
      end
      setup = ev_tm_rise[0] - CONTROL_LAG;
      t_end = edge_compare(setup);
      while (cycle < t_end && system.drops == 0) tick();
      m = system.ack_fall;
      aborted = system.drops > 0 && m + ACK_TO_SETUP - 1 >= setup && m + ACK_TO_SETUP - 1 <= t_end + 1;
      r = aborted && m + ACK_TO_SETUP - 1 < t_end ? m + ACK_TO_SETUP : t_end + OUTCOME_FIXED;
      check_hand_back(what, r, r + 1);
      expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());
      if (aborted) begin
        model.pattern_done = patterns_before(setup, r);
        finish_session(what, LB_OUT_ABORTED, 0);
      end else begin
        model.finish_compare(scan.misr);
        finish_session(what, LB_OUT_PASS, 1);
      end
      if (aborted)
        measure($sformatf("%s: acknowledge dropped %0d cycles into the grant, ABORTED", what,
                          system.drop_after));
      else
        measure($sformatf("%s: acknowledge dropped %0d cycles into the grant, PASS", what,
                          system.drop_after));
      system.set_mode(jf_lbist_system::ANSWER);
      system.drops = 0;
    endtask

    // random configurations, masks, faults and system delays
    task test_random_sessions();
      bit predicted;
      for (int k = 0; k < 12; k++) begin
        int len;
        len = $urandom_range(6, 1);
        system.set_mode(jf_lbist_system::ANSWER, $urandom_range(4, 1), $urandom_range(20, 5));
        system.fall_min = $urandom_range(3, 1);
        system.fall_max = $urandom_range(20, 4);
        set_config(len, $urandom_range(5, 1), $urandom_range(5, 2), $urandom_range(4, 1),
                   $urandom_range(4, 1), $urandom_range(1, 0) ? random_mask() : '0,
                   $urandom | 32'h1);
        if (k % 4 == 3) drop_session($sformatf("random drop %0d", k));
        else if (k % 3 == 2)
          fault_session(make_fault(site_t'($urandom_range(SITE_LINK, SITE_Q)),
                                   $urandom_range(NUM_CHAINS - 1, 0), $urandom_range(len - 1, 0),
                                   $urandom_range(2, 0), 1'($urandom)), predicted);
        else session($sformatf("random session %0d", k), k % 4 == 1);
      end
      system.set_mode(jf_lbist_system::ANSWER);
    endtask
