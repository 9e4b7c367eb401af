  // shared by the core and pin setting tests
  task wait_ack_seen(int max_reads, string what);
    logic [31:0] state;
    for (int n = 0; n < max_reads; n++) begin
      rd(REG_STATE, state);
      if (state[STATE_ACK_SEEN_BIT]) return;
      tick(2);
    end
    tb_error($sformatf("%s: acknowledge not seen after %0d reads", what, max_reads));
  endtask

  // release requests while no counted acknowledge rise exists
  task expect_no_release(string what, int rounds);
    logic [31:0] state;
    for (int n = 0; n < rounds; n++) begin
      wr(REG_ERR_RELEASE, 0);
      rd(REG_STATE, state);
      check_eq({what, ": STATE.ASSERTED"}, 1, state[STATE_ASSERTED_BIT]);
      check_eq({what, ": STATE.RELEASE"}, 1, state[STATE_RELEASE_BIT]);
      check_eq({what, ": STATE.ACK_SEEN"}, 0, state[STATE_ACK_SEEN_BIT]);
      expect_pin_stays(0, 37 + 13 * n, what);
    end
  endtask

  // a manual acknowledge that falls and rises again, first sampled high on the returned edge
  task fresh_ack_rise(output longint high_edge);
    longint low_edge;
    low_edge = next_edge() + 1;
    before_edge(low_edge);
    pmic_cfg.ack_level = 0;
    high_edge = low_edge + 3;
    before_edge(high_edge);
    pmic_cfg.ack_level = 1;
  endtask

  // rst_n with the monitor acknowledge driven by hand, high from rise_edge on
  task ack_reset_case(longint rise_edge, bit high_in_reset, bit high_before_reset);
    string what;
    longint high_edge;
    int unsigned rises;
    what = high_before_reset ? "acknowledge high across the reset" :
        high_in_reset ? "acknowledge rising in reset" :
        $sformatf("acknowledge first sampled high on edge %0d", rise_edge);
    pmic_cfg.ack_manual = 1;
    pmic_cfg.ack_level = high_before_reset;
    @(negedge vif.clk);
    vif.tb_rst_n = 0;
    tick(2);
    if (high_in_reset) pmic_cfg.ack_level = 1;
    tick(2);
    vif.tb_rst_n = 1;
    if (rise_edge == -2) pmic_cfg.ack_level = 1;
    rises = pin_rises;

    // a release request taken on edge 0
    fork
      if (rise_edge >= -1) begin
        before_edge(rise_edge);
        pmic_cfg.ack_level = 1;
      end
      begin
        at_edge(-1);
        host.write(REG_ERR_RELEASE, 0, 0);
        check_eq({what, ": release request completion edge"}, 1, last_done());
      end
    join

    if (!high_before_reset && !high_in_reset && rise_edge >= 1) begin
      wait_pin(1, 20, what);
      check_eq({what, ": release edge"}, rise_edge + 5, pin_rise_edge);
    end else begin
      expect_no_release(what, 2);
      check_eq({what, ": pin rises before a fresh acknowledge"}, rises, pin_rises);
      fresh_ack_rise(high_edge);
      wait_pin(1, 20, {what, ", then a fresh rise"});
      check_eq({what, ", then a fresh rise: release edge"}, high_edge + 5, pin_rise_edge);
    end
    check_eq({what, ": pin rises"}, rises + 1, pin_rises);
    pmic_cfg.ack_level = 0;
    tick(4);
  endtask

  task test_err_ack_held_reset();
    int unsigned falls;
    int unsigned counted;

    // the monitor holds its acknowledge across rst_n and never drops it
    bring_up();
    host_gaps(0, 0);
    pmic_cfg.ack_hold = 32'h7FFF_FFFF;
    pmic_cfg.reack_on_fall = 0;
    pulse(1, 1);
    wait_pin(0, 12, "fatal before the reset");
    tick(pmic_cfg.ack_delay + 12);
    check_eq("monitor acknowledge before the reset", 1, vif.err_ack);
    counted = pmic_acks_counted;
    reset_block(4);
    check_eq("monitor acknowledge across the reset", 1, vif.err_ack);
    expect_no_release("monitor acknowledge held across the reset", 4);
    check_eq("monitor acknowledge still held", 1, vif.err_ack);
    check_eq("monitor acknowledge rises counted since the reset", counted, pmic_acks_counted);

    // the monitor drops its acknowledge and raises it again
    falls = pin_falls;
    pmic_cfg.ack_hold = 0;
    pmic_cfg.reack_on_fall = 1;
    wait_pin(1, pmic_cfg.ack_delay + 20, "release after a fresh acknowledge");
    check_eq("release edge after a fresh acknowledge", err_ack_rise_edge + 6, pin_rise_edge);
    check_eq("pin falls before that release", falls, pin_falls);
    measure($sformatf(
            "acknowledge held across rst_n: no release in %0d requests, pin rose %0d edges after a fresh rise was first sampled",
            4, pin_rise_edge - err_ack_rise_edge - 1));
    audit_log(0);

    // the acknowledge sampled around the end of reset, by hand
    ack_reset_case(-3, 0, 1);
    ack_reset_case(-3, 1, 0);
    for (int edge_index = -2; edge_index <= 2; edge_index++) ack_reset_case(edge_index, 0, 0);
    pmic_cfg.ack_manual = 0;
    measure("acknowledge first sampled high on edges -2 to 0 ignored, on edges 1 and 2 counted with the release 5 edges later");
    audit_log(0);
  endtask

  // a pin setting write whose setup edge is offset edges from the release edge
  task pin_setting_case(int kind, int offset, int minimum, int half_old, int half_new,
                        ref int unsigned phases_checked);
    bit accepted;
    bit toggle_before;
    bit toggle_after;
    int half_after;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] state;
    longint first_sample;
    longint start;
    longint release_edge;
    int unsigned phases;
    int unsigned assertions;
    string what;

    accepted = offset < 0;
    toggle_before = kind == 0 || kind == 2;
    case (kind)
      0: begin
        addr = REG_ERR_PERIOD;
        data = 2 * half_new;
      end
      1: begin
        addr = REG_ERR_CFG;
        data = 1;
      end
      2: begin
        addr = REG_ERR_CFG;
        data = 0;
      end
      default: begin
        addr = REG_ERR_PERIOD;
        data = 2 * half_new;
      end
    endcase
    toggle_after = (kind == 1) ? accepted : (kind == 2) ? !accepted : toggle_before;
    half_after = ((kind == 0 || kind == 3) && accepted) ? half_new : half_old;
    what = $sformatf("%s write 0x%0h, %s mode, setup %0d edges from the release",
                     addr == REG_ERR_CFG ? "ERR_CFG" : "ERR_PERIOD", data,
                     toggle_before ? "toggling" : "static", offset);

    // an assertion whose release is decided by the minimum time
    first_sample = next_edge() + 2;
    before_edge(first_sample);
    pulse(1, 1);
    start = first_sample + 5;
    release_edge = start + minimum;
    at_edge(start + 1);
    @(negedge vif.clk);
    wr(REG_ERR_CFG, 32'(toggle_before));
    wr(REG_ERR_PERIOD, 2 * half_old);
    wr(REG_ERR_RELEASE, 0);
    at_edge(start + 30);
    @(negedge vif.clk);
    rd(REG_STATE, state);
    check_eq({what, ": STATE.ASSERTED"}, 1, state[STATE_ASSERTED_BIT]);
    check_eq({what, ": STATE.RELEASE"}, 1, state[STATE_RELEASE_BIT]);
    check_eq({what, ": STATE.ACK_SEEN"}, 1, state[STATE_ACK_SEEN_BIT]);

    // the monitor expects the setting that the specification lets through
    pmic_cfg.toggle = toggle_after;
    pmic_cfg.half = half_after;
    pmic_cfg.min_low = minimum;
    phases = pmic_phases;
    assertions = pmic_assertions;
    write_at(release_edge + offset + 1, addr, data, !accepted);
    wait_pin(1, 20, what);
    check_eq({what, ": release edge"}, release_edge + 1, pin_rise_edge);

    if (toggle_after) begin
      tick(10 * half_after + 2);
      if (pmic_phases - phases < 9)
        tb_error($sformatf("%s: monitor measured %0d phases", what, pmic_phases - phases));
      phases_checked += pmic_phases - phases;
    end else begin
      expect_pin_stays(1, 6 * half_new, what);
    end
    check_eq({what, ": assertions seen by the monitor"}, assertions, pmic_assertions);
    rd_check(REG_ERR_CFG, 32'(toggle_after));
    rd_check(REG_ERR_PERIOD, 2 * half_after);
  endtask

  task test_err_cfg_write_release();
    int minimum;
    int half_old;
    int half_new;
    int unsigned phases_checked;
    minimum = 60;
    half_old = 6;
    half_new = 9;
    phases_checked = 0;
    reset_block(4);
    host_gaps(0, 0);
    wr(REG_ERR_MIN, minimum);
    pmic_cfg.min_low = minimum;
    release_pin("release before the pin setting writes", minimum + 40);

    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -3; offset <= 3; offset++)
        pin_setting_case(kind, offset, minimum, half_old, half_new, phases_checked);
    end
    check_eq("largest toggle phase deviation seen by the monitor", 0, pmic_phase_dev_max);
    measure($sformatf(
            "pin setting writes with setup 3 to 1 edges before the release accepted, on and after it rejected; %0d released phases measured, largest deviation %0d",
            phases_checked, pmic_phase_dev_max));
    audit_log(28);
  endtask

  // the log since the last reset against the model, quietly for one of many cases
  task check_case_log(int expected, string what);
    logic [31:0] overflow;
    tick(8);
    drain_log();
    read_overflow(overflow);
    check_eq({what, ": occurrences since the reset"}, expected, model.occurrences_total - snap_occ);
    check_eq({what, ": entries read back"}, model.entries_written - snap_entries, log_popped);
    check_eq({what, ": LOG_OVERFLOW"}, 0, overflow);
  endtask

  // one flop of one core copy flipped from the testbench, returns on the falling edge it lands on
  task upset_core_copy(int copy, jf_ref_pkg::core_flop_e flop, int index, output longint at);
    @(posedge vif.clk);
    #1;
    upset_copy_index = copy;
    upset_flop = flop;
    upset_bit = index;
    upset_pending = 1;
    wait (!upset_pending);
    at = upset_edge;
  endtask

  task core_upset_case(int copy, jf_ref_pkg::core_flop_e flop, int index, bit toggle,
                       bit asserted, int delay);
    int minimum;
    int half;
    logic [31:0] state;
    longint first_sample;
    longint deposit;
    longint reload;
    longint written;
    longint expected;
    int unsigned rises;
    string what;

    minimum = 60;
    half = 5;
    what = $sformatf("upset of %s[%0d] in copy %s, %s, %s", flop.name(), index,
                     copy == 0 ? "a" : "b", toggle ? "toggling" : "static",
                     asserted ? "asserted" : "released");
    reset_block(3);
    host_gaps(0, 0);
    wr(REG_RST_TIMEOUT, 40);
    if (toggle) begin
      wr(REG_ERR_CFG, 1);
      wr(REG_ERR_PERIOD, 2 * half);
      pmic_cfg.toggle = 1;
      pmic_cfg.half = half;
    end
    release_pin({what, ": release before the upset"});
    wr(REG_ERR_MIN, minimum);
    pmic_cfg.min_low = minimum;

    // asserted by a fatal fault, acknowledged, and a release request waiting for the minimum time
    if (asserted) begin
      first_sample = next_edge() + 2;
      before_edge(first_sample);
      pulse(1, 1);
      at_edge(first_sample + 5);
      @(negedge vif.clk);
      wait_ack_seen(20, what);
      wr(REG_ERR_RELEASE, 0);
      rd_check(REG_STATE, 32'h1B, 32'h1F);
    end else begin
      tick(8);
    end
    tick(delay);

    upset_core_copy(copy, flop, index, deposit);
    if ($test$plusargs("UPSET_VERBOSE")) tb_note(what);
    reload = deposit + 2;
    at_edge(reload);
    @(negedge vif.clk);
    check_eq({what, ": pin after the reload"}, 0, vif.err_out_n);
    rises = pin_rises;

    // reload, internal-fault report and event
    rd(REG_STATE, state);
    check_eq({what, ": STATE.FATAL"}, 1, state[STATE_FATAL_BIT]);
    check_eq({what, ": STATE.ASSERTED"}, 1, state[STATE_ASSERTED_BIT]);
    check_eq({what, ": STATE.PIN"}, 0, state[STATE_PIN_BIT]);
    check_eq({what, ": STATE.RELEASE"}, 0, state[STATE_RELEASE_BIT]);
    check_eq({what, ": STATE.ACK_SEEN"}, 32'(asserted), state[STATE_ACK_SEEN_BIT]);
    check_eq({what, ": STATE.ARMED"}, 0, state[STATE_ARMED_BIT]);
    check_eq({what, ": STATE.PENDING"}, 0, state[STATE_PENDING_BIT]);
    rd_check(REG_INTFAULT, 32'h1 << INT_MISMATCH);
    rd_check(REG_EVENTS, 32'h1 << EV_INTERNAL, 32'h1 << EV_INTERNAL);
    wr(REG_INTFAULT, 32'h7F);
    rd_check(REG_INTFAULT, 32'h0);
    clear_events();

    // no release before a new request, then the normal rule
    expect_pin_stays(0, int'(reload + minimum + 5 - next_edge()), what);
    wait_ack_seen(40, what);
    wr(REG_ERR_RELEASE, 0);
    written = last_done();
    expected = (written + 1 > reload + minimum) ? written + 2 : reload + minimum + 1;
    wait_pin(1, 20, {what, ": release"});
    check_eq({what, ": release edge"}, expected, pin_rise_edge);
    check_eq({what, ": pin rises after the reload"}, rises + 1, pin_rises);

    // log entry of the mismatch, stamped three edges before mm was set
    check_case_log(asserted ? 2 : 1, what);
    expect_entry(INT_BASE + INT_MISMATCH, deposit + 1 - 3, SEV_FATAL, 0, what);
  endtask

  task test_core_copy_upset();
    jf_ref_pkg::core_flop_e flop;
    int cases;
    int skipped;
    int glitches;
    int only_pass;
    int only_kind;
    int only_index;
    cases = 0;
    skipped = 0;
    glitches = pmic_upset_glitches;

    // one site alone, to reproduce a case
    if (!$value$plusargs("UPSET_PASS=%d", only_pass)) only_pass = -1;
    if (!$value$plusargs("UPSET_FLOP=%d", only_kind)) only_kind = -1;
    if (!$value$plusargs("UPSET_BIT=%d", only_index)) only_index = -1;

    for (int pass = 0; pass < 4; pass++) begin
      if (only_pass >= 0 && pass != only_pass) continue;
      for (int copy = 0; copy < 2; copy++) begin
        for (int kind = 0; kind < int'(jf_ref_pkg::FLOP_KINDS); kind++) begin
          if (only_kind >= 0 && kind != only_kind) continue;
          flop = jf_ref_pkg::core_flop_e'(kind);
          for (int index = 0; index < jf_ref_pkg::core_flop_width(flop); index++) begin
            if (only_index >= 0 && index != only_index) continue;
            // with the fatal state set the handshake rests in DONE, and codes 5 to 7 are undefined
            if (pass >= 2 && flop == jf_ref_pkg::FLOP_RST_STATE && index != 2) begin
              skipped++;
              continue;
            end
            core_upset_case(copy, flop, index, pass[0], pass >= 2, (cases * 3) % 11);
            cases++;
          end
        end
      end
    end
    measure($sformatf(
            "%0d single upsets%s, static and toggling, released and asserted; %0d left out (handshake code 5 or 6); %0d pin flop upsets dropped the pin for part of a cycle before the reload",
            cases, (only_pass < 0 && only_kind < 0 && only_index < 0) ?
            " into every flop of both copies" : " at the selected sites", skipped,
            pmic_upset_glitches - glitches));
  endtask
