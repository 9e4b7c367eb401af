    // reset and start-up

    // rst_n low for some cycles, then released after a falling edge; returns once the CUT is
    // handed back
    task reset_block(int low_cycles = 4, bit wait_boot = 1);
      @(negedge vif.clk);
      vif.rst_n = 0;
      tick(low_cycles);
      start_boot(wait_boot);
    endtask

    task start_boot(bit wait_boot = 1);
      vif.rst_n = 1;
      model.reset();
      cut_len = model.chain_len;
      arm_checker();
      if (wait_boot) begin
        wait_idle_after_boot();
        clear_events();
      end
    endtask

    // cut_rst_n_o rises BOOT_SETTLE edges after cut_iso_o falls
    task wait_idle_after_boot();
      int n;
      for (n = 0; n < 200 && !(vif.cut_rst_n && !vif.cut_iso); n++) tick();
      if (!(vif.cut_rst_n && !vif.cut_iso))
        tb_error("start-up: CUT not handed back within 200 cycles of reset");
      tick(2);
    endtask

    // configuration
    task set_config(int len, int pats, int div, int settle, int cap, logic [63:0] mask = '0,
                    logic [31:0] seed_value = 32'h1234_5678);
      wr(LB_REG_SHIFT_CFG, (32'(div) << LB_SHIFT_CFG_DIV_LSB) |
         (32'(settle) << LB_SHIFT_CFG_SETTLE_LSB) | (32'(cap) << LB_SHIFT_CFG_CAPTURE_LSB));
      wr(LB_REG_CHAIN_LEN, 32'(len));
      wr(LB_REG_PATTERNS, 32'(pats));
      wr(LB_REG_SEED, seed_value);
      wr(LB_REG_CHAIN_MASK_LO, mask[31:0]);
      if (NUM_CHAINS == 64) wr(LB_REG_CHAIN_MASK_HI, mask[63:32]);
      cut_len = len;
      arm_checker();
    endtask

    task set_signature(logic [63:0] value);
      wr(LB_REG_SIGNATURE_LO, value[31:0]);
      if (NUM_CHAINS == 64) wr(LB_REG_SIGNATURE_HI, value[63:32]);
    endtask

    // checker settings for the session about to run
    function void arm_checker();
      chk_shift_div = model.shift_div;
      chk_settle = model.se_settle;
      chk_capture = model.capture;
      chk_len = model.chain_len;
      chk_counts = 1;
    endfunction

    // the CUT pulses of a whole session, from SETUP to the CUT's reset release
    function void expected_pulses(longint setup, longint reset_edge, ref pulse_t q[$]);
      longint l, d, s, c, x, base;
      pulse_t p;
      l = model.chain_len;
      d = model.shift_div;
      s = model.se_settle;
      c = model.capture;
      x = l * d + 2 * s + c + 1;
      q.delete();
      for (int j = 0; j <= model.patterns; j++) begin
        base = setup + s + 1 + j * x;
        for (int i = 0; i < l; i++) begin
          p.edge_num = base + i * d + 1;
          p.scan_en = 1;
          p.test_mode = 1;
          p.iso = 1;
          p.cut_rst_n = 1;
          q.push_back(p);
        end
        if (j < model.patterns) begin
          for (int k = 1; k <= c; k++) begin
            p.edge_num = base + l * d + s + k;
            p.scan_en = 0;
            p.test_mode = 1;
            p.iso = 1;
            p.cut_rst_n = 1;
            q.push_back(p);
          end
        end
      end
      for (int k = 1; k <= CUT_RESET_PULSES; k++) begin
        p.edge_num = reset_edge + s + 1 + k;
        p.scan_en = 0;
        p.test_mode = 0;
        p.iso = 1;
        p.cut_rst_n = 0;
        q.push_back(p);
      end
    endfunction

    // An upset of the sequencer's clock enable adds or removes the CUT pulse at edge e. An added
    // pulse takes the control levels that the port checks see, and the CUT counts it as a shift
    // or a capture by them.
    longint upset_pulse_edge = -1;

    function void toggle_pulse(string what, ref pulse_t q[$], input longint e, output int shift_delta,
                               output int capture_delta);
      pulse_t p;
      int at;
      bit found;
      shift_delta = 0;
      capture_delta = 0;
      found = 0;
      foreach (q[k]) if (q[k].edge_num == e) begin
        found = 1;
        at = k;
      end
      if (found) begin
        p = q[at];
        q.delete(at);
      end else begin
        bit seen;
        seen = 0;
        foreach (pulses[k]) if (pulses[k].edge_num == e) begin
          p = pulses[k];
          seen = 1;
        end
        if (!seen) begin
          tb_error($sformatf("%s: no CUT pulse added at edge %0d", what, e));
          return;
        end
        at = 0;
        while (at < q.size() && q[at].edge_num < e) at++;
        q.insert(at, p);
      end
      if (p.scan_en) shift_delta = found ? -1 : 1;
      else if (p.test_mode) capture_delta = found ? -1 : 1;
    endfunction

    // every pulse from SETUP to the CUT's reset release against the schedule
    function void check_pulses(string what, longint from, longint to, ref pulse_t expected[$]);
      pulse_t seen[$];
      int n;
      foreach (pulses[k]) if (pulses[k].edge_num >= from && pulses[k].edge_num <= to) seen.push_back(pulses[k]);
      checks++;
      if (seen.size() != expected.size())
        tb_error($sformatf("%s: %0d CUT pulses from edge %0d to %0d, expected %0d", what,
                           seen.size(), from, to, expected.size()));
      n = seen.size() < expected.size() ? seen.size() : expected.size();
      for (int k = 0; k < n; k++) begin
        if (seen[k].edge_num != expected[k].edge_num || seen[k].scan_en != expected[k].scan_en ||
            seen[k].test_mode != expected[k].test_mode || seen[k].iso != expected[k].iso ||
            seen[k].cut_rst_n != expected[k].cut_rst_n) begin
          tb_error($sformatf(
                   "%s: CUT pulse %0d at edge %0d (se %0d tm %0d iso %0d rst_n %0d), expected edge %0d (se %0d tm %0d iso %0d rst_n %0d)",
                   what, k, seen[k].edge_num, seen[k].scan_en, seen[k].test_mode, seen[k].iso,
                   seen[k].cut_rst_n, expected[k].edge_num, expected[k].scan_en,
                   expected[k].test_mode, expected[k].iso, expected[k].cut_rst_n));
          break;
        end
      end
    endfunction

    // LB-2: scan enable rises one edge into SETUP and one edge after every last capture pulse
    function void check_scan_enable(string what, longint setup, longint reset_edge);
      longint rises[$], falls[$], seen_rises[$], seen_falls[$];
      longint b, g, ld;
      b = edge_test(setup);
      ld = longint'(model.chain_len) * model.shift_div;
      g = ld + 2 * model.se_settle + model.capture + 1;
      rises.push_back(setup + CONTROL_LAG);
      for (int j = 0; j < model.patterns; j++) begin
        falls.push_back(b + j * g + ld);
        rises.push_back(b + j * g + ld + model.se_settle + model.capture + 1);
      end
      falls.push_back(reset_edge + CONTROL_LAG);
      foreach (ev_se_rise[k])
        if (ev_se_rise[k] >= setup && ev_se_rise[k] <= reset_edge + CONTROL_LAG) seen_rises.push_back(ev_se_rise[k]);
      foreach (ev_se_fall[k])
        if (ev_se_fall[k] >= setup && ev_se_fall[k] <= reset_edge + CONTROL_LAG) seen_falls.push_back(ev_se_fall[k]);
      checks++;
      if (seen_rises != rises || seen_falls != falls)
        tb_error($sformatf("%s: cut_scan_en_o rises %p falls %p, expected rises %p falls %p", what,
                           seen_rises, seen_falls, rises, falls));
    endfunction

    // STATUS as the model has it
    function logic [31:0] status_value();
      return model.read(LB_REG_STATUS);
    endfunction

    bit misr_unknown = 0;

    task check_registers_after(string what);
      rd_check(LB_REG_STATUS, status_value());
      if (!misr_unknown) begin
        rd_check(LB_REG_MISR_LO, model.misr[31:0]);
        if (NUM_CHAINS == 64) rd_check(LB_REG_MISR_HI, model.misr[63:32]);
      end
      rd_check(LB_REG_PATTERN_DONE, 32'(model.pattern_done));
      rd_check(LB_REG_RUN_COUNT, 32'(model.run_count));
      rd_check(LB_REG_FAIL_COUNT, 32'(model.fail_count));
      rd_check(LB_REG_MISSED_COUNT, 32'(model.missed_count));
      rd_check(LB_REG_EVENT, 32'(model.events));
    endtask

    // clears every event, and with it the fault levels
    task clear_all_events();
      write_clear(4'hF);
    endtask

    task write_clear(logic [3:0] bits);
      longint w;
      bit err;
      err = model.write(LB_REG_EVENT, 32'(bits));
      host.write(LB_REG_EVENT, 32'(bits), err);
      w = host.last_done;
      tick(2);
      if (bits[LB_EV_FAIL]) expect_true("fail_o low after its EVENT clear", !vif.fail);
      if (bits[LB_EV_TIMEOUT]) expect_true("timeout_o low after its EVENT clear", !vif.timeout);
      if (bits[LB_EV_ERROR]) expect_true("error_o low after its EVENT clear", !vif.error);
    endtask

    // waits for the block to be IDLE after a session, by the DONE interrupt
    task wait_done(string what, int max_cycles = 2000);
      int n;
      for (n = 0; n < max_cycles && !vif.irq; n++) tick();
      if (!vif.irq) tb_error($sformatf("%s: no DONE interrupt within %0d cycles", what, max_cycles));
    endtask

    // One whole session at the model's configuration: START, handshake, scan, compare, reset
    // and release. Every pulse, every control edge and the outcome are checked against the
    // model, and the registers after it.
    task run_session(string what, session_opt_t opt, output session_t r);
      scan_result_t scan;
      pulse_t expected[$];
      longint w, setup, reset_edge, idle_edge;
      longint shifts0, captures0;
      int shift_delta, capture_delta;
      bit fail_expected;
      logic [63:0] sig;

      r = '{default: -1, outcome: LB_OUT_NONE, misr: '0};
      scan = model.run_scan(cut_fault, opt.x_enable);
      cut_x_enable = opt.x_enable;
      if (scan.x_seen) tb_error($sformatf("%s: the model sees an unknown bit in the signature", what));
      sig = opt.use_signature ? opt.signature : scan.misr;
      if (opt.wrong_signature) sig = sig ^ 64'h1;
      set_signature(sig);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      arm_checker();
      fail_expected = opt.upset_fail || ((sig ^ scan.misr) & model.misr_bits()) != 0;
      clear_events();
      shifts0 = longint'(cut_shift_count);
      captures0 = longint'(cut_capture_count);

      // start
      wr(LB_REG_CTRL, (32'(model.periodic) << LB_CTRL_PERIODIC_BIT) | 32'h1);
      w = host.last_done;
      r.start_done = w;
      model.state = LB_ST_REQUEST;
      model.count_run();
      sessions++;

      // handshake
      for (int n = 0; n < 400 && ev_tm_rise.size() == 0; n++) tick();
      if (ev_tm_rise.size() == 0) begin
        tb_error($sformatf("%s: no SETUP", what));
        return;
      end
      setup = ev_tm_rise[0] - CONTROL_LAG;
      r.setup = setup;
      r.req_rise = first_after(ev_req_rise, w);
      r.ack_rise = system.ack_rise;
      expect_eq({what, ": test_req_o rise after START"}, w + 1, r.req_rise);
      expect_eq({what, ": SETUP after the acknowledge"}, r.ack_rise + ACK_TO_SETUP, setup);
      expect_eq({what, ": cut_scan_en_o rise after SETUP"}, setup + CONTROL_LAG, first_after(ev_se_rise, w));
      expect_eq({what, ": cut_iso_o rise after SETUP"}, setup + CONTROL_LAG, first_after(ev_iso_rise, w));
      model.state = LB_ST_SETUP;

      // scan and compare
      reset_edge = setup + model.scan_cycles() + OUTCOME_FIXED;
      for (int n = 0; n < model.scan_cycles() + 100 && ev_tm_fall.size() == 0; n++) tick();
      r.reset = first_after(ev_tm_fall, setup) - CONTROL_LAG;
      expect_eq({what, ": test time from SETUP to the outcome"}, reset_edge - setup, r.reset - setup);
      model.finish_compare(opt.upset_fail ? ~sig : scan.misr);
      misr_unknown = opt.upset_fail;
      r.outcome = model.outcome;
      r.misr = scan.misr;

      // hand-back
      after_edge(edge_handed_back(reset_edge) + 2);
      r.iso_fall = first_after(ev_iso_fall, setup);
      r.req_fall = first_after(ev_req_fall, setup);
      r.cut_rst_rise = first_after(ev_crst_rise, setup);
      r.fail_rise = first_after(ev_fail_rise, setup);
      expect_eq({what, ": cut_rst_n_o fall"}, reset_edge, first_after(ev_crst_fall, setup));
      expect_eq({what, ": cut_scan_en_o fall after RESET"}, reset_edge + CONTROL_LAG, ev_se_fall[$]);
      expect_eq({what, ": cut_iso_o fall"}, edge_release(reset_edge) + CONTROL_LAG, r.iso_fall);
      expect_eq({what, ": test_req_o fall"}, edge_release(reset_edge), r.req_fall);
      expect_eq({what, ": cut_rst_n_o rise"}, edge_handed_back(reset_edge), r.cut_rst_rise);
      expect_eq({what, ": fail_o rise"}, fail_expected ? reset_edge : -1, r.fail_rise);
      shift_delta = 0;
      capture_delta = 0;
      if (!opt.skip_timing) begin
        expected_pulses(setup, reset_edge, expected);
        if (opt.pulse_upset) toggle_pulse(what, expected, upset_pulse_edge, shift_delta, capture_delta);
        check_pulses(what, setup + 1, r.cut_rst_rise, expected);
      end
      check_scan_enable(what, setup, reset_edge);
      expect_eq({what, ": CUT shift pulses"}, scan.pulses + shift_delta,
                longint'(cut_shift_count) - shifts0);
      expect_eq({what, ": CUT capture pulses"}, longint'(model.patterns) * model.capture + capture_delta,
                longint'(cut_capture_count) - captures0);

      // back to IDLE once the acknowledge is low
      wait_done(what);
      idle_edge = r.cut_rst_rise + 1;
      if (system.ack_fall + 4 > idle_edge) idle_edge = system.ack_fall + 4;
      expect_eq({what, ": DONE interrupt"}, idle_edge + 2, ev_irq_rise[$]);
      model.state = LB_ST_IDLE;
      check_registers_after(what);
      misr_unknown = 0;
      clear_all_events();
      cut_x_enable = 0;
    endtask

    // a passing session at the model's configuration
    task session(string what, bit wrong_signature = 0, bit x_enable = 0);
      session_opt_t opt;
      session_t r;
      opt = '{default: 0};
      opt.wrong_signature = wrong_signature;
      opt.x_enable = x_enable;
      run_session(what, opt, r);
      expect_eq({what, ": outcome"}, wrong_signature ? LB_OUT_FAIL : LB_OUT_PASS, r.outcome);
    endtask
