    // resets of jf_lbist alone

    // rst_n falls just after the falling edge that follows edge e, so the block is in reset from
    // the middle of cycle e. Returns the edge numbered 0 after rst_n rises again.
    task reset_at(longint e, int low_cycles, output longint edge0);
      after_edge(e);
      #1 vif.rst_n = 0;
      for (int n = 0; n < low_cycles; n++) begin
        tick();
        checks++;
        if (!vif.cut_iso || vif.cut_test_mode || vif.cut_scan_en || vif.cut_rst_n || vif.test_req ||
            vif.fail || vif.timeout || vif.error || vif.irq || vif.pready || vif.cut_scan_in != 0)
          tb_error($sformatf("outputs in reset: iso %0d test_mode %0d scan_en %0d cut_rst_n %0d req %0d fail %0d timeout %0d error %0d irq %0d pready %0d scan_in 0x%0h",
                             vif.cut_iso, vif.cut_test_mode, vif.cut_scan_en, vif.cut_rst_n,
                             vif.test_req, vif.fail, vif.timeout, vif.error, vif.irq, vif.pready,
                             vif.cut_scan_in));
      end
      vif.rst_n = 1;
      edge0 = cycle + BOOT_EDGE0;
      model.reset();
      model.state = LB_ST_IDLE;
      cut_len = model.chain_len;
      arm_checker();
    endtask

    // the hand-back after reset, from the reset at edge e to edge 0 + 33
    task check_boot(string what, longint e, longint edge0);
      int missing, extra;
      after_edge(edge0 + BOOT_ISO_EDGE + BOOT_SETTLE + 2);
      expect_eq({what, ": cut_iso_o fall after reset"}, edge0 + BOOT_ISO_EDGE, first_after(ev_iso_fall,
                                                                                     e + 1));
      expect_eq({what, ": cut_rst_n_o rise after reset"}, edge0 + BOOT_ISO_EDGE + BOOT_SETTLE,
                first_after(ev_crst_rise, e + 1));
      missing = 0;
      extra = 0;
      for (longint n = e + 2; n <= edge0 + BOOT_ISO_EDGE + BOOT_SETTLE; n++) begin
        bit seen;
        seen = 0;
        foreach (pulses[k]) if (pulses[k].edge_num == n) seen = 1;
        if (n <= edge0 + BOOT_LAST_PULSE && !seen) missing++;
        if (n > edge0 + BOOT_LAST_PULSE && seen) extra++;
      end
      expect_eq({what, ": edges without a CUT pulse in reset"}, 0, missing);
      expect_eq({what, ": CUT pulses in the settle after reset"}, 0, extra);
      expect_true({what, ": CUT handed back"}, vif.cut_rst_n && !vif.cut_iso);
    endtask

    // LB-5: a reset of jf_lbist in every session state, and at mid-shift and mid-capture
    task reset_in_state(int where);
      string what;
      longint setup, e, edge0, q;
      what = $sformatf("reset in %s", state_text(where));
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      system.fall_min = 2;
      system.fall_max = 6;
      chk_counts = 0;
      clear_events();
      if (where == IN_REQUEST) begin
        system.set_mode(jf_lbist_system::ANSWER, 40, 40);
        wr(LB_REG_CTRL, 32'h1);
        q = host.last_done;
        e = q + 10;
      end else if (where == IN_IDLE) begin
        e = cycle + 2;
      end else begin
        system.set_mode(jf_lbist_system::ANSWER, 2, 6);
        start_and_wait_setup(what, setup);
        if (setup < 0) return;
        e = abort_edge(where, setup);
      end
      reset_at(e, 3, edge0);
      check_boot(what, e, edge0);
      check_all_registers();
      clear_events();
      chk_counts = 1;
      system.set_mode(jf_lbist_system::ANSWER);
      tick(20);
      set_config(2, 2, 2, 1, 2);
      session({what, ", next session"});
    endtask

    task test_lb5_reset_states();
      for (int where = IN_REQUEST; where <= IN_IDLE; where++) reset_in_state(where);
    endtask

    task test_reset_mid(bit shift);
      reset_in_state(shift ? IN_SHIFT : IN_CAPTURE);
      measure(shift ? "reset in mid-shift, CUT reset and clamped" :
                      "reset in mid-capture, CUT reset and clamped");
    endtask

    // a transfer whose setup phase is edge 0
    task write_at_edge0(longint edge0, logic [11:0] addr, logic [31:0] data);
      bit err;
      after_edge(edge0 - 1);
      host.set_gaps(0, 0);
      err = model.write(addr, data);
      host.write(addr, data, err);
      expect_eq("write in the first cycle after reset completes", edge0 + 1, host.last_done);
    endtask

    // LB-3: START in the first cycles after a reset in mid-session, with the acknowledge high
    task test_lb3_start_after_reset();
      int fall_delay[2] = '{40, 2};
      foreach (fall_delay[k]) begin
        longint setup, e, edge0, q, expected_rise;
        scan_result_t scan;
        set_config(3, 3, 2, 2, 2);
        system.set_mode(jf_lbist_system::ANSWER, 2, 4);
        system.fall_min = fall_delay[k];
        system.fall_max = fall_delay[k];
        start_and_wait_setup("reset in TEST", setup);
        if (setup < 0) return;
        e = edge_load(setup, 1) + 1;
        reset_at(e, 2, edge0);
        cut_len = model.chain_len;
        write_at_edge0(edge0, LB_REG_CTRL, 32'h1);
        q = host.last_done;
        model.count_run();
        sessions++;
        chk_counts = 0;
        for (int n = 0; n < 300 && first_after(ev_req_rise, e) < 0; n++) tick();
        expected_rise = system.ack_fall + ACK_TO_SETUP;
        if (expected_rise < edge0 + BOOT_ISO_EDGE + BOOT_SETTLE + 1)
          expected_rise = edge0 + BOOT_ISO_EDGE + BOOT_SETTLE + 1;
        expect_true("the acknowledge was high at the START", system.ack_fall > e);
        expect_eq($sformatf("test_req_o rise after reset, acknowledge falling %0d cycles late",
                            fall_delay[k]), expected_rise, first_after(ev_req_rise, e));
        system.fall_min = 1;
        system.fall_max = 8;

        // the session at the reset configuration
        arm_checker();
        scan = model.run_scan(no_fault(), 0);
        for (int n = 0; n < 300 && first_after(ev_tm_rise, e) < 0; n++) tick();
        setup = first_after(ev_tm_rise, e) - CONTROL_LAG;
        after_edge(edge_session_end(setup));
        model.finish_compare(scan.misr);
        expect_eq("test time of the session after reset", model.scan_cycles() + OUTCOME_FIXED,
                  first_after(ev_tm_fall, setup) - CONTROL_LAG - setup);
        wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
        finish_session("session started in the first cycle after reset", model.outcome, 1);
      end
    endtask

    task cut_read();
      logic [31:0] data;
      bit err, ok;
      host.transfer(0, LB_REG_ID, '0, 4'h0, 3'b001, data, err, ok);
    endtask

    // reset alone, an access in the first cycle after it, and a transfer cut by reset
    task test_reset_first_cycle();
      longint edge0, e;
      logic [31:0] data;
      int unsigned aborts;

      // alone, in IDLE after configuration
      set_config(7, 9, 5, 3, 3, random_mask(), 32'h0F0F_0001);
      wr(LB_REG_IRQ_ENABLE, 32'hF);
      e = cycle + 1;
      reset_at(e, 4, edge0);
      check_boot("reset in IDLE", e, edge0);
      check_all_registers();

      // a read with its setup phase at edge 0
      reset_at(cycle + 1, 3, edge0);
      after_edge(edge0 - 1);
      host.read(LB_REG_ID, data, 0);
      expect_eq("read in the first cycle after reset completes", edge0 + 2, host.last_done);
      expect_eq("ID read in the first cycle after reset", LB_ID_VALUE, data);

      // a write with its setup phase at edge 0
      reset_at(cycle + 1, 3, edge0);
      write_at_edge0(edge0, LB_REG_SEED, 32'hABCD_0123);
      rd_check(LB_REG_SEED, 32'hABCD_0123);

      // START at edge 0 waits for the hand-back
      reset_at(cycle + 1, 3, edge0);
      cut_len = model.chain_len;
      write_at_edge0(edge0, LB_REG_CTRL, 32'h1);
      model.count_run();
      sessions++;
      for (int n = 0; n < 100 && first_after(ev_req_rise, edge0) < 0; n++) tick();
      expect_eq("test_req_o rise after START at edge 0", edge0 + BOOT_ISO_EDGE + BOOT_SETTLE + 1,
                first_after(ev_req_rise, edge0 - 5));
      for (int n = 0; n < 300 && first_after(ev_tm_fall, edge0) < 0; n++) tick();
      begin
        scan_result_t scan;
        scan = model.run_scan(no_fault(), 0);
        model.finish_compare(scan.misr);
      end
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      finish_session("START at edge 0", model.outcome, 1);

      // a transfer in flight when rst_n falls is dropped and pready stays low in reset
      aborts = host.aborts;
      fork
        cut_read();
      join_none
      tick(1);
      reset_at(cycle, 3, edge0);
      for (int n = 0; n < 20 && host.busy; n++) tick();
      expect_eq("transfers cut by reset", aborts + 1, host.aborts);
      after_edge(edge0 + 2);
      rd_check(LB_REG_ID, LB_ID_VALUE);
    endtask
