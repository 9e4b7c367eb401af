    // stopping periodic sessions while the block is busy in every cycle

    localparam int STOP_ACK_DELAY = 3;
    localparam int STOP_SESSION = 49;

    // Sessions of SHIFT_DIV 2, SE_SETTLE 1, CAPTURE_PULSES 1, CHAIN_LEN 2 and PATTERNS 1, with
    // QUIESCE_TIMEOUT 40 and a system that answers both edges of test_req_o after 3 cycles, so
    // a session lasts STOP_SESSION cycles from REQUEST to IDLE.
    task stop_setup(logic [31:0] period);
      set_config(2, 1, 2, 1, 1, '0, 32'h5709_0001);
      set_signature(model.run_scan(no_fault(), 0).misr);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'd40);
      wr(LB_REG_IRQ_ENABLE, 32'h0);
      wr(LB_REG_PERIOD, period);
      system.set_mode(jf_lbist_system::ANSWER, STOP_ACK_DELAY, STOP_ACK_DELAY);
      system.fall_min = STOP_ACK_DELAY;
      system.fall_max = STOP_ACK_DELAY;
    endtask

    task stop_restore();
      system.fall_min = 1;
      system.fall_max = 8;
      system.set_mode(jf_lbist_system::ANSWER);
      chk_counts = 1;
    endtask

    // the model's busy term in cycle t
    function void plan_busy_at(longint t, ref session_plan_t plans[$]);
      model.state = LB_ST_IDLE;
      model.start_pending = 0;
      foreach (plans[k]) begin
        if (model.plan_state(plans[k], t) != LB_ST_IDLE)
          model.state = model.plan_state(plans[k], t);
        if (plans[k].request == t + 1) model.start_pending = 1;
      end
    endfunction

    // a write completing at edge w, judged by the block's state in cycle w - 2
    task write_planned(longint w, logic [11:0] addr, logic [31:0] data,
                       ref session_plan_t plans[$]);
      bit err;
      plan_busy_at(w - 2, plans);
      err = model.write_done_at(w, addr, data);
      write_at(w, addr, data, err);
      checks++;
      model.state = LB_ST_IDLE;
      model.start_pending = 0;
    endtask

    // Writes that set PERIODIC or a nonzero PERIOD while a session runs are refused, and a
    // PERIOD write of 0 is taken. Each is written only while the model has the block busy, so a
    // taken write never starts the timer again.
    int set_refusals = 0;

    task refuse_sets(longint from, ref session_plan_t plans[$]);
      logic [11:0] addr[3] = '{LB_REG_CTRL, LB_REG_PERIOD, LB_REG_PERIOD};
      logic [31:0] data[3] = '{32'h1 << LB_CTRL_PERIODIC_BIT, 32'd50, 32'd0};
      longint w;
      w = from;
      foreach (addr[k]) begin
        plan_busy_at(w - 2, plans);
        if (model.state != LB_ST_IDLE || model.start_pending) begin
          write_planned(w, addr[k], data[k], plans);
          if (data[k] != 0) set_refusals++;
        end
        w += 3;
      end
    endtask

    // port edges of the planned sessions, and the registers once they are over
    task check_plan(string what, ref session_plan_t plans[$], input int refused,
                    input longint first_refused, input longint from);
      longint req_rises[$], req_falls[$], tm_rises[$], resets[$];
      longint last_idle, seen[$];
      foreach (plans[k]) begin
        if (plans[k].req_rise >= 0) req_rises.push_back(plans[k].req_rise);
        if (plans[k].req_fall >= 0) req_falls.push_back(plans[k].req_fall);
        if (plans[k].setup >= 0) tm_rises.push_back(plans[k].setup + CONTROL_LAG);
        if (plans[k].reset >= 0) resets.push_back(plans[k].reset);
      end
      last_idle = plans.size() > 0 ? plans[$].idle : from;

      // two periods of the old timer after the last session, with no request
      after_edge(last_idle + 2 * STOP_SESSION + 4);
      checks += 4;
      foreach (ev_req_rise[k]) if (ev_req_rise[k] >= from) seen.push_back(ev_req_rise[k]);
      if (seen != req_rises)
        tb_error($sformatf("%s: test_req_o rises %p, expected %p", what, seen, req_rises));
      seen.delete();
      foreach (ev_req_fall[k]) if (ev_req_fall[k] >= from) seen.push_back(ev_req_fall[k]);
      if (seen != req_falls)
        tb_error($sformatf("%s: test_req_o falls %p, expected %p", what, seen, req_falls));
      seen.delete();
      foreach (ev_tm_rise[k]) if (ev_tm_rise[k] >= from) seen.push_back(ev_tm_rise[k]);
      if (seen != tm_rises)
        tb_error($sformatf("%s: cut_test_mode_o rises %p, expected %p", what, seen, tm_rises));
      seen.delete();
      foreach (ev_crst_fall[k]) if (ev_crst_fall[k] >= from) seen.push_back(ev_crst_fall[k]);
      if (seen != resets)
        tb_error($sformatf("%s: cut_rst_n_o falls %p, expected %p", what, seen, resets));
      expect_eq({what, ": timeout_o rise"}, first_refused, first_after(ev_timeout_rise, from));
      expect_eq({what, ": fail_o rise"}, -1, first_after(ev_fail_rise, from));
      expect_eq({what, ": error_o rise"}, -1, first_after(ev_error_rise, from));

      // registers
      foreach (plans[k]) begin
        model.count_run();
        if (plans[k].outcome == LB_OUT_PASS) model.finish_compare(model.signature);
        else begin
          model.outcome = plans[k].outcome;
          model.events[LB_EV_DONE] = 1;
        end
      end
      repeat (refused) model.count_missed();
      if (refused > 0) model.events[LB_EV_TIMEOUT] = 1;
      rd_check(LB_REG_STATUS, status_value());
      rd_check(LB_REG_RUN_COUNT, 32'(model.run_count));
      rd_check(LB_REG_FAIL_COUNT, 32'(model.fail_count));
      rd_check(LB_REG_MISSED_COUNT, 32'(model.missed_count));
      rd_check(LB_REG_EVENT, 32'(model.events));
      rd_check(LB_REG_CTRL, model.read(LB_REG_CTRL));
      rd_check(LB_REG_PERIOD, model.period);
      rd_check(LB_REG_INTFAULT, 32'h0);
      if (plans.size() > 0 && plans[$].outcome == LB_OUT_PASS) begin
        rd_check(LB_REG_MISR_LO, model.misr[31:0]);
        rd_check(LB_REG_PATTERN_DONE, 32'(model.pattern_done));
      end
      expect_eq({what, ": period timer in the model"}, -1, model.next_expiry);
      write_clear(4'hF);
      sessions += plans.size();
    endtask

    // Case a: PERIOD 50, so each session starts on the edge after the last one ends, and a
    // CTRL write of 0 lands phase cycles after the third session's REQUEST.
    task stop_busy_round(int phase);
      string what;
      session_plan_t plans[$];
      longint from, w_on, w_stop, first_refused;
      int refused;
      what = $sformatf("CTRL write of 0 at REQUEST + %0d", phase);
      stop_setup(32'd50);
      arm_checker();
      clear_events();
      from = cycle;
      w_on = cycle + 4;
      write_planned(w_on, LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT, plans);
      expect_eq({what, ": first expiry"}, w_on + 51, model.next_expiry);
      w_stop = model.next_expiry + 2 * 50 + phase;
      refused = model.plan_periodic(w_stop + 1, STOP_ACK_DELAY, STOP_ACK_DELAY, -1, plans,
                                    first_refused);
      foreach (plans[k])
        expect_eq({what, ": session length in the model"}, STOP_SESSION,
                  plans[k].idle - plans[k].request);
      expect_eq({what, ": sessions in the model"}, phase == STOP_SESSION ? 4 : 3, plans.size());
      write_planned(w_stop, LB_REG_CTRL, 32'h0, plans);
      refuse_sets(w_stop + 3, plans);
      check_plan(what, plans, refused, first_refused, from);
    endtask

    task test_periodic_stop_busy();
      int phases[$] = '{0, STOP_SESSION, 1, STOP_SESSION - 1, 24};
      repeat (4) phases.push_back($urandom_range(STOP_SESSION, 0));
      set_refusals = 0;
      foreach (phases[k]) stop_busy_round(phases[k]);
      expect_true("sets of PERIODIC or PERIOD refused while busy", set_refusals > 0);
      measure($sformatf("%0d stop writes taken while busy, %0d sets refused", phases.size(),
                        set_refusals));
      stop_restore();
      set_config(3, 2, 2, 2, 2);
      session("after the stopped periodic sessions");
    endtask

    // Case b: PERIOD 1, an expiry on every edge. An ABORT write lands offset edges after the
    // first expiry, then CTRL = 0 and PERIOD = 0. ABORT on its own clears PERIODIC too, so it
    // is a stop write itself, and ABORT with PERIODIC set is not.
    task stop_abort_round(int offset, bit keep_periodic);
      string what;
      session_plan_t plans[$];
      longint from, w_on, w_abort, w_ctrl, w_period, first_refused;
      logic [31:0] abort_data;
      bit [2:0] abort_state;
      string outcomes;
      int refused;
      abort_data = (32'(keep_periodic) << LB_CTRL_PERIODIC_BIT) | (32'h1 << LB_CTRL_ABORT_BIT);
      stop_setup(32'd1);
      chk_counts = 0;
      clear_events();
      from = cycle;
      w_on = cycle + 4;
      write_planned(w_on, LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT, plans);
      w_abort = model.next_expiry + offset;
      w_ctrl = w_abort + $urandom_range(40, 2);
      w_period = w_ctrl + $urandom_range(20, 2);
      what = $sformatf("CTRL 0x%0h at %0d, CTRL 0 at %0d and PERIOD 0 at %0d", abort_data,
                       w_abort - model.next_expiry, w_ctrl - model.next_expiry,
                       w_period - model.next_expiry);
      refused = model.plan_periodic(keep_periodic ? w_ctrl + 1 : w_abort + 1, STOP_ACK_DELAY,
                                    STOP_ACK_DELAY, w_abort, plans, first_refused);
      abort_state = LB_ST_IDLE;
      outcomes = "";
      foreach (plans[k]) begin
        if (model.plan_state(plans[k], w_abort - 1) != LB_ST_IDLE)
          abort_state = model.plan_state(plans[k], w_abort - 1);
        outcomes = $sformatf("%s %0d", outcomes, plans[k].outcome);
      end
      measure($sformatf("%s: ABORT in state %0d, outcomes%s, %0d expiries refused", what,
                        abort_state, outcomes, refused));
      write_planned(w_abort, LB_REG_CTRL, abort_data, plans);
      write_planned(w_ctrl, LB_REG_CTRL, 32'h0, plans);
      write_planned(w_period, LB_REG_PERIOD, 32'h0, plans);
      refuse_sets(w_period + 3, plans);
      check_plan(what, plans, refused, first_refused, from);
    endtask

    // with LOCK set, the stop writes are refused, an ABORT among them included, and the
    // sessions go on
    task stop_refused_under_lock();
      string what;
      session_plan_t plans[$];
      longint from, w_on, w_lock, last, first_refused;
      longint seen[$], expected[$];
      int refused;
      what = "stop writes under LOCK";
      stop_setup(32'd1);
      chk_counts = 0;
      clear_events();
      from = cycle;
      w_on = cycle + 4;
      write_planned(w_on, LB_REG_CTRL, 32'h1 << LB_CTRL_PERIODIC_BIT, plans);
      last = w_on + 6 * STOP_SESSION;
      refused = model.plan_periodic(last, STOP_ACK_DELAY, STOP_ACK_DELAY, -1, plans, first_refused);
      w_lock = w_on + 6;
      write_planned(w_lock, LB_REG_CTRL, (32'h1 << LB_CTRL_PERIODIC_BIT) |
                    (32'h1 << LB_CTRL_LOCK_BIT), plans);
      write_planned(w_lock + 3, LB_REG_CTRL, 32'h0, plans);
      write_planned(w_lock + 6, LB_REG_PERIOD, 32'h0, plans);
      write_planned(w_lock + 9, LB_REG_CTRL, 32'h1 << LB_CTRL_ABORT_BIT, plans);
      write_planned(w_lock + 12, LB_REG_PERIOD, 32'd50, plans);
      write_planned(w_lock + 2 * STOP_SESSION, LB_REG_CTRL, 32'h0, plans);
      expect_true({what, ": refused in the model"},
                  model.periodic && model.period == 1 && model.locked);
      after_edge(last + 2);
      foreach (plans[k])
        if (plans[k].req_rise >= 0 && plans[k].req_rise <= last)
          expected.push_back(plans[k].req_rise);
      foreach (ev_req_rise[k])
        if (ev_req_rise[k] >= from && ev_req_rise[k] <= last) seen.push_back(ev_req_rise[k]);
      checks++;
      if (seen != expected)
        tb_error($sformatf("%s: test_req_o rises %p, expected %p", what, seen, expected));
      expect_eq({what, ": first refused expiry"}, first_refused,
                first_after(ev_timeout_rise, from));
      expect_eq({what, ": error_o rise"}, -1, first_after(ev_error_rise, from));
      rd_check(LB_REG_CTRL, model.read(LB_REG_CTRL));
      rd_check(LB_REG_PERIOD, 32'd1);
      rd_check(LB_REG_STATUS, 32'h1 << LB_STATUS_LOCKED_BIT, 32'h1 << LB_STATUS_LOCKED_BIT);
      measure($sformatf("%s: %0d sessions and %0d refused expiries up to edge %0d", what,
                        plans.size(), refused, last - w_on));
    endtask

    // Counted from the first expiry, the second session is in REQUEST from cycle 50, SETUP from
    // 58, TEST from 60, COMPARE from 72, RESET from 74 and RELEASE from 92, and IDLE is entered
    // at 99. An ABORT completing at edge W acts by the state in cycle W - 1.
    task test_periodic_stop_abort();
      int offsets[$] = '{51, 56, 59, 60, 65, 73, 80, 95, 100};
      repeat (3) offsets.push_back($urandom_range(2 * STOP_SESSION + 40, STOP_SESSION));
      set_refusals = 0;
      foreach (offsets[k]) stop_abort_round(offsets[k], k % 2 == 1);
      expect_true("sets of PERIODIC or PERIOD refused while busy", set_refusals > 0);
      stop_restore();
      set_config(3, 2, 2, 2, 2);
      session("after the aborted periodic sessions");
      stop_refused_under_lock();
      stop_restore();
    endtask
