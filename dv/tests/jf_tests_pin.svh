  // edge after which a watched output took the given level
  task wait_rst_req(bit level, int max_cycles, string what, output longint at);
    for (int n = 0; n < max_cycles && vif.rst_req != level; n++) tick();
    if (vif.rst_req != level)
      tb_error($sformatf("%s: rst_req_o not %0d after %0d cycles", what, level, max_cycles));
    at = level ? rst_req_rise_edge : rst_req_fall_edge;
  endtask

  task wait_rb_req(int p, bit level, int max_cycles, string what, output longint at);
    for (int n = 0; n < max_cycles && vif.rb_req[p] != level; n++) tick();
    if (vif.rb_req[p] != level)
      tb_error($sformatf("%s: rb_req_o[%0d] not %0d after %0d cycles", what, p, level,
                         max_cycles));
    at = level ? rb_req_rise_edge[p] : rb_req_fall_edge[p];
  endtask

  // event-driven wait for long stretches, returns with the pin monitor updated
  task wait_pin_level(bit level);
    wait (vif.err_out_n == level);
    @(posedge vif.clk);
    @(negedge vif.clk);
  endtask

  // pin asserted by a fatal pulse on the given line and acknowledged by the monitor
  task assert_and_ack(int fatal_line);
    logic [31:0] state;
    if (vif.err_out_n) begin
      pulse(fatal_line, 1);
      wait_pin(0, 12, "assert for test");
    end
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_STATE, state);
    check_eq("STATE.ASSERTED before the release attempt", 1, state[STATE_ASSERTED_BIT]);
    check_eq("STATE.ACK_SEEN before the release attempt", 1, state[STATE_ACK_SEEN_BIT]);
  endtask

  task test_alarm_ack_expiry();
    longint first_sample, expiry;
    int timeout;
    timeout = 30;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h1);
    wr(REG_ALARM_TIMEOUT, timeout);
    set_policy(7, SEV_INTERRUPT, 0, 0, 0, 0);
    for (int k = -2; k <= 2; k++) begin
      first_sample = next_edge() + 3;
      before_edge(first_sample);
      pulse(7, 1);
      expiry = first_sample + 4 + timeout;
      write_at(expiry + k, REG_ALARM_ACK, 0);
      if (k >= 0) begin
        wait_pin(0, 20, "alarm acknowledged too late");
        check_eq($sformatf("pin fall with acknowledge %0d cycles after expiry", k),
                 first_sample + 6 + timeout, pin_fall_edge);
        tick(20);
        release_pin("release after alarm expiry");
      end else begin
        expect_pin_stays(1, timeout + 20, "alarm acknowledged in time");
      end
      rd_check(REG_STATE, 0, 32'h1 << STATE_ARMED_BIT);
      tick(10);
    end
    measure("alarm acknowledge one and two edges before expiry disarmed it; on and after the expiry edge the pin fell at E6 + ALARM_TIMEOUT");
    audit_log(5);
  endtask

  task test_alarm_pending();
    longint ack_edge, second;
    logic [31:0] state;
    int timeout;
    timeout = 60;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h1);
    wr(REG_ALARM_TIMEOUT, timeout);
    set_policy(7, SEV_INTERRUPT, 0, 0, 0, 0);
    set_policy(9, SEV_INTERRUPT, 0, 0, 0, 0);

    // second interrupt while armed, acknowledge re-arms, then no acknowledge
    pulse(7, 1);
    tick(10);
    pulse(9, 1);
    tick(8);
    rd(REG_STATE, state);
    check_eq("armed after two interrupts", 1, state[STATE_ARMED_BIT]);
    check_eq("pending after two interrupts", 1, state[STATE_PENDING_BIT]);
    wr(REG_ALARM_ACK, 0);
    ack_edge = last_done();
    rd(REG_STATE, state);
    check_eq("armed after acknowledge with pending", 1, state[STATE_ARMED_BIT]);
    check_eq("pending after acknowledge", 0, state[STATE_PENDING_BIT]);
    wait_pin(0, timeout + 20, "re-armed alarm expiry");
    check_eq("pin fall after re-armed alarm", ack_edge + timeout + 2, pin_fall_edge);
    tick(20);
    release_pin("release after re-armed alarm");

    // one interrupt and an acknowledge disarm
    pulse(7, 1);
    tick(10);
    wr(REG_ALARM_ACK, 0);
    rd_check(REG_STATE, 0, 32'h3 << STATE_ARMED_BIT);
    expect_pin_stays(1, timeout + 30, "acknowledged alarm");

    // acknowledge on the edge an interrupt reaches the alarm
    pulse(7, 1);
    tick(10);
    second = next_edge() + 4;
    fork
      begin
        before_edge(second);
        pulse(9, 1);
      end
      write_at(second + 4, REG_ALARM_ACK, 0);
    join
    rd(REG_STATE, state);
    check_eq("armed after acknowledge meeting an interrupt", 1, state[STATE_ARMED_BIT]);
    wait_pin(0, timeout + 20, "alarm re-armed by a meeting interrupt");
    check_eq("pin fall after alarm re-armed by a meeting interrupt", second + 4 + timeout + 2,
             pin_fall_edge);
    tick(20);
    release_pin("release after second alarm");
    audit_log(5);
  endtask

  // a held level fatal does not cancel the seen acknowledge
  task test_held_fatal_release();
    longint first_sample, written;
    logic [31:0] state;
    int unsigned acks;
    bring_up();
    host_gaps(0, 0);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);

    first_sample = next_edge();
    line(0, 1);
    wait_pin(0, 10, "held fatal");
    check_eq("held fatal pin fall edge", first_sample + 6, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_STATE, state);
    check_eq("acknowledge seen during the hold", 1, state[STATE_ACK_SEEN_BIT]);
    wr(REG_ERR_RELEASE, 0);
    rd(REG_STATE, state);
    check_eq("release request cancelled by the held fatal", 0, state[STATE_RELEASE_BIT]);
    expect_pin_stays(0, 40, "release during the hold");
    line(0, 0);
    tick(8);
    acks = pmic_acks;
    wr(REG_ERR_RELEASE, 0);
    written = last_done();
    wait_pin(1, 10, "release after the held fatal fell");
    check_eq("release edge after the held fatal fell", written + 2, pin_rise_edge);
    check_eq("acknowledges needed for the release", acks, pmic_acks);

    // a second fatal after the acknowledge
    line(0, 1);
    wait_pin(0, 10, "held fatal again");
    tick(pmic_cfg.ack_delay + 12);
    line(0, 0);
    tick(5);
    acks = pmic_acks;
    pulse(1, 1);
    tick(10);
    rd(REG_STATE, state);
    check_eq("fatal after the second fatal", 1, state[STATE_FATAL_BIT]);
    check_eq("acknowledge still seen after the second fatal", 1, state[STATE_ACK_SEEN_BIT]);
    wr(REG_ERR_RELEASE, 0);
    written = last_done();
    wait_pin(1, 10, "release after a second fatal");
    check_eq("release edge after a second fatal", written + 2, pin_rise_edge);
    check_eq("acknowledges needed after a second fatal", acks, pmic_acks);
    audit_log(3);
  endtask

  // a fatal pulse whose request meets the release edge
  task test_release_fatal_collision();
    longint base, written, e3;
    int unsigned rises, falls;
    bring_up();
    host_gaps(0, 0);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    set_policy(2, SEV_FATAL, 0, 0, 0, 0);
    for (int d = -3; d <= 2; d++) begin
      assert_and_ack(2);
      base = next_edge() + 4;
      written = base + 5;
      e3 = written + d;
      rises = pin_rises;
      falls = pin_falls;
      fork
        write_at(written, REG_ERR_RELEASE, 0);
        begin
          before_edge(e3 - 3);
          pulse(1, 1);
        end
      join
      tick(15);
      if (d <= -2) begin
        check_eq($sformatf("rises with the fatal request %0d edges before the release write", -d),
                 rises + 1, pin_rises);
        check_eq("release edge", written + 2, pin_rise_edge);
        check_eq("falls after that release", falls, pin_falls);
      end else if (d <= 0) begin
        check_eq($sformatf("rises with the fatal request %0d edges before the release write", -d),
                 rises, pin_rises);
        rd_check(REG_STATE, 32'h3, 32'hF);
      end else begin
        check_eq("rises with the fatal request after the release", rises + 1, pin_rises);
        check_eq("release edge", written + 2, pin_rise_edge);
        check_eq("pin fall for the fatal after the release", e3 + 3, pin_fall_edge);
        rd_check(REG_STATE, 32'h3, 32'h3);
      end
    end
    audit_log();
  endtask

  // alarm expiry around the release edge
  task test_release_alarm_collision();
    longint first_sample, expiry, written;
    int unsigned rises, falls;
    int timeout;
    timeout = 20;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h1);
    wr(REG_ALARM_TIMEOUT, timeout);
    set_policy(2, SEV_FATAL, 0, 0, 0, 0);
    set_policy(7, SEV_INTERRUPT, 0, 0, 0, 0);
    for (int d = -2; d <= 3; d++) begin
      assert_and_ack(2);
      first_sample = next_edge() + 2;
      expiry = first_sample + 4 + timeout;
      written = expiry - d;
      rises = pin_rises;
      falls = pin_falls;
      before_edge(first_sample);
      pulse(7, 1);
      write_at(written, REG_ERR_RELEASE, 0);
      tick(15);
      if (d <= -1) begin
        check_eq($sformatf("rises with expiry %0d edges before the release write", -d), rises + 1,
                 pin_rises);
        check_eq("release edge", written + 2, pin_rise_edge);
        check_eq("falls after that release", falls, pin_falls);
      end else if (d <= 1) begin
        check_eq($sformatf("rises with expiry %0d edges after the release write", d), rises,
                 pin_rises);
        rd_check(REG_STATE, 32'h3, 32'hF);
      end else begin
        check_eq($sformatf("rises with expiry %0d edges after the release write", d), rises + 1,
                 pin_rises);
        check_eq("release edge", written + 2, pin_rise_edge);
        check_eq("pin fall for the expiry after the release", expiry + 2, pin_fall_edge);
      end
    end
    audit_log();
  endtask

  // a pair turns FAILED around the release edge
  task test_release_nospare_collision();
    longint first_sample, start, written, fall;
    logic [31:0] state;
    int unsigned rises;
    int timeout;
    timeout = 30;
    for (int d = -1; d <= 1; d++) begin
      bring_up();
      host_gaps(0, 0);
      wr(REG_RB_CFG, rb_cfg_word(1, 0));
      wr(REG_RB_TIMEOUT, timeout);
      set_policy(0, SEV_RECOVERABLE, 0, 0, 0, 0);
      set_policy(2, SEV_FATAL, 0, 0, 0, 0);
      pair_cfg[0].lines = '0;
      pair_cfg[0].never_ack = 1;
      assert_and_ack(2);
      first_sample = next_edge() + 2;
      start = first_sample + 4;
      written = start + timeout + d;
      rises = pin_rises;
      before_edge(first_sample);
      pulse(0, 1);
      write_at(written, REG_ERR_RELEASE, 0);
      wait_rb_req(0, 0, timeout + 10, "rollback timeout", fall);
      check_eq("rollback request rise edge", start, pair_req_rise_edge[0]);
      check_eq("rollback request fall edge", start + timeout, fall);
      tick(10);
      if (d < 0) begin
        check_eq("rises with the release before the pair failed", rises + 1, pin_rises);
        check_eq("release edge", written + 2, pin_rise_edge);
        check_eq("pin fall for the failed pair", start + timeout + 3, pin_fall_edge);
      end else begin
        check_eq($sformatf("rises with the release %0d edges after the pair failed", d + 1),
                 rises, pin_rises);
      end
      rd(REG_STATE, state);
      check_eq("STATE.FATAL with a failed pair", 1, state[STATE_FATAL_BIT]);
      check_eq("STATE.GLOBAL with a failed pair", GLOBAL_SAFE_FAILURE,
               state[STATE_GLOBAL_LSB+:GLOBAL_STATE_W]);
      rd_check(REG_PAIR_STATE, 32'(PAIR_FAILED), 32'h7);
      wr(REG_ERR_RELEASE, 0);
      expect_pin_stays(0, 60, "release with a failed pair");
      audit_log();
      pair_cfg[0].never_ack = 0;
    end
  endtask

  // a configuration parity error blocks the release until it is repaired
  task test_release_parity_error();
    longint written;
    logic [31:0] word;
    bring_up();
    host_gaps(0, 0);
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    written = last_done();
    wait_pin(0, 10, "parity error");
    check_eq("pin fall edge after TEST.PARITY", written + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_INTFAULT, word);
    check_eq("INTFAULT.CFG_PARITY", 1, word[INT_CFG_PARITY]);
    rd(REG_EVENTS, word);
    check_eq("INTERNAL event", 1, word[EV_INTERNAL]);
    wr(REG_ERR_RELEASE, 0);
    rd_check(REG_STATE, 32'h3, 32'hF);
    expect_pin_stays(0, 60, "release with an unrepaired parity error");
    wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_CFG_PARITY, 32'h1 << INT_CFG_PARITY);

    // rewriting CTRL repairs the parity
    wr(REG_CTRL, 32'h0);
    tick(4);
    wr(REG_ERR_RELEASE, 0);
    wait_pin(1, 10, "release after the repair");
    check_eq("release edge after the repair", last_done() + 2, pin_rise_edge);
    wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    rd_check(REG_INTFAULT, 32'h0);
    tick(10);
    drain_log();
    expect_entry(INT_BASE + INT_CFG_PARITY, written - 2, SEV_FATAL, 0, "parity error");
    audit_log(1);
  endtask

  // start-up self-test of the comparator, and a mismatch while fatal and acknowledged
  task test_mismatch_selftest();
    longint written, released;
    logic [31:0] state;
    reset_block(4);
    host_gaps(0, 0);
    tick(pmic_cfg.ack_delay + 12);
    wr(REG_TEST, 32'h1 << TEST_MISMATCH_BIT);
    written = last_done();
    tick(4);
    rd_check(REG_INTFAULT, 32'h1 << INT_MISMATCH, 32'h1 << INT_MISMATCH);
    rd_check(REG_EVENTS, 32'h1 << EV_INTERNAL, 32'h1 << EV_INTERNAL);
    wr(REG_INTFAULT, 32'h7F);
    rd_check(REG_INTFAULT, 32'h0);
    wr(REG_ERR_RELEASE, 0);
    released = last_done();
    wait_pin(1, 10, "release after the self-test");
    check_eq("release edge after the self-test", released + 2, pin_rise_edge);
    tick(10);
    drain_log();
    expect_entry(INT_BASE + INT_MISMATCH, written - 2, SEV_FATAL, 0, "self-test mismatch");

    // mismatch while fatal and acknowledged, then a normal release
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    assert_and_ack(1);
    wr(REG_TEST, 32'h1 << TEST_MISMATCH_BIT);
    written = last_done();
    tick(6);
    rd(REG_STATE, state);
    check_eq("STATE.FATAL after the reload", 1, state[STATE_FATAL_BIT]);
    check_eq("STATE.ASSERTED after the reload", 1, state[STATE_ASSERTED_BIT]);
    check_eq("STATE.ACK_SEEN kept by the reload", 1, state[STATE_ACK_SEEN_BIT]);
    check_eq("STATE.ARMED after the reload", 0, state[STATE_ARMED_BIT]);
    check_eq("STATE.PENDING after the reload", 0, state[STATE_PENDING_BIT]);
    wr(REG_ERR_RELEASE, 0);
    released = last_done();
    wait_pin(1, 10, "release after a mismatch while fatal");
    check_eq("release edge after a mismatch while fatal", released + 2, pin_rise_edge);
    tick(10);
    drain_log();
    expect_entry(INT_BASE + INT_MISMATCH, written - 2, SEV_FATAL, 0, "mismatch while fatal");
    audit_log(3);
  endtask

  // a mismatch re-asserts a released pin while the acknowledge is still high
  task test_mismatch_reassert_ack();
    longint written;
    logic [31:0] state;
    pmic_cfg.ack_hold = 100000;
    pmic_cfg.reack_on_fall = 0;
    bring_up();
    host_gaps(0, 0);
    tick(10);
    check_eq("monitor acknowledge held after the release", 1, vif.err_ack);
    wr(REG_TEST, 32'h1 << TEST_MISMATCH_BIT);
    written = last_done();
    wait_pin(0, 6, "mismatch on a released pin");
    check_eq("pin fall edge after a mismatch on a released pin", written + 2, pin_fall_edge);
    tick(4);
    wr(REG_ERR_RELEASE, 0);
    rd(REG_STATE, state);
    check_eq("release request pending", 1, state[STATE_RELEASE_BIT]);
    check_eq("acknowledge seen after the re-assertion", 0, state[STATE_ACK_SEEN_BIT]);
    expect_pin_stays(0, 100, "release with the old acknowledge still high");

    // the monitor acknowledges the new fall
    pmic_cfg.reack_on_fall = 1;
    wait_pin(1, pmic_cfg.ack_delay + 20, "release after a new acknowledge");
    pmic_cfg.ack_hold = 0;
    audit_log(1);
  endtask

  // the minimum assertion counts from the assertion start, also in toggling mode
  task check_min_from_start(string what, int minimum);
    longint first_sample;
    first_sample = next_edge();
    pulse(1, 1);
    tick(8);
    wr(REG_ERR_RELEASE, 0);
    wait_pin(1, minimum + 20, what);
    check_eq($sformatf("%s: release edge", what), first_sample + 6 + minimum, pin_rise_edge);
    measure($sformatf("%s: pin rose %0d cycles after the assertion start, ERR_MIN %0d", what,
                      pin_rise_edge - (first_sample + 5) - 1, minimum));
  endtask

  task test_toggle_min_from_start();
    int half, minimum;
    int unsigned phases;
    half = 16;
    minimum = 40;
    reset_block(4);
    host_gaps(0, 0);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    wr(REG_ERR_CFG, 32'h1);
    wr(REG_ERR_PERIOD, 2 * half);
    wr(REG_ERR_MIN, minimum);
    pmic_cfg.toggle = 1;
    pmic_cfg.half = half;
    pmic_cfg.min_low = minimum;
    release_pin("release into toggling mode");

    // fault in a low phase
    wait_pin(0, 2 * half + 4, "toggling low phase");
    tick(4);
    check_min_from_start("assertion started in a toggling low phase", minimum);

    // fault in a high phase
    tick(3);
    wait_pin(1, 2, "toggling high phase");
    check_min_from_start("assertion started in a toggling high phase", minimum);

    // toggling period after the releases
    phases = pmic_phases;
    tick(10 * 2 * half);
    if (pmic_phases - phases < 18)
      tb_error($sformatf("toggling: %0d phases in %0d cycles", pmic_phases - phases, 20 * half));

    // static mode
    pulse(1, 1);
    wait_pin(0, 10, "assert for static mode");
    wr(REG_ERR_CFG, 32'h0);
    pmic_cfg.toggle = 0;
    tick(pmic_cfg.ack_delay + 12);
    release_pin("release into static mode", minimum + 20);
    tick(5);
    check_min_from_start("assertion in static mode", minimum);
    measure($sformatf("toggle half period %0d: %0d phases checked, largest deviation %0d", half,
                      pmic_phases, pmic_phase_dev_max));
    audit_log(4);
  endtask

  task test_release_while_released();
    logic [31:0] state;
    longint written;
    bring_up();
    host_gaps(0, 0);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    wr(REG_ERR_RELEASE, 0);
    rd(REG_STATE, state);
    check_eq("release request while released", 0, state[STATE_RELEASE_BIT]);
    pulse(1, 1);
    wait_pin(0, 10, "fatal after an ignored release request");
    tick(pmic_cfg.ack_delay + 12);
    expect_pin_stays(0, 100, "ignored release request");
    rd_check(REG_STATE, 32'h0, 32'h1 << STATE_RELEASE_BIT);
    wr(REG_ERR_RELEASE, 0);
    written = last_done();
    wait_pin(1, 10, "release after a fresh request");
    check_eq("release edge", written + 2, pin_rise_edge);
    audit_log(1);
  endtask

  // exact toggling phases counted directly on the pin
  task sample_toggle(int cycles, int half, output int unsigned phases,
                               output int deviation);
    int run;
    bit last;
    bit first;
    run = 1;
    phases = 0;
    deviation = 0;
    first = 1;
    last = vif.err_out_n;
    repeat (cycles) begin
      tick();
      if (vif.err_out_n == last) run++;
      else begin
        if (!first) begin
          phases++;
          if (run - half > deviation) deviation = run - half;
          if (half - run > deviation) deviation = half - run;
        end
        first = 0;
        run = 1;
        last = vif.err_out_n;
      end
    end
  endtask

  task test_timers_min();
    longint first_sample, rise, fall;
    int unsigned phases;
    int deviation;
    reset_block(4);
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h3);
    wr(REG_ALARM_TIMEOUT, 32'h1);
    wr(REG_RST_TIMEOUT, 32'h1);
    rstc_cfg.never_answer = 1;
    set_policy(7, SEV_INTERRUPT, 0, 0, 0, 0);
    release_pin("release for the smallest timers");

    // alarm timeout 1 and reset handshake timeout 1
    first_sample = next_edge();
    pulse(7, 1);
    wait_rst_req(1, 12, "reset request", rise);
    wait_rst_req(0, 4, "reset handshake timeout 1", fall);
    tick(2);
    check_eq("pin fall edge with ALARM_TIMEOUT 1", first_sample + 7, pin_fall_edge);
    check_eq("reset request length with RST_TIMEOUT 1", 1, fall - rise);
    measure($sformatf("alarm timeout 1: measured %0d cycles, deviation %0d",
                      pin_fall_edge - first_sample - 6, pin_fall_edge - first_sample - 7));

    // toggle period 2
    tick(pmic_cfg.ack_delay + 12);
    wr(REG_ERR_CFG, 32'h1);
    wr(REG_ERR_PERIOD, 32'h2);
    pmic_cfg.toggle = 1;
    pmic_cfg.half = 1;
    release_pin("release into period 2");
    sample_toggle(400, 1, phases, deviation);
    if (phases < 390) tb_error($sformatf("period 2: only %0d phases in 400 cycles", phases));
    check_eq("toggle half period deviation at period 2", 0, deviation);
    measure($sformatf(
            "toggle period 2: %0d phases, largest deviation %0d (monitor: %0d phases, largest deviation %0d)",
            phases, deviation, pmic_phases, pmic_phase_dev_max));

    // rollback timeout 1
    wr(REG_RB_CFG, rb_cfg_word(1, NUM_PAIRS - 1));
    wr(REG_RB_TIMEOUT, 32'h1);
    set_policy(0, SEV_RECOVERABLE, 0, 0, 0, 0);
    pair_cfg[0].lines = '0;
    pair_cfg[0].never_ack = 1;
    pulse(0, 1);
    wait_rb_req(0, 1, 12, "rollback request", rise);
    wait_rb_req(0, 0, 4, "rollback timeout 1", fall);
    check_eq("rollback request length with RB_TIMEOUT 1", 1, fall - rise);
    tick(10);
    audit_log(2);
  endtask

  task test_timers_max();
    longint first_sample, rise0, fall1, rise1, fall2;
    longint half, timeout;
    half = 64'h7F_FFFF;
    timeout = 64'hFF_FFFF;
    cycle_limit = 3 * 64'h100_0000;
    reset_block(4);
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h1);
    wr(REG_ALARM_TIMEOUT, 32'(timeout));
    wr(REG_ERR_CFG, 32'h1);
    wr(REG_ERR_PERIOD, 32'(2 * half));
    pmic_cfg.toggle = 1;
    pmic_cfg.half = 32'(half);
    set_policy(7, SEV_INTERRUPT, 0, 0, 0, 0);
    release_pin("release into period 0xFFFFFE");
    rise0 = pin_rise_edge;
    first_sample = next_edge();
    pulse(7, 1);

    wait_pin_level(0);
    fall1 = pin_fall_edge;
    wait_pin_level(1);
    rise1 = pin_rise_edge;
    wait_pin_level(0);
    fall2 = pin_fall_edge;
    check_eq("high phase at period 0xFFFFFE", half, fall1 - rise0);
    check_eq("low phase at period 0xFFFFFE", half, rise1 - fall1);
    check_eq("alarm timeout 0xFFFFFF", timeout, fall2 - first_sample - 6);
    measure($sformatf("toggle period 0xFFFFFE: high %0d, low %0d cycles, deviation %0d and %0d",
                      fall1 - rise0, rise1 - fall1, fall1 - rise0 - half, rise1 - fall1 - half));
    measure($sformatf("alarm timeout 0xFFFFFF: measured %0d cycles, deviation %0d",
                      fall2 - first_sample - 6, fall2 - first_sample - 6 - timeout));
    audit_log(1);
  endtask

  task test_rst_handshake();
    longint first_sample, rise, fall;
    logic [31:0] state;
    int unsigned handshakes, resets;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h2);
    wr(REG_RST_TIMEOUT, 32'd200);
    wr(REG_EVENT_EN, 32'h1 << EV_RST_DONE);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    handshakes = rstc_handshakes;
    first_sample = next_edge();
    pulse(1, 1);
    wait_rst_req(1, 10, "reset request", rise);
    check_eq("reset request rise edge", first_sample + 5, rise);
    wait_rst_req(0, 40, "reset request drop", fall);
    tick(20);
    check_eq("reset handshakes", handshakes + 1, rstc_handshakes);
    rd(REG_STATE, state);
    check_eq("STATE.RST after the handshake", RST_DONE, state[STATE_RST_LSB+:RST_STATE_W]);
    rd(REG_EVENTS, state);
    check_eq("RST_DONE event", 1, state[EV_RST_DONE]);
    check_eq("RST_TIMEOUT event", 0, state[EV_RST_TIMEOUT]);
    check_eq("irq_o with RST_DONE enabled", 1, vif.irq);
    release_pin("release after the reset handshake");
    rd(REG_STATE, state);
    check_eq("STATE.RST after the release", RST_IDLE, state[STATE_RST_LSB+:RST_STATE_W]);
    audit_log(1);

    // the reset controller answers and then resets the block
    rstc_cfg.pulse_reset = 1;
    resets = rstc_resets;
    pulse(1, 1);
    for (int n = 0; n < 200 && rstc_resets == resets; n++) tick();
    check_eq("resets from the reset controller", resets + 1, rstc_resets);
    rstc_cfg.pulse_reset = 0;
    wait (vif.rst_n == 1);
    at_edge(0);
    @(negedge vif.clk);
    rd_check(REG_CTRL, 0);
    rd_check(REG_STATE, 32'h2, 32'hFFFF_FFEF);
    release_pin("release after the controller's reset");
    audit_log(0);
  endtask

  task test_rst_ack_never();
    longint rise, fall;
    logic [31:0] state;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h2);
    wr(REG_RST_TIMEOUT, 32'd40);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    rstc_cfg.never_answer = 1;
    pulse(1, 1);
    wait_rst_req(1, 10, "reset request", rise);
    wait_rst_req(0, 50, "reset handshake timeout", fall);
    check_eq("reset request length with RST_TIMEOUT 40", 40, fall - rise);
    tick(2);
    rd(REG_EVENTS, state);
    check_eq("RST_TIMEOUT event", 1, state[EV_RST_TIMEOUT]);
    check_eq("RST_DONE event", 0, state[EV_RST_DONE]);
    rd(REG_STATE, state);
    check_eq("STATE.RST after the timeout", RST_DONE, state[STATE_RST_LSB+:RST_STATE_W]);
    release_pin("release after a reset timeout");
    rd(REG_STATE, state);
    check_eq("STATE.RST after the release", RST_IDLE, state[STATE_RST_LSB+:RST_STATE_W]);
    rstc_cfg.never_answer = 0;
    audit_log(1);
  endtask

  // an acknowledge left high across rst_n never completes a new handshake
  task test_rst_ack_stuck_reset();
    longint rise, fall;
    logic [31:0] state;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h2);
    wr(REG_RST_TIMEOUT, 32'd60);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    rstc_cfg.hold_high = 1;
    pulse(1, 1);
    wait_rst_req(1, 10, "reset request", rise);
    wait_rst_req(0, 20, "reset request drop", fall);
    tick(80);
    check_eq("reset acknowledge held", 1, vif.rst_ack);
    rd(REG_EVENTS, state);
    check_eq("RST_TIMEOUT with the acknowledge stuck in DROP", 1, state[EV_RST_TIMEOUT]);
    audit_log(1);

    // reset with the acknowledge high
    reset_block(3);
    wr(REG_CTRL, 32'h2);
    wr(REG_RST_TIMEOUT, 32'd60);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    release_pin("release after reset with a stuck acknowledge");
    pulse(1, 1);
    tick(12);
    rd(REG_STATE, state);
    check_eq("STATE.RST waiting for the acknowledge to fall", RST_WAIT_LOW,
             state[STATE_RST_LSB+:RST_STATE_W]);
    for (int n = 0; n < 70; n++) begin
      if (vif.rst_req) begin
        tb_error("rst_req_o rose while the acknowledge was held high");
        break;
      end
      tick();
    end
    rd(REG_STATE, state);
    check_eq("STATE.RST after the wait timed out", RST_DONE, state[STATE_RST_LSB+:RST_STATE_W]);
    rd(REG_EVENTS, state);
    check_eq("RST_TIMEOUT after the wait", 1, state[EV_RST_TIMEOUT]);
    check_eq("RST_DONE after the wait", 0, state[EV_RST_DONE]);

    // the acknowledge falls, and the next episode completes
    rstc_cfg.hold_high = 0;
    tick(10);
    release_pin("release after the timed-out wait");
    wr(REG_EVENTS, 32'h1FF);
    pulse(1, 1);
    wait_rst_req(1, 10, "reset request after the acknowledge fell", rise);
    wait_rst_req(0, 30, "reset request drop", fall);
    tick(20);
    rd(REG_EVENTS, state);
    check_eq("RST_DONE after a normal handshake", 1, state[EV_RST_DONE]);
    check_eq("RST_TIMEOUT after a normal handshake", 0, state[EV_RST_TIMEOUT]);
    release_pin("release after the normal handshake");
    audit_log(2);
  endtask
