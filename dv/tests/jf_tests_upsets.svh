  // upset outcomes of the control words, the APB slave and the first-fault capture

  localparam int BURST_FIRST = 2;
  localparam int BURST_A = 4;
  localparam int BURST_B = 3;

  // one flop inverted between edge cycle and the edge after it
  task upset_in_cycle(longint cycle, upset_site_e site, int index = 0, int bit_index = 0);
    before_edge(cycle + 1);
    upset(site, index, bit_index);
  endtask

  // the one-cycle report of an upset at edge cycle, then the pin released again
  task settle_report(int detector, longint cycle, string what);
    wait_pin(0, 12, what);
    check_eq({what, ": pin fall edge"}, cycle + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(detector, what);
    release_and_clear(what);
  endtask

  task check_overflow_read(longint expected, string what);
    logic [31:0] word;
    rd(REG_LOG_OVERFLOW, word);
    check_eq({what, ": LOG_OVERFLOW"}, expected, word);
    log_overflow_read += word;
    wr(REG_LOG_OVERFLOW, 0);
  endtask

  // Two vectors of occurrences, BURST_A faults first and BURST_B faults one cycle later, so
  // that the queue holds both from edge t0 + 5. Returns t0, the first group's timestamp.
  task queue_two_vectors(output longint t0);
    t0 = next_edge() + 2;
    before_edge(t0);
    for (int i = 0; i < BURST_A; i++) line(BURST_FIRST + i, 1);
    tick();
    for (int i = 0; i < BURST_A; i++) line(BURST_FIRST + i, 0);
    for (int i = 0; i < BURST_B; i++) line(BURST_FIRST + BURST_A + i, 1);
    tick();
    for (int i = 0; i < BURST_B; i++) line(BURST_FIRST + BURST_A + i, 0);
  endtask

  // Every queued occurrence logged once and in order. The LOG_PARITY rise arrives at edge
  // U + 2 and is counted as overflow when both queue entries are still held in cycle U + 1,
  // which is the case from t0 + 5 until the first vector has drained at t0 + 8.
  task check_burst_log(int first, longint t0, longint upset_cycle, string what);
    bit queue_full;
    queue_full = upset_cycle + 1 >= t0 + 5 && upset_cycle + 1 <= t0 + 7;
    drain_log();
    check_eq({what, ": log entries"}, BURST_A + BURST_B + !queue_full, log_seen.size() - first);
    for (int i = 0; i < BURST_A; i++) expect_entry(BURST_FIRST + i, t0, SEV_INTERRUPT, 0, what);
    for (int i = 0; i < BURST_B; i++)
      expect_entry(BURST_FIRST + BURST_A + i, t0 + 1, SEV_INTERRUPT, 0, what);
    if (!queue_full) expect_entry(INT_BASE + INT_LOG_PARITY, upset_cycle - 2, SEV_FATAL, 0, what);
    check_log_order();
    check_overflow_read(queue_full, what);
  endtask

  // queue control words upset while both queue entries are draining
  task test_upset_queue_queued();
    upset_site_e sites[5];
    int bits[5];
    longint t0, cycle;
    int first;
    string what;
    sites = '{
        SITE_QUEUE_OCCUPANCY,
        SITE_QUEUE_NEXT_INDEX,
        SITE_QUEUE_CONTROL_PARITY,
        SITE_QUEUE_OCCUPANCY_B,
        SITE_QUEUE_NEXT_INDEX_B
    };
    bits = '{1, 2, 0, 0, 1};
    log_setup();
    for (int i = 0; i < BURST_A + BURST_B; i++)
      set_policy(BURST_FIRST + i, SEV_INTERRUPT, 0, 0, 0, 0);
    foreach (sites[s]) begin
      for (int offset = 0; offset < 6; offset++) begin
        what = $sformatf("%s bit %0d upset %0d cycles after the first push", sites[s].name(),
                         bits[s], offset);
        drain_log();
        first = log_seen.size();
        queue_two_vectors(t0);
        cycle = t0 + 4 + offset;
        upset_in_cycle(cycle, sites[s], 0, bits[s]);
        settle_report(INT_LOG_PARITY, cycle, what);
        check_burst_log(first, t0, cycle, what);
      end
    end
    audit_log();
  endtask

  // log FIFO control words upset on the edge before a pop, before a drain into a full log, and
  // in the setup cycle of a LOG_HEAD read
  task test_upset_log_busy();
    upset_site_e sites[11];
    int bits[11];
    longint cycle, t0;
    int first;
    logic [31:0] word;
    string what;
    sites = '{
        SITE_FIFO_COUNT,
        SITE_FIFO_COUNT_B,
        SITE_FIFO_READ_POINTER,
        SITE_FIFO_READ_POINTER_B,
        SITE_FIFO_WRITE_POINTER,
        SITE_FIFO_WRITE_POINTER_B,
        SITE_FIFO_HEAD_VALID,
        SITE_FIFO_HEAD_VALID_B,
        SITE_FIFO_BYPASS_FLAG,
        SITE_FIFO_BYPASS_FLAG_B,
        SITE_FIFO_CONTROL_PARITY
    };
    bits = '{0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    log_setup();

    foreach (sites[s]) begin
      // a pop completing on the edge after the upset
      what = $sformatf("%s upset before a pop, 3 entries", sites[s].name());
      drain_log();
      first = log_seen.size();
      fill_log(3);
      cycle = next_edge() + 2;
      fork
        write_at(cycle + 1, REG_LOG_POP, 0);
        upset_in_cycle(cycle, sites[s], 0, bits[s]);
      join
      log_popped++;
      rd_check(REG_LOG_STATUS, 32'd2);
      settle_report(INT_LOG_PARITY, cycle, what);
      drain_log();
      check_eq({what, ": entries after the pop"}, 3, log_seen.size() - first);
      for (int k = first; k < first + 2; k++)
        check_eq({what, ": entry index"}, QUEUE_FAULT, log_seen[k].index);
      check_log_order();

      // a LOG_HEAD read whose setup edge is the upset edge
      what = $sformatf("%s upset in the setup cycle of a LOG_HEAD read", sites[s].name());
      fill_log(2);
      cycle = next_edge() + 2;
      fork
        begin
          before_edge(cycle);
          rd(REG_LOG_HEAD, word);
        end
        upset_in_cycle(cycle, sites[s], 0, bits[s]);
      join
      check_eq({what, ": LOG_HEAD valid"}, 1, word[ENTRY_VALID_BIT]);
      check_eq({what, ": LOG_HEAD index"}, QUEUE_FAULT, word[ENTRY_INDEX_LSB+:INDEX_W]);
      settle_report(INT_LOG_PARITY, cycle, what);
      drain_log();

      // a full log, with an occurrence queued for the drain on the edge after the upset
      what = $sformatf("%s upset with the log full and one occurrence queued", sites[s].name());
      fill_log(LOG_DEPTH);
      rd_check(REG_LOG_STATUS, 32'(LOG_DEPTH));
      t0 = next_edge() + 2;
      before_edge(t0);
      line(QUEUE_FAULT, 1);
      tick();
      line(QUEUE_FAULT, 0);
      cycle = t0 + 4;
      upset_in_cycle(cycle, sites[s], 0, bits[s]);
      settle_report(INT_LOG_PARITY, cycle, what);
      rd_check(REG_LOG_STATUS, 32'(LOG_DEPTH));
      check_overflow_read(2, what);
      drain_log();

      // one entry, a count read as above the depth on the edge of a drain
      if (sites[s] == SITE_FIFO_COUNT || sites[s] == SITE_FIFO_COUNT_B) begin
        what = $sformatf("%s bit 6 upset before a drain into a log of one entry",
                         sites[s].name());
        first = log_seen.size();
        fill_log(1);
        t0 = next_edge() + 2;
        before_edge(t0);
        line(QUEUE_FAULT, 1);
        tick();
        line(QUEUE_FAULT, 0);
        cycle = t0 + 4;
        upset_in_cycle(cycle, sites[s], 0, 6);
        settle_report(INT_LOG_PARITY, cycle, what);
        check_overflow_read(0, what);
        drain_log();
        check_eq({what, ": log entries"}, 3, log_seen.size() - first);
        expect_entry(QUEUE_FAULT, t0, SEV_INTERRUPT, 0, what);
      end
    end
    audit_log();
  endtask

  // APB slave flops inside transfers

  task apb_state_case(upset_site_e site, bit write, int cycle_offset, string what);
    longint setup;
    logic [31:0] word;
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        if (write) wr(REG_RB_WINDOW, 32'd77);
        else rd(REG_RB_WINDOW, word);
      end
      upset_in_cycle(setup + cycle_offset, site, 0, 0);
    join
    if (write) check_eq({what, ": write completion edge"}, setup + 1, last_done());
    else begin
      check_eq({what, ": read completion edge"}, setup + 2, last_done());
      check_eq({what, ": read data"}, 32'd77, word);
    end
    settle_report(INT_CFG_PARITY, setup + cycle_offset, what);
    rd_check(REG_RB_WINDOW, 32'd77);
  endtask

  task test_upset_apb_transfer();
    int first;
    longint setup;
    logic [31:0] word;
    string what;
    upset_site_e states[3];
    states = '{SITE_APB_STATE, SITE_APB_STATE_B, SITE_APB_STATE_PARITY};
    log_setup();

    // transfer state, either copy or its parity, in every cycle of a write and a read
    foreach (states[k]) begin
      apb_state_case(states[k], 1, 0, $sformatf("%s upset in cycle S of a write",
                                                states[k].name()));
      apb_state_case(states[k], 1, 1, $sformatf("%s upset in the cycle after a write",
                                                states[k].name()));
      apb_state_case(states[k], 0, 0, $sformatf("%s upset in cycle S of a read",
                                                states[k].name()));
      apb_state_case(states[k], 0, 1, $sformatf("%s upset in cycle S + 1 of a read",
                                                states[k].name()));
    end

    // pready cleared in the response cycle of a LOG_POP write, which is taken again
    what = "pready cleared in cycle S of a LOG_POP write";
    drain_log();
    fill_log(3);
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        wr(REG_LOG_POP, 0);
      end
      upset_in_cycle(setup, SITE_APB_PREADY);
    join
    log_popped += 2;
    check_eq({what, ": completion edge seen by the host"}, setup + 3, last_done());
    settle_report(INT_CFG_PARITY, setup, what);
    first = log_seen.size();
    drain_log();
    check_eq({what, ": entries left after two pops"}, 2, log_seen.size() - first);
    check_eq({what, ": third fill entry left"}, QUEUE_FAULT, log_seen[first].index);
    expect_entry(INT_BASE + INT_CFG_PARITY, setup - 2, SEV_FATAL, 0, what);

    // pready cleared in the response cycle of a read, which is taken again at S + 3
    what = "pready cleared in cycle S + 1 of an ID read";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        rd(REG_ID, word);
      end
      upset_in_cycle(setup + 1, SITE_APB_PREADY);
    join
    check_eq({what, ": completion edge seen by the host"}, setup + 5, last_done());
    check_eq({what, ": read data"}, ID_VALUE, word);
    settle_report(INT_CFG_PARITY, setup + 1, what);

    // pready set in the wait cycle of a read, and a write right behind it
    what = "pready set in cycle S of an ID read";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        rd(REG_ID, word);
        check_eq({what, ": completion edge seen by the host"}, setup + 1, last_done());
        check_eq({what, ": read data"}, 0, word);
        wr(REG_RB_WINDOW, 32'd99);
        check_eq({what, ": next write completion edge"}, setup + 4, last_done());
      end
      upset_in_cycle(setup, SITE_APB_PREADY);
    join
    rd_check(REG_RB_WINDOW, 32'd99);
    settle_report(INT_CFG_PARITY, setup, what);

    // pslverr inverted in the response cycle: the host sees the opposite, the write stands
    what = "pslverr inverted in cycle S of an RB_WINDOW write";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        host.write(REG_RB_WINDOW, 32'd55, 1);
      end
      upset_in_cycle(setup, SITE_APB_PSLVERR);
    join
    rd_check(REG_RB_WINDOW, 32'd55);
    settle_report(INT_CFG_PARITY, setup, what);

    what = "pslverr inverted in cycle S + 1 of an ID read";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        host.read(REG_ID, word, 1);
      end
      upset_in_cycle(setup + 1, SITE_APB_PSLVERR);
    join
    check_eq({what, ": read data"}, ID_VALUE, word);
    settle_report(INT_CFG_PARITY, setup + 1, what);

    // read error flag inverted in the wait cycle
    what = "read error flag inverted in cycle S of an ID read";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        host.read(REG_ID, word, 1);
      end
      upset_in_cycle(setup, SITE_APB_READ_BAD);
    join
    check_eq({what, ": read data"}, ID_VALUE, word);
    settle_report(INT_CFG_PARITY, setup, what);

    // write data inverted in cycle S is stored with no new range check
    what = "write data bit 4 inverted in cycle S of an RB_WINDOW write";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        wr(REG_RB_WINDOW, 32'd48);
      end
      upset_in_cycle(setup, SITE_APB_WRITE_DATA, 0, 4);
    join
    rd_check(REG_RB_WINDOW, 32'd32);
    settle_report(INT_CFG_PARITY, setup, what);
    what = "write data bit 5 inverted in cycle S of an RB_WINDOW write";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        wr(REG_RB_WINDOW, 32'd32);
      end
      upset_in_cycle(setup, SITE_APB_WRITE_DATA, 0, 5);
    join
    rd_check(REG_RB_WINDOW, 32'd0);
    settle_report(INT_CFG_PARITY, setup, what);
    wr(REG_RB_WINDOW, 32'd64);

    // word index inverted in cycle S moves a policy write and a policy read
    what = "word index bit 0 inverted in cycle S of a POLICY2 write";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        wr(REG_POLICY0 + 12'd8, policy_word(SEV_INTERRUPT, 0, 1, 5, 0));
      end
      upset_in_cycle(setup, SITE_APB_INDEX, 0, 0);
    join
    rd_check(REG_POLICY0 + 12'd8, 32'(jf_ref_pkg::POLICY_RESET));
    rd_check(REG_POLICY0 + 12'd12, policy_word(SEV_INTERRUPT, 0, 1, 5, 0));
    settle_report(INT_CFG_PARITY, setup, what);

    what = "word index bit 0 inverted in cycle S of a POLICY2 read";
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        rd(REG_POLICY0 + 12'd8, word);
      end
      upset_in_cycle(setup, SITE_APB_INDEX, 0, 0);
    join
    check_eq({what, ": read data"}, policy_word(SEV_INTERRUPT, 0, 1, 5, 0), word);
    settle_report(INT_CFG_PARITY, setup, what);
    set_policy(3, SEV_FATAL, 0, 0, 0, 1);
    audit_log();
  endtask

  // read selects set outside a read show the word that the sampled paddr addresses, and set or
  // cleared inside a read change the response
  task stray_select_case(read_select_e select, logic [11:0] paddr_reg, logic [31:0] expected,
                         string what);
    logic [31:0] word;
    longint cycle;
    rd(paddr_reg, word);
    cycle = next_edge() + 2;
    upset_in_cycle(cycle, SITE_READ_SELECT, select);
    @(posedge vif.clk);
    #1;
    check_eq({what, ": paddr held"}, paddr_reg, vif.paddr);
    check_eq({what, ": pready"}, 0, vif.pready);
    check_eq({what, ": prdata in the cycle after the upset"}, expected, vif.prdata);
    check_eq({what, ": prdata against the model"}, model.prdata, vif.prdata);
    settle_report(INT_CFG_PARITY, cycle, what);
  endtask

  task read_select_case(read_select_e select, logic [11:0] addr, logic [31:0] expected,
                        string what);
    logic [31:0] word;
    longint setup;
    setup = next_edge() + 2;
    fork
      begin
        before_edge(setup);
        rd(addr, word);
      end
      upset_in_cycle(setup, SITE_READ_SELECT, select);
    join
    check_eq({what, ": read data"}, expected, word);
    settle_report(INT_CFG_PARITY, setup, what);
  endtask

  task test_upset_read_select();
    logic [31:0] timeout, status0, inject0, level0, policy12;
    logic [11:0] policy12_addr;
    log_setup();
    policy12_addr = REG_POLICY0 + 12'd48;
    timeout = 32'h345;
    policy12 = policy_word(SEV_INTERRUPT, 0, 2, 9, 0);
    wr(REG_RB_TIMEOUT, timeout);
    wr(policy12_addr, policy12);
    set_policy(2, SEV_INTERRUPT, 0, 0, 0, 0);
    pulse(2, 1);
    tick(20);
    rd(REG_STATUS0, status0);
    check_eq("STATUS0 bit 2 before the upsets", 1, status0[2]);
    rd(REG_LEVEL0, level0);
    inject0 = 0;

    // outside a read, each select with the index of the last paddr
    stray_select_case(READ_MISC, REG_RB_TIMEOUT, timeout, "misc select set, paddr RB_TIMEOUT");
    stray_select_case(READ_MISC, policy12_addr, timeout,
                      "misc select set, paddr POLICY12 (offset 0x030)");
    stray_select_case(READ_STATUS, REG_STATUS0, status0, "status select set, paddr STATUS0");
    stray_select_case(READ_INJECT, REG_STATUS0, inject0, "inject select set, paddr STATUS0");
    stray_select_case(READ_LEVEL, REG_STATUS0, level0, "level select set, paddr STATUS0");
    stray_select_case(READ_POLICY, REG_RB_TIMEOUT, policy12,
                      "policy select set, paddr RB_TIMEOUT (index 12)");
    stray_select_case(READ_POLICY, policy12_addr, policy12, "policy select set, paddr POLICY12");

    // inside a read
    read_select_case(READ_POLICY, REG_RB_TIMEOUT, timeout | policy12,
                     "policy select set in an RB_TIMEOUT read");
    read_select_case(READ_MISC, policy12_addr, policy12 | timeout,
                     "misc select set in a POLICY12 read");
    read_select_case(READ_MISC, REG_ID, 32'h0, "misc select cleared in an ID read");
    read_select_case(READ_POLICY, policy12_addr, 32'h0, "policy select cleared in a POLICY12 read");
    read_select_case(READ_STATUS, REG_STATUS0, 32'h0, "status select cleared in a STATUS0 read");
    audit_log();
  endtask

  // a command flop set by an upset is no write for the key sequence
  task key_command_case(command_e command, bit armed, string what);
    logic [31:0] word;
    longint cycle;
    wr(REG_LOCK, 32'h1);
    if (armed) wr(REG_KEY, KEY_FIRST);
    command_data = 32'h0;
    cycle = next_edge() + 2;
    upset_in_cycle(cycle, SITE_COMMAND, command);
    tick(3);
    wr(REG_KEY, KEY_SECOND);
    rd(REG_LOCK, word);
    check_eq({what, ": LOCK after the second key value"}, !armed, word[0]);
    settle_report(INT_CFG_PARITY, cycle, what);
    wr(REG_KEY, KEY_FIRST);
    wr(REG_KEY, KEY_SECOND);
    rd_check(REG_LOCK, 32'h0);
  endtask

  task test_upset_key_command();
    logic [31:0] word;
    longint cycle;
    log_setup();
    fill_log(2);
    key_command_case(CMD_RELEASE, 1, "release strobe set with the key armed");
    key_command_case(CMD_RELEASE, 0, "release strobe set with the key disarmed");
    key_command_case(CMD_ALARM_ACK, 1, "alarm acknowledge strobe set with the key armed");
    key_command_case(CMD_LOG_POP, 1, "log pop strobe set with the key armed");
    log_popped++;
    key_command_case(CMD_FF_CLEAR, 1, "FF_INFO clear strobe set with the key armed");
    key_command_case(CMD_OVF_CLEAR, 0, "overflow clear strobe set with the key disarmed");

    // the unlock strobe clears the lock by itself
    wr(REG_LOCK, 32'h1);
    cycle = next_edge() + 2;
    upset_in_cycle(cycle, SITE_COMMAND, CMD_UNLOCK);
    tick(2);
    rd(REG_LOCK, word);
    check_eq("unlock strobe set: LOCK", 0, word[0]);
    settle_report(INT_CFG_PARITY, cycle, "unlock strobe set by an upset");
    drain_log();
    audit_log();
  endtask

  // FF_INFO, FF_TS_LO and FF_TS_HI around upsets of the capture's valid bit
  task first_fault_read_at(longint setup, logic [11:0] addr, output logic [31:0] word);
    before_edge(setup);
    rd(addr, word);
  endtask

  task test_upset_first_fault_ts();
    logic [31:0] word, low, high;
    longint cycle, t0;
    log_setup();
    set_policy(QUEUE_FAULT + 1, SEV_INTERRUPT, 0, 0, 0, 0);
    tick(40);
    pulse(QUEUE_FAULT, 1);
    tick(10);
    rd(REG_FF_INFO, word);
    check_eq("FF_INFO before the upsets, index", QUEUE_FAULT, word[ENTRY_INDEX_LSB+:INDEX_W]);
    rd(REG_FF_TS_LO, low);
    check_eq("FF_TS_LO before the upsets is nonzero", 1, low != 0);

    // valid cleared: all three read 0 at once, and the LOG_PARITY rise is captured next
    cycle = next_edge() + 2;
    fork
      first_fault_read_at(cycle, REG_FF_TS_LO, low);
      upset_in_cycle(cycle, SITE_FIRST_VALID);
    join
    check_eq("valid cleared: FF_TS_LO in the upset cycle", 0, low);
    rd(REG_FF_INFO, word);
    check_eq("valid cleared: FF_INFO index of the capture after it", INT_BASE + INT_LOG_PARITY,
             word[ENTRY_INDEX_LSB+:INDEX_W]);
    check_eq("valid cleared: FF_INFO severity", SEV_FATAL, word[ENTRY_SEV_LSB+:SEV_W]);
    rd(REG_FF_TS_LO, low);
    rd(REG_FF_TS_HI, high);
    check_eq("valid cleared: FF_TS_LO of the LOG_PARITY capture", cycle - 2, {high, low});
    settle_report(INT_LOG_PARITY, cycle, "first-fault valid bit cleared");

    // valid cleared in the cycle before an occurrence reaches the vector, which it captures
    wr(REG_FF_INFO, 0);
    pulse(QUEUE_FAULT + 1, 1);
    tick(10);
    t0 = next_edge() + 2;
    before_edge(t0);
    line(QUEUE_FAULT, 1);
    tick();
    line(QUEUE_FAULT, 0);
    cycle = t0 + 3;
    fork
      first_fault_read_at(cycle, REG_FF_INFO, word);
      upset_in_cycle(cycle, SITE_FIRST_VALID);
    join
    check_eq("valid cleared before V: FF_INFO in the upset cycle", 0, word);
    rd(REG_FF_INFO, word);
    check_eq("valid cleared before V: FF_INFO index", QUEUE_FAULT,
             word[ENTRY_INDEX_LSB+:INDEX_W]);
    rd(REG_FF_TS_LO, low);
    rd(REG_FF_TS_HI, high);
    check_eq("valid cleared before V: FF timestamp", t0, {high, low});
    settle_report(INT_LOG_PARITY, cycle, "first-fault valid bit cleared before an occurrence");

    // valid set on a cleared capture: fields read 0 and nothing is captured until a write
    wr(REG_FF_INFO, 0);
    cycle = next_edge() + 2;
    upset_in_cycle(cycle, SITE_FIRST_VALID);
    tick(2);
    rd_check(REG_FF_INFO, 32'h1 << ENTRY_VALID_BIT);
    rd_check(REG_FF_TS_LO, 32'h0);
    rd_check(REG_FF_TS_HI, 32'h0);
    pulse(QUEUE_FAULT, 1);
    tick(10);
    rd_check(REG_FF_INFO, 32'h1 << ENTRY_VALID_BIT);
    rd_check(REG_FF_TS_LO, 32'h0);
    settle_report(INT_LOG_PARITY, cycle, "first-fault valid bit set on a cleared capture");
    wr(REG_FF_INFO, 0);
    t0 = next_edge() + 2;
    before_edge(t0);
    line(QUEUE_FAULT + 1, 1);
    tick();
    line(QUEUE_FAULT + 1, 0);
    tick(10);
    rd(REG_FF_INFO, word);
    check_eq("capture after the clear: FF_INFO index", QUEUE_FAULT + 1,
             word[ENTRY_INDEX_LSB+:INDEX_W]);
    rd(REG_FF_TS_LO, low);
    check_eq("capture after the clear: FF_TS_LO", t0, low);
    drain_log();
    audit_log();
  endtask
