`ifndef JF_DUT
  `define JF_DUT $root.jf_tb_top.dut
`endif

  localparam int SYNC_DURATIONS[3] = '{1, 2, 5};

  // acknowledge bits of the synchronizer vector
  function int ack_bit_rst();
    return NUM_PAIRS;
  endfunction

  function int ack_bit_err();
    return NUM_PAIRS + 1;
  endfunction

  function string sync_flop_name(jf_ref_pkg::sync_flop_e flop);
    case (flop)
      jf_ref_pkg::SYNC_LINE_A1: return "u_input.u_sync_a.stage1_q";
      jf_ref_pkg::SYNC_LINE_A2: return "u_input.u_sync_a.stage2_q";
      jf_ref_pkg::SYNC_LINE_B1: return "u_input.u_sync_b.stage1_q";
      jf_ref_pkg::SYNC_LINE_B2: return "u_input.u_sync_b.stage2_q";
      jf_ref_pkg::SYNC_ACK_A1: return "u_ack_sync.u_chain_a.stage1_q";
      jf_ref_pkg::SYNC_ACK_A2: return "u_ack_sync.u_chain_a.stage2_q";
      jf_ref_pkg::SYNC_ACK_B1: return "u_ack_sync.u_chain_b.stage1_q";
      jf_ref_pkg::SYNC_ACK_B2: return "u_ack_sync.u_chain_b.stage2_q";
      jf_ref_pkg::SYNC_ACK_HELD_A: return "u_ack_sync.held_a_q";
      jf_ref_pkg::SYNC_ACK_HELD_B: return "u_ack_sync.held_b_q";
      jf_ref_pkg::SYNC_RST_A1: return "u_reset_sync.u_chain_a.stage1_q";
      jf_ref_pkg::SYNC_RST_A2: return "u_reset_sync.u_chain_a.stage2_q";
      jf_ref_pkg::SYNC_RST_B1: return "u_reset_sync.u_chain_b.stage1_q";
      jf_ref_pkg::SYNC_RST_B2: return "u_reset_sync.u_chain_b.stage2_q";
      jf_ref_pkg::SYNC_LINE_LAST_A: return "u_input.last_a_q";
      default: return "u_ack_sync.last_a_q";
    endcase
  endfunction

  function bit sync_first_stage(jf_ref_pkg::sync_flop_e flop);
    return flop == jf_ref_pkg::SYNC_LINE_A1 || flop == jf_ref_pkg::SYNC_LINE_B1 ||
        flop == jf_ref_pkg::SYNC_ACK_A1 || flop == jf_ref_pkg::SYNC_ACK_B1 ||
        flop == jf_ref_pkg::SYNC_RST_A1 || flop == jf_ref_pkg::SYNC_RST_B1;
  endfunction

  function bit sync_held_copy(jf_ref_pkg::sync_flop_e flop);
    return flop == jf_ref_pkg::SYNC_ACK_HELD_A || flop == jf_ref_pkg::SYNC_ACK_HELD_B;
  endfunction

  // Edge on which a flop forced from cycle start sets its detector, worked out apart from the
  // model. Chains must differ on two consecutive cycles, and the second stage sees a forced
  // first stage one cycle later. Held copies count on any cycle.
  function longint sync_detect_edge(jf_ref_pkg::sync_flop_e flop, longint start, int cycles);
    if (sync_held_copy(flop)) return start + 1;
    if (cycles < 2) return -1;
    return start + (sync_first_stage(flop) ? 3 : 2);
  endfunction

  task sync_deposit(jf_ref_pkg::sync_flop_e flop, int index, bit value);
    case (flop)
      jf_ref_pkg::SYNC_LINE_A1: `JF_DUT.u_input.u_sync_a.stage1_q[index] <= value;
      jf_ref_pkg::SYNC_LINE_A2: `JF_DUT.u_input.u_sync_a.stage2_q[index] <= value;
      jf_ref_pkg::SYNC_LINE_B1: `JF_DUT.u_input.u_sync_b.stage1_q[index] <= value;
      jf_ref_pkg::SYNC_LINE_B2: `JF_DUT.u_input.u_sync_b.stage2_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_A1: `JF_DUT.u_ack_sync.u_chain_a.stage1_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_A2: `JF_DUT.u_ack_sync.u_chain_a.stage2_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_B1: `JF_DUT.u_ack_sync.u_chain_b.stage1_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_B2: `JF_DUT.u_ack_sync.u_chain_b.stage2_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_HELD_A: `JF_DUT.u_ack_sync.held_a_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_HELD_B: `JF_DUT.u_ack_sync.held_b_q[index] <= value;
      jf_ref_pkg::SYNC_RST_A1: `JF_DUT.u_reset_sync.u_chain_a.stage1_q <= value;
      jf_ref_pkg::SYNC_RST_A2: `JF_DUT.u_reset_sync.u_chain_a.stage2_q <= value;
      jf_ref_pkg::SYNC_RST_B1: `JF_DUT.u_reset_sync.u_chain_b.stage1_q <= value;
      jf_ref_pkg::SYNC_RST_B2: `JF_DUT.u_reset_sync.u_chain_b.stage2_q <= value;
      jf_ref_pkg::SYNC_LINE_LAST_A: `JF_DUT.u_input.last_a_q[index] <= value;
      jf_ref_pkg::SYNC_ACK_LAST_A: `JF_DUT.u_ack_sync.last_a_q[index] <= value;
      default: tb_error("testbench: no such synchronizer flop");
    endcase
  endtask

  // A force statement from a class on a flop that the design writes with nonblocking
  // assignments does not build in this simulator, so the value is deposited again between
  // every two edges. Every edge samples it, as under a force. Returns in the last forced cycle.
  task sync_force(jf_ref_pkg::sync_flop_e flop, int index, bit value, int cycles);
    if (vif.clk) @(negedge vif.clk);
    model.force_sync(flop, index, value, cycles);
    sync_deposit(flop, index, value);
    for (int c = 1; c < cycles; c++) begin
      tick();
      sync_deposit(flop, index, value);
    end
  endtask

  task check_intfault(int expected_bit, string what);
    logic [31:0] word;
    rd(REG_INTFAULT, word);
    check_eq($sformatf("%s: INTFAULT", what), expected_bit >= 0 ? 32'h1 << expected_bit : 0, word);
  endtask

  task clear_intfault();
    wr(REG_INTFAULT, (32'h1 << jf_ref_pkg::NUM_INTERNAL) - 1);
  endtask

  // the log since entry first holds the detector entry alone, or nothing
  task check_sync_log(int first, int detector, longint detect_edge, string what);
    drain_log();
    if (detector < 0) begin
      check_eq($sformatf("%s: log entries", what), 0, log_seen.size() - first);
      return;
    end
    check_eq($sformatf("%s: log entries", what), 1, log_seen.size() - first);
    expect_entry(INT_BASE + detector, detect_edge - 3, SEV_FATAL, 0, what);
  endtask

  task release_if_asserted(string what);
    if (!vif.err_out_n) begin
      tick(pmic_cfg.ack_delay + 8);
      release_pin(what);
    end
  endtask

  // fault lines

  task sync_line_case(int fault, jf_ref_pkg::sync_flop_e flop, bit high, int cycles, bit [1:0] sev,
                      int filter);
    string what;
    longint start, detect_edge;
    int unsigned falls, requests;
    int first;
    logic [31:0] word;
    what = $sformatf(
        "fault %0d %s line, %s forced to %0d for %0d cycles, severity %0d, filter %0d",
        fault,
        high ? string'("high") : string'("low"),
        sync_flop_name(
            flop
        ),
        !high,
        cycles,
        sev,
        filter
    );
    if (vif.clk) @(negedge vif.clk);
    start = edge_num;
    detect_edge = sev == SEV_IGNORE ? -1 : sync_detect_edge(flop, start, cycles);
    falls = pin_falls;
    requests = pair_requests[NUM_PAIRS-1];
    first = log_seen.size();
    sync_force(flop, fault, !high, cycles);
    tick(10);

    if (detect_edge >= 0) begin
      check_eq({what, ": pin falls"}, falls + 1, pin_falls);
      check_eq({what, ": pin fall edge"}, detect_edge + 3, pin_fall_edge);
    end else begin
      check_eq({what, ": pin falls"}, falls, pin_falls);
    end
    check_intfault(detect_edge >= 0 ? INT_FAULT_SYNC : -1, what);
    rd(REG_LEVEL0 + 12'(4 * (fault / 32)), word);
    check_eq({what, ": filtered level"}, high, word[fault%32]);
    rd(REG_STATUS0 + 12'(4 * (fault / 32)), word);
    check_eq({what, ": status"}, 0, word[fault%32]);
    check_eq({what, ": irq_o from INTERRUPT or RB_DONE"}, 0, vif.irq);
    check_eq({what, ": rb_req_o"}, 0, vif.rb_req);
    check_eq({what, ": rollback requests"}, requests, pair_requests[NUM_PAIRS-1]);
    check_sync_log(first, detect_edge >= 0 ? INT_FAULT_SYNC : -1, detect_edge, what);

    // the monitor acknowledged the fall while the checks ran
    if (detect_edge >= 0) begin
      clear_intfault();
      release_pin({what, ", release"});
    end
  endtask

  // the line level the upsets run against, with its own occurrence handled and cleared
  task sync_line_settle(int fault, bit high, bit [1:0] sev, int filter);
    line(fault, high);
    tick(filter + 12);
    if (high && sev == SEV_RECOVERABLE) wait_pair_done(NUM_PAIRS - 1, 400, "rollback of the line");
    release_if_asserted("release after the line moved");
    wr(REG_STATUS0 + 12'(4 * (fault / 32)), 32'h1 << (fault % 32));
    clear_events();
    drain_log();
  endtask

  // every chain flop of the first and last line against a line held low, or held high
  task test_sync_line_upset(bit high);
    int lines  [2];
    int filters[2];
    int upsets;
    lines   = '{0, NUM_FAULTS - 1};
    filters = '{0, 15};
    upsets  = 0;
    bring_up();
    host_gaps(0, 0);
    wr(REG_RB_WINDOW, 32);
    wr(REG_EVENT_EN, (32'h1 << EV_INTERRUPT) | (32'h1 << EV_RB_DONE));

    foreach (lines[l]) begin
      foreach (filters[f]) begin
        for (int sev = SEV_IGNORE; sev <= SEV_FATAL; sev++) begin
          set_policy(lines[l], 2'(sev), NUM_PAIRS - 1, 0, filters[f], 0);
          sync_line_settle(lines[l], high, 2'(sev), filters[f]);
          for (int flop = jf_ref_pkg::SYNC_LINE_A1; flop <= jf_ref_pkg::SYNC_LINE_B2; flop++) begin
            foreach (SYNC_DURATIONS[d]) begin
              sync_line_case(lines[l], jf_ref_pkg::sync_flop_e'(flop), high, SYNC_DURATIONS[d],
                             2'(sev), filters[f]);
              upsets++;
            end
          end
          if (high) sync_line_settle(lines[l], 0, 2'(sev), filters[f]);
        end
      end
    end
    measure($sformatf(
            "%0d fault-line synchronizer upsets on faults 0 and %0d, line %s",
            upsets,
            NUM_FAULTS - 1,
            high ? string'("high") : string'("low")
            ));

    // a disagreement on an ignored line that lasts past its unmasking is detected
    if (!high) foreach (lines[l]) sync_unmask_case(lines[l]);

    // a one-cycle disagreement repeats the last sample, which delays a run only at its start
    if (!high) begin
      foreach (lines[l]) begin
        foreach (filters[f]) begin
          sync_restart_case(lines[l], jf_ref_pkg::SYNC_LINE_B2, filters[f], 0);
          sync_restart_case(lines[l], jf_ref_pkg::SYNC_LINE_A1, filters[f], filters[f]);
        end
        sync_restart_case(lines[l], jf_ref_pkg::SYNC_LINE_B1, 15, 7);
      end
    end
    audit_log(-1, 64);
  endtask

  // The line rises on edge first, and the chain is forced low for one cycle offset cycles into
  // the run that both chains read from cycle first + 1. The filter takes its last sample again
  // in that cycle, which is the old level at offset 0 and the new one later in the run.
  task sync_restart_case(int fault, jf_ref_pkg::sync_flop_e flop, int filter, int offset);
    string what;
    longint first, differs;
    int unsigned falls;
    int entries;
    what = $sformatf(
        "fault %0d rising with filter %0d, %s forced low %0d cycles into the run",
        fault,
        filter,
        sync_flop_name(
            flop
        ),
        offset
    );
    set_policy(fault, SEV_FATAL, 0, 0, filter, 0);
    tick(4);
    falls   = pin_falls;
    entries = log_seen.size();
    first   = next_edge() + 2;
    before_edge(first);
    line(fault, 1);
    differs = first + 1 + offset;
    before_edge(differs + (sync_first_stage(flop) ? 0 : 1));
    sync_force(flop, fault, 0, 1);
    wait_pin(0, filter + 12, what);
    check_eq({what, ": pin fall edge"}, first + filter + 6 + (offset == 0), pin_fall_edge);
    check_eq({what, ": pin falls"}, falls + 1, pin_falls);
    tick(10);
    line(fault, 0);
    tick(filter + 8);
    check_intfault(-1, what);
    drain_log();
    check_eq({what, ": log entries"}, 1, log_seen.size() - entries);
    expect_entry(fault, first + filter + (offset == 0), SEV_FATAL, 0, what);
    release_pin({what, ", release"});
  endtask

  // forced from cycle start for 5 cycles, unmasked by a policy write at start + 2
  task sync_unmask_case(int fault);
    string what;
    longint start, unmask;
    int unsigned falls;
    int first;
    what = $sformatf("fault %0d ignored, chain B second stage forced across its unmasking", fault);
    set_policy(fault, SEV_IGNORE, 0, 0, 0, 0);
    tick(4);
    falls  = pin_falls;
    first  = log_seen.size();
    start  = edge_num;
    unmask = start + 2;
    fork
      sync_force(jf_ref_pkg::SYNC_LINE_B2, fault, 1, 5);
      write_at(unmask, REG_POLICY0 + 12'(4 * fault), policy_word(SEV_INTERRUPT, 0, 0, 0, 0));
    join
    tick(12);
    check_eq({what, ": pin falls"}, falls + 1, pin_falls);
    check_eq({what, ": pin fall edge"}, unmask + 4, pin_fall_edge);
    check_intfault(INT_FAULT_SYNC, what);
    check_sync_log(first, INT_FAULT_SYNC, unmask + 1, what);
    clear_intfault();
    clear_events();
    release_if_asserted({what, ", release"});
  endtask

  // acknowledges

  // pin asserted, monitor silent, release requested before every upset
  // Pin asserted and release requested before every upset. An acknowledge held high since
  // before the fall is forced low, so a rise after the force would read as a new acknowledge.
  task err_ack_upset_round(bit ack_high, inout int upsets);
    longint start, detect_edge, rise_edge;
    int unsigned rises;
    int first;
    string what;
    logic [31:0] word;
    pmic_cfg.ack_level = ack_high;
    tick(4);
    pulse(1, 1);
    wait_pin(0, 12, "fatal before the upsets");
    tick(8);
    rises = pin_rises;

    for (int flop = jf_ref_pkg::SYNC_ACK_A1; flop <= jf_ref_pkg::SYNC_ACK_HELD_B; flop++) begin
      foreach (SYNC_DURATIONS[d]) begin
        what = $sformatf(
            "err_ack_i %s, %s[%0d] forced to %0d for %0d cycles",
            ack_high ? string'("high") : string'("low"),
            sync_flop_name(
                jf_ref_pkg::sync_flop_e'(flop)
            ),
            ack_bit_err(),
            !ack_high,
            SYNC_DURATIONS[d]
        );
        wr(REG_ERR_RELEASE, 0);
        rd(REG_STATE, word);
        check_eq({what, ": release pending before the upset"}, 1, word[STATE_RELEASE_BIT]);
        drain_log();
        first = log_seen.size();
        if (vif.clk) @(negedge vif.clk);
        start = edge_num;
        detect_edge = sync_detect_edge(jf_ref_pkg::sync_flop_e'(flop), start, SYNC_DURATIONS[d]);
        sync_force(jf_ref_pkg::sync_flop_e'(flop), ack_bit_err(), !ack_high, SYNC_DURATIONS[d]);
        tick(12);
        check_eq({what, ": pin rises"}, rises, pin_rises);
        check_eq({what, ": pin"}, 0, vif.err_out_n);
        rd(REG_STATE, word);
        check_eq({what, ": STATE.ASSERTED"}, 1, word[STATE_ASSERTED_BIT]);
        check_eq({what, ": STATE.ACK_SEEN"}, 0, word[STATE_ACK_SEEN_BIT]);
        // the internal fault sets the fatal state, which cancels the request
        check_eq({what, ": release still pending"}, detect_edge < 0, word[STATE_RELEASE_BIT]);
        check_intfault(detect_edge >= 0 ? INT_ACK_SYNC : -1, what);
        check_sync_log(first, detect_edge >= 0 ? INT_ACK_SYNC : -1, detect_edge, what);
        clear_intfault();
        upsets++;
      end
    end

    // a real acknowledge rise still releases the pin
    if (ack_high) begin
      pmic_cfg.ack_level = 0;
      tick(4);
    end
    wr(REG_ERR_RELEASE, 0);
    rise_edge = next_edge() + 2;
    before_edge(rise_edge);
    pmic_cfg.ack_level = 1;
    wait_pin(1, 20, "release after the upsets");
    check_eq("release edge after the upsets", rise_edge + 5, pin_rise_edge);
    check_eq("pin rises", rises + 1, pin_rises);
  endtask

  task test_sync_err_ack_upset();
    int upsets;
    upsets = 0;
    bring_up();
    host_gaps(0, 0);
    pmic_cfg.ack_manual = 1;
    err_ack_upset_round(0, upsets);
    err_ack_upset_round(1, upsets);
    pmic_cfg.ack_level  = 0;
    pmic_cfg.ack_manual = 0;
    measure($sformatf(
            "%0d err_ack_i synchronizer upsets with the acknowledge low or held high, no release",
            upsets
            ));
    audit_log(-1, 64);
  endtask

  // the reset handshake held in REQ, then in DROP, while each flop is forced
  task test_sync_rst_ack_upset();
    longint start, detect_edge, changed, rise, fall;
    int first;
    int upsets;
    int unsigned handshakes, requests;
    string what;
    logic [31:0] word;
    upsets = 0;
    bring_up();
    host_gaps(0, 0);
    wr(REG_CTRL, 32'h2);
    wr(REG_RST_TIMEOUT, 32'hFF_FFFF);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    handshakes = rstc_handshakes;
    requests = rstc_requests;
    rstc_cfg.never_answer = 1;
    pulse(1, 1);
    wait_rst_req(1, 12, "reset request", rise);

    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) begin
        rstc_cfg.never_answer = 0;
        rstc_cfg.hold_high = 1;
        wait_rst_req(0, 30, "reset request drop", fall);
        tick(4);
      end
      changed = phase == 0 ? rst_req_fall_edge : rst_req_rise_edge;
      for (int flop = jf_ref_pkg::SYNC_ACK_A1; flop <= jf_ref_pkg::SYNC_ACK_HELD_B; flop++) begin
        foreach (SYNC_DURATIONS[d]) begin
          what = $sformatf(
              "reset handshake in %s, %s[%0d] forced to %0d for %0d cycles",
              phase == 0 ? string'("REQ") : string'("DROP"),
              sync_flop_name(
                  jf_ref_pkg::sync_flop_e'(flop)
              ),
              ack_bit_rst(),
              phase == 0,
              SYNC_DURATIONS[d]
          );
          drain_log();
          first = log_seen.size();
          if (vif.clk) @(negedge vif.clk);
          start = edge_num;
          detect_edge = sync_detect_edge(jf_ref_pkg::sync_flop_e'(flop), start, SYNC_DURATIONS[d]);
          sync_force(jf_ref_pkg::sync_flop_e'(flop), ack_bit_rst(), phase == 0, SYNC_DURATIONS[d]);
          tick(12);
          check_eq({what, ": rst_req_o"}, phase == 0, vif.rst_req);
          check_eq({what, ": request edges"}, changed,
                   phase == 0 ? rst_req_fall_edge : rst_req_rise_edge);
          rd(REG_STATE, word);
          check_eq({what, ": STATE.RST"}, phase == 0 ? RST_REQ : RST_DROP,
                   word[STATE_RST_LSB+:RST_STATE_W]);
          rd(REG_EVENTS, word);
          check_eq({what, ": RST_DONE event"}, 0, word[EV_RST_DONE]);
          check_eq({what, ": RST_TIMEOUT event"}, 0, word[EV_RST_TIMEOUT]);
          check_intfault(detect_edge >= 0 ? INT_ACK_SYNC : -1, what);
          check_sync_log(first, detect_edge >= 0 ? INT_ACK_SYNC : -1, detect_edge, what);
          clear_intfault();
          upsets++;
        end
      end
    end

    // the controller drops its acknowledge and the handshake completes once
    rstc_cfg.hold_high = 0;
    tick(20);
    rd(REG_STATE, word);
    check_eq("STATE.RST after the acknowledge fell", RST_DONE, word[STATE_RST_LSB+:RST_STATE_W]);
    rd(REG_EVENTS, word);
    check_eq("RST_DONE event after the acknowledge fell", 1, word[EV_RST_DONE]);
    check_eq("reset handshakes", handshakes + 1, rstc_handshakes);
    check_eq("reset requests", requests + 1, rstc_requests);
    clear_events();
    release_pin("release after the reset handshake");
    measure($sformatf("%0d rst_ack_i synchronizer upsets in REQ and DROP, no handshake step", upsets
            ));
    audit_log(-1, 64);
  endtask

  // each pair held in RB_REQ, then in RB_DROP, while each flop of its bit is forced
  task test_sync_rb_ack_upset();
    longint start, detect_edge, changed, rise, fall;
    int pairs  [$];
    int first;
    int upsets;
    int unsigned requests, completions;
    string what;
    logic [31:0] word;
    upsets = 0;
    pairs.push_back(0);
    if (NUM_PAIRS > 1) pairs.push_back(NUM_PAIRS - 1);
    bring_up();
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 32, 32'hFF_FFFF);

    foreach (pairs[n]) begin
      int p;
      p = pairs[n];
      requests = pair_requests[p];
      completions = pair_completions[p];
      pair_cfg[p].never_ack = 1;
      pair_trigger[p]++;
      wait_rb_req(p, 1, 20, "rollback request", rise);

      for (int phase = 0; phase < 2; phase++) begin
        if (phase == 1) begin
          pair_cfg[p].never_ack = 0;
          pair_cfg[p].hold_ack  = 1;
          wait_rb_req(p, 0, 30, "rollback request drop", fall);
          tick(4);
        end
        changed = phase == 0 ? rb_req_fall_edge[p] : rb_req_rise_edge[p];
        for (int flop = jf_ref_pkg::SYNC_ACK_A1; flop <= jf_ref_pkg::SYNC_ACK_HELD_B; flop++) begin
          foreach (SYNC_DURATIONS[d]) begin
            what = $sformatf(
                "pair %0d in %s, %s[%0d] forced to %0d for %0d cycles",
                p,
                phase == 0 ? string'("RB_REQ") : string'("RB_DROP"),
                sync_flop_name(
                    jf_ref_pkg::sync_flop_e'(flop)
                ),
                p,
                phase == 0,
                SYNC_DURATIONS[d]
            );
            drain_log();
            first = log_seen.size();
            if (vif.clk) @(negedge vif.clk);
            start = edge_num;
            detect_edge =
                sync_detect_edge(jf_ref_pkg::sync_flop_e'(flop), start, SYNC_DURATIONS[d]);
            sync_force(jf_ref_pkg::sync_flop_e'(flop), p, phase == 0, SYNC_DURATIONS[d]);
            tick(12);
            check_eq({what, ": rb_req_o"}, phase == 0, vif.rb_req[p]);
            check_eq({what, ": request edges"}, changed,
                     phase == 0 ? rb_req_fall_edge[p] : rb_req_rise_edge[p]);
            rd(REG_PAIR_STATE, word);
            check_eq({what, ": PAIR_STATE"}, phase == 0 ? PAIR_RB_REQ : PAIR_RB_DROP, pair_state_of(
                     word, p));
            rd(REG_EVENTS, word);
            check_eq({what, ": RB_DONE event"}, 0, word[EV_RB_DONE]);
            check_intfault(detect_edge >= 0 ? INT_ACK_SYNC : -1, what);
            check_sync_log(first, detect_edge >= 0 ? INT_ACK_SYNC : -1, detect_edge, what);
            clear_intfault();
            upsets++;
          end
        end
      end

      // the pair drops its acknowledge and the episode ends once
      pair_cfg[p].hold_ack = 0;
      wait_pair_done(p, 400, "rollback after the upsets");
      check_eq($sformatf("pair %0d rollback requests", p), requests + 1, pair_requests[p]);
      check_eq($sformatf("pair %0d completions", p), completions + 1, pair_completions[p]);
      rd(REG_EVENTS, word);
      check_eq($sformatf("pair %0d RB_DONE event", p), 1, word[EV_RB_DONE]);
      clear_events();
    end
    release_pin("release after the rollback upsets");
    measure($sformatf(
            "%0d rb_ack_i synchronizer upsets on pairs%s in RB_REQ and RB_DROP",
            upsets,
            NUM_PAIRS > 1 ? $sformatf(
                " 0 and %0d", NUM_PAIRS - 1
            ) : " 0"
            ));
    audit_log(-1, 64);
  endtask

  // edge skew between the chains

  typedef enum int {
    SKEW_NONE,
    SKEW_LAG_A,
    SKEW_LAG_B,
    SKEW_LEAD_A
  } skew_e;

  function string skew_name(skew_e skew);
    case (skew)
      SKEW_NONE: return "no skew";
      SKEW_LAG_A: return "chain A one cycle late";
      SKEW_LAG_B: return "chain B one cycle late";
      default: return "chain A one cycle early";
    endcase
  endfunction

  // A late chain holds the old value in the cycle its first flop takes the new one, and an
  // early chain takes the new value one cycle before. Called in the cycle before edge first,
  // which is the first edge to sample the new port value.
  task skew_first_stage(skew_e skew, bit line_flop, int index, bit value, longint first);
    jf_ref_pkg::sync_flop_e flop_a, flop_b;
    flop_a = line_flop ? jf_ref_pkg::SYNC_LINE_A1 : jf_ref_pkg::SYNC_ACK_A1;
    flop_b = line_flop ? jf_ref_pkg::SYNC_LINE_B1 : jf_ref_pkg::SYNC_ACK_B1;
    case (skew)
      SKEW_LEAD_A: sync_force(flop_a, index, value, 1);
      SKEW_LAG_A: begin
        before_edge(first + 1);
        sync_force(flop_a, index, !value, 1);
      end
      SKEW_LAG_B: begin
        before_edge(first + 1);
        sync_force(flop_b, index, !value, 1);
      end
      default: ;
    endcase
  endtask

  function int skew_delay(skew_e skew);
    return (skew == SKEW_LAG_A || skew == SKEW_LAG_B) ? 1 : 0;
  endfunction

  function bit ack_port(int index);
    if (index < NUM_PAIRS) return vif.rb_ack[index];
    if (index == ack_bit_rst()) return vif.rst_ack;
    return vif.err_ack;
  endfunction

  // The models drive their acknowledges at falling edges, so each is read one step later.
  // Returns in the cycle of the change, with first set to the edge that samples it.
  task wait_ack_change(int index, bit value, int max_cycles, string what, output longint first);
    first = -1;
    for (int n = 0; n < max_cycles; n++) begin
      @(negedge vif.clk);
      #1;
      if (ack_port(index) == value) begin
        first = edge_num + 1;
        return;
      end
    end
    tb_error($sformatf("%s: acknowledge not %0d after %0d cycles", what, value, max_cycles));
  endtask

  // first edge after which irq_o is high
  task wait_irq(int max_cycles, string what, output longint at);
    at = -1;
    for (int n = 0; n < max_cycles; n++) begin
      if (vif.irq) begin
        at = edge_num;
        return;
      end
      tick();
    end
    tb_error($sformatf("%s: irq_o not high after %0d cycles", what, max_cycles));
  endtask

  task skew_line_case(int fault, int filter, skew_e skew);
    string what;
    longint first;
    int unsigned falls;
    int entries;
    what = $sformatf("fault %0d rising with filter %0d, %s", fault, filter, skew_name(skew));
    set_policy(fault, SEV_FATAL, 0, 0, filter, 0);
    tick(4);
    falls   = pin_falls;
    entries = log_seen.size();
    first   = next_edge() + 2;
    before_edge(first);
    line(fault, 1);
    skew_first_stage(skew, 1, fault, 1, first);
    wait_pin(0, filter + 12, what);
    check_eq({what, ": pin fall edge"}, first + 6 + filter + skew_delay(skew), pin_fall_edge);
    check_eq({what, ": pin falls"}, falls + 1, pin_falls);
    tick(20);
    line(fault, 0);
    tick(filter + 8);
    check_intfault(-1, what);
    drain_log();
    check_eq({what, ": log entries"}, 1, log_seen.size() - entries);
    expect_entry(fault, first + filter + skew_delay(skew), SEV_FATAL, 0, what);
    release_if_asserted({what, ", release"});
  endtask

  task skew_err_ack_case(skew_e skew);
    string what;
    longint first;
    int unsigned rises;
    what = $sformatf("err_ack_i rising, %s", skew_name(skew));
    pulse(1, 1);
    wait_pin(0, 12, {what, ": fatal"});
    wr(REG_ERR_RELEASE, 0);
    rises = pin_rises;
    first = next_edge() + 2;
    before_edge(first);
    pmic_cfg.ack_level = 1;
    skew_first_stage(skew, 0, ack_bit_err(), 1, first);
    wait_pin(1, 20, what);
    check_eq({what, ": release edge"}, first + 5 + skew_delay(skew), pin_rise_edge);
    check_eq({what, ": pin rises"}, rises + 1, pin_rises);
    check_intfault(-1, what);
    pmic_cfg.ack_level = 0;
    tick(6);
  endtask

  // the rise moves REQ to DROP, the fall completes the handshake
  task skew_rst_ack_case(skew_e skew, bit on_fall);
    string what;
    longint first, fall, irq_edge;
    int unsigned handshakes;
    what = $sformatf("rst_ack_i %s, %s", on_fall ? string'("falling") : string'("rising"),
                     skew_name(skew));
    handshakes = rstc_handshakes;
    clear_events();
    pulse(1, 1);
    wait_ack_change(ack_bit_rst(), 1, 20, what, first);
    if (!on_fall) skew_first_stage(skew, 0, ack_bit_rst(), 1, first);
    wait_rst_req(0, 12, what, fall);
    check_eq({what, ": request fall edge"}, first + 3 + (on_fall ? 0 : skew_delay(skew)), fall);
    wait_ack_change(ack_bit_rst(), 0, 20, what, first);
    if (on_fall) skew_first_stage(skew, 0, ack_bit_rst(), 0, first);
    wait_irq(12, what, irq_edge);
    check_eq({what, ": RST_DONE interrupt edge"}, first + 5 + (on_fall ? skew_delay(skew) : 0),
             irq_edge);
    tick(4);
    check_eq({what, ": reset handshakes"}, handshakes + 1, rstc_handshakes);
    check_intfault(-1, what);
    clear_events();
    release_if_asserted({what, ", release"});
  endtask

  // the rise moves RB_REQ to RB_DROP, the fall completes the handshake
  task skew_rb_ack_case(int p, skew_e skew, bit on_fall, int window);
    string what;
    longint first, fall, irq_edge;
    int unsigned requests, completions;
    what = $sformatf("rb_ack_i[%0d] %s, %s", p, on_fall ? string'("falling") : string'("rising"),
                     skew_name(skew));
    requests = pair_requests[p];
    completions = pair_completions[p];
    clear_events();
    pair_trigger[p]++;
    wait_ack_change(p, 1, 20, what, first);
    if (!on_fall) skew_first_stage(skew, 0, p, 1, first);
    wait_rb_req(p, 0, 12, what, fall);
    check_eq({what, ": request fall edge"}, first + 3 + (on_fall ? 0 : skew_delay(skew)), fall);
    wait_ack_change(p, 0, 20, what, first);
    if (on_fall) skew_first_stage(skew, 0, p, 0, first);
    wait_irq(window + 12, what, irq_edge);
    check_eq({what, ": RB_DONE interrupt edge"}, first + 5 + window + (on_fall ? skew_delay(skew
             ) : 0), irq_edge);
    tick(4);
    check_eq({what, ": rollback requests"}, requests + 1, pair_requests[p]);
    check_eq({what, ": completions"}, completions + 1, pair_completions[p]);
    check_intfault(-1, what);
    clear_events();
  endtask

  task test_sync_edge_skew();
    int window;
    window = 32;
    bring_up();
    host_gaps(0, 0);

    for (int skew = SKEW_NONE; skew <= SKEW_LEAD_A; skew++) begin
      skew_line_case(0, 0, skew_e'(skew));
      skew_line_case(NUM_FAULTS - 1, 15, skew_e'(skew));
    end

    pmic_cfg.ack_manual = 1;
    pmic_cfg.ack_level  = 0;
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    for (int skew = SKEW_NONE; skew <= SKEW_LEAD_A; skew++) skew_err_ack_case(skew_e'(skew));
    pmic_cfg.ack_manual = 0;

    wr(REG_CTRL, 32'h2);
    wr(REG_EVENT_EN, 32'h1 << EV_RST_DONE);
    for (int skew = SKEW_NONE; skew <= SKEW_LEAD_A; skew++) begin
      skew_rst_ack_case(skew_e'(skew), 0);
      skew_rst_ack_case(skew_e'(skew), 1);
    end
    wr(REG_CTRL, 32'h0);

    pair_setup(3, NUM_PAIRS - 1, window, 1000);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    for (int skew = SKEW_NONE; skew <= SKEW_LEAD_A; skew++) begin
      skew_rb_ack_case(0, skew_e'(skew), 0, window);
      skew_rb_ack_case(0, skew_e'(skew), 1, window);
      if (NUM_PAIRS > 1) begin
        skew_rb_ack_case(NUM_PAIRS - 1, skew_e'(skew), 0, window);
        skew_rb_ack_case(NUM_PAIRS - 1, skew_e'(skew), 1, window);
      end
    end
    audit_log(-1, 64);
  endtask

  // pulses about one period wide, seen one edge later by one chain

  // drives a fault line or an acknowledge, with the acknowledge's own model left silent
  function void drive_port(bit line_flop, int index, bit value);
    if (line_flop) line(index, value);
    else if (index == ack_bit_err()) pmic_cfg.ack_level = value;
    else if (index == ack_bit_rst()) $root.jf_tb_top.rstc.ack = value;
    else if (index == 0) $root.jf_tb_top.g_pair[0].g_model.pair.ack = value;
    else tb_error($sformatf("testbench: acknowledge bit %0d is not driven by the tests", index));
  endfunction

  // The port is high for width cycles from edge first. A late chain's first flop reads in each
  // cycle from first to first + width what the other chain's first flop read one cycle before.
  // An upset of last_a_q in cycle first + upset_offset is forced to upset_value when the offset
  // is not negative.
  task lag_pulse(bit line_flop, int index, skew_e skew, int width, output longint first,
                 input int upset_offset = -1, input bit upset_value = 0);
    jf_ref_pkg::sync_flop_e late;
    longint last;
    if (line_flop) late = skew == SKEW_LAG_A ? jf_ref_pkg::SYNC_LINE_A1 : jf_ref_pkg::SYNC_LINE_B1;
    else late = skew == SKEW_LAG_A ? jf_ref_pkg::SYNC_ACK_A1 : jf_ref_pkg::SYNC_ACK_B1;
    first = next_edge() + 2;
    last  = first + (upset_offset > width ? upset_offset : width);
    before_edge(first);
    drive_port(line_flop, index, 1);
    for (longint c = first; c <= last; c++) begin
      before_edge(c + 1);
      if (c == first + width - 1) drive_port(line_flop, index, 0);
      if (skew_delay(skew) != 0 && c <= first + width) sync_force(late, index, c > first, 1);
      if (upset_offset >= 0 && c == first + upset_offset) begin
        // The input checker takes chain A's previous sample from the chain, not from last_a_q.
        // It judges the upset cycle two edges later, so it is off until that edge has passed.
        $assertkill;
        sync_force(line_flop ? jf_ref_pkg::SYNC_LINE_LAST_A : jf_ref_pkg::SYNC_ACK_LAST_A, index,
                   upset_value, 1);
        tick(2);
        $asserton;
      end
    end
  endtask

  function string severity_name(bit [1:0] sev);
    case (sev)
      SEV_IGNORE: return "ignored";
      SEV_INTERRUPT: return "interrupt";
      SEV_RECOVERABLE: return "recoverable";
      default: return "fatal";
    endcase
  endfunction

  // One pulse is one occurrence, stamped one edge later when a chain is late. Pulse capture.
  task lag_line_case(int fault, bit [1:0] sev, int p, int filter, int width, skew_e skew);
    string what;
    longint first, stamp, rise;
    int unsigned falls, requests;
    int entries;
    logic [31:0] word;
    what = $sformatf(
        "fault %0d %s to pair %0d, filter %0d, %0d-cycle pulse, %s",
        fault,
        severity_name(sev),
        p,
        filter,
        width,
        skew_name(skew)
    );
    set_policy(fault, sev, p, 0, filter, 0);
    tick(4);
    falls = pin_falls;
    requests = pair_requests[p];
    entries = log_seen.size();
    lag_pulse(1, fault, skew, width, first);
    stamp = first + filter + skew_delay(skew);
    tick(filter + 12);

    if (sev == SEV_FATAL) begin
      check_eq({what, ": pin falls"}, falls + 1, pin_falls);
      check_eq({what, ": pin fall edge"}, stamp + 6, pin_fall_edge);
      check_eq({what, ": rollback requests"}, requests, pair_requests[p]);
    end else begin
      check_eq({what, ": pin falls"}, falls, pin_falls);
      check_eq({what, ": rollback requests"}, requests + 1, pair_requests[p]);
      check_eq({what, ": rb_req_o rise edge"}, stamp + 4, rb_req_rise_edge[p]);
    end
    check_intfault(-1, what);
    rd(REG_STATUS0 + 12'(4 * (fault / 32)), word);
    check_eq({what, ": status"}, 1, word[fault%32]);
    rd(REG_LEVEL0 + 12'(4 * (fault / 32)), word);
    check_eq({what, ": filtered level"}, 0, word[fault%32]);
    drain_log();
    check_eq({what, ": log entries"}, 1, log_seen.size() - entries);
    expect_entry(fault, stamp, sev, 0, what);

    if (sev == SEV_FATAL) release_if_asserted({what, ", release"});
    else begin
      wait_pair_done(p, 400, what);
      check_eq({what, ": rollback requests after the episode"}, requests + 1, pair_requests[p]);
    end
    wr(REG_STATUS0 + 12'(4 * (fault / 32)), 32'h1 << (fault % 32));
  endtask

  // Chain B late across a one-cycle pulse, and last_a_q forced low in the cycle of the swap.
  // The difference then reads as the same one twice, so FAULT_SYNC is set on edge first + 3
  // and the pulse is lost.
  task lag_line_last_a_case(int fault, int p);
    string what;
    longint first;
    int unsigned falls, requests;
    int entries;
    logic [31:0] word;
    what = $sformatf("fault %0d, chain B one cycle late, u_input.last_a_q forced low at the swap",
                     fault);
    set_policy(fault, SEV_RECOVERABLE, p, 0, 0, 0);
    tick(4);
    falls = pin_falls;
    requests = pair_requests[p];
    entries = log_seen.size();
    lag_pulse(1, fault, SKEW_LAG_B, 1, first, 2, 0);
    tick(12);
    check_eq({what, ": pin falls"}, falls + 1, pin_falls);
    check_eq({what, ": pin fall edge"}, first + 6, pin_fall_edge);
    check_eq({what, ": rollback requests"}, requests, pair_requests[p]);
    check_intfault(INT_FAULT_SYNC, what);
    rd(REG_STATUS0 + 12'(4 * (fault / 32)), word);
    check_eq({what, ": status"}, 0, word[fault%32]);
    check_sync_log(entries, INT_FAULT_SYNC, first + 3, what);
    clear_intfault();
    release_if_asserted({what, ", release"});
  endtask

  // last_a_q forced alone while both chains agree changes nothing
  task last_a_alone_case(bit line_flop, int index, int cycles);
    string what;
    int unsigned falls, rises;
    int entries;
    what = $sformatf("%s[%0d] forced high for %0d cycles, chains agreeing",
                     sync_flop_name(
                         line_flop ? jf_ref_pkg::SYNC_LINE_LAST_A : jf_ref_pkg::SYNC_ACK_LAST_A
                     ), index, cycles);
    drain_log();
    falls = pin_falls;
    rises = pin_rises;
    entries = log_seen.size();
    sync_force(line_flop ? jf_ref_pkg::SYNC_LINE_LAST_A : jf_ref_pkg::SYNC_ACK_LAST_A, index, 1,
               cycles);
    tick(12);
    check_eq({what, ": pin falls"}, falls, pin_falls);
    check_eq({what, ": pin rises"}, rises, pin_rises);
    check_intfault(-1, what);
    check_sync_log(entries, -1, 0, what);
  endtask

  task test_sync_line_pulse_lag();
    int lines[2];
    int pairs[2];
    int cases;
    lines = '{0, NUM_FAULTS - 1};
    pairs = '{0, NUM_PAIRS - 1};
    cases = 0;
    bring_up();
    host_gaps(0, 0);
    wr(REG_RB_WINDOW, 32);

    foreach (lines[l]) begin
      for (int skew = SKEW_NONE; skew <= SKEW_LAG_B; skew++) begin
        lag_line_case(lines[l], SEV_RECOVERABLE, pairs[l], 0, 1, skew_e'(skew));
        lag_line_case(lines[l], SEV_FATAL, pairs[l], 0, 1, skew_e'(skew));
        lag_line_case(lines[l], l == 0 ? SEV_FATAL : SEV_RECOVERABLE, pairs[l], 2, 3,
                      skew_e'(skew));
        cases += 3;
      end
    end
    foreach (lines[l]) begin
      lag_line_last_a_case(lines[l], pairs[l]);
      set_policy(lines[l], SEV_FATAL, pairs[l], 0, 0, 0);
      last_a_alone_case(1, lines[l], 1);
      last_a_alone_case(1, lines[l], 5);
      cases += 3;
    end
    measure($sformatf("%0d pulses on faults 0 and %0d, chains agreeing or one chain late", cases,
                      NUM_FAULTS - 1));
    audit_log(-1, 64);
  endtask

  // The pin is asserted past its minimum time with a release pending, and a one-cycle
  // acknowledge releases it, one edge later when a chain is late.
  task lag_err_ack_case(skew_e skew, bit upset_last_a);
    string what;
    longint first;
    int unsigned rises;
    int entries;
    logic [31:0] word;
    what = $sformatf("one-cycle err_ack_i pulse, %s%s", skew_name(skew),
                     upset_last_a ? string'(", u_ack_sync.last_a_q forced low at the swap") :
                         string'(""));
    pulse(1, 1);
    wait_pin(0, 12, {what, ": fatal"});
    tick(24);
    wr(REG_ERR_RELEASE, 0);
    rd(REG_STATE, word);
    check_eq({what, ": STATE.RELEASE before the pulse"}, 1, word[STATE_RELEASE_BIT]);
    check_eq({what, ": STATE.ACK_SEEN before the pulse"}, 0, word[STATE_ACK_SEEN_BIT]);
    drain_log();
    entries = log_seen.size();
    rises = pin_rises;
    if (upset_last_a) lag_pulse(0, ack_bit_err(), skew, 1, first, 2, 0);
    else lag_pulse(0, ack_bit_err(), skew, 1, first);

    if (!upset_last_a) begin
      wait_pin(1, 20, what);
      check_eq({what, ": release edge"}, first + 5 + skew_delay(skew), pin_rise_edge);
      check_eq({what, ": pin rises"}, rises + 1, pin_rises);
      check_intfault(-1, what);
      check_sync_log(entries, -1, 0, what);
      return;
    end

    // the acknowledge is lost and ACK_SYNC cancels the request
    tick(20);
    check_eq({what, ": pin rises"}, rises, pin_rises);
    rd(REG_STATE, word);
    check_eq({what, ": STATE.RELEASE"}, 0, word[STATE_RELEASE_BIT]);
    check_eq({what, ": STATE.ACK_SEEN"}, 0, word[STATE_ACK_SEEN_BIT]);
    check_intfault(INT_ACK_SYNC, what);
    check_sync_log(entries, INT_ACK_SYNC, first + 3, what);
    clear_intfault();
    wr(REG_ERR_RELEASE, 0);
    pmic_cfg.ack_level = 1;
    tick(3);
    pmic_cfg.ack_level = 0;
    wait_pin(1, 20, {what, ", release"});
  endtask

  // the reset handshake completed by a one-cycle acknowledge
  task lag_rst_ack_case(skew_e skew);
    string what;
    longint first, rise, fall, irq_edge;
    logic [31:0] word;
    what = $sformatf("one-cycle rst_ack_i pulse, %s", skew_name(skew));
    clear_events();
    pulse(1, 1);
    wait_rst_req(1, 12, what, rise);
    tick(4);
    lag_pulse(0, ack_bit_rst(), skew, 1, first);
    wait_rst_req(0, 12, what, fall);
    check_eq({what, ": request fall edge"}, first + 3 + skew_delay(skew), fall);
    wait_irq(12, what, irq_edge);
    check_eq({what, ": RST_DONE interrupt edge"}, first + 6 + skew_delay(skew), irq_edge);
    rd(REG_STATE, word);
    check_eq({what, ": STATE.RST"}, RST_DONE, word[STATE_RST_LSB+:RST_STATE_W]);
    rd(REG_EVENTS, word);
    check_eq({what, ": RST_DONE event"}, 1, word[EV_RST_DONE]);
    check_eq({what, ": RST_TIMEOUT event"}, 0, word[EV_RST_TIMEOUT]);
    check_intfault(-1, what);
    clear_events();
    release_if_asserted({what, ", release"});
  endtask

  // pair 0's rollback handshake completed by a one-cycle acknowledge
  task lag_rb_ack_case(skew_e skew, int fault, int window);
    string what;
    longint first, rise, fall, irq_edge;
    int unsigned requests, falls;
    logic [31:0] word;
    what = $sformatf("one-cycle rb_ack_i[0] pulse, %s", skew_name(skew));
    clear_events();
    requests = pair_requests[0];
    falls = pin_falls;
    pulse(fault, 1);
    wait_rb_req(0, 1, 12, what, rise);
    tick(4);
    lag_pulse(0, 0, skew, 1, first);
    wait_rb_req(0, 0, 12, what, fall);
    check_eq({what, ": request fall edge"}, first + 3 + skew_delay(skew), fall);
    rd(REG_PAIR_STATE, word);
    check_eq({what, ": PAIR_STATE"}, PAIR_OBSERVE, pair_state_of(word, 0));
    wait_irq(window + 12, what, irq_edge);
    check_eq({what, ": RB_DONE interrupt edge"}, first + 6 + window + skew_delay(skew), irq_edge);
    rd(REG_PAIR_STATE, word);
    check_eq({what, ": PAIR_STATE after the window"}, PAIR_ACTIVE, pair_state_of(word, 0));
    rd(REG_EVENTS, word);
    check_eq({what, ": RB_DONE event"}, 1, word[EV_RB_DONE]);
    check_eq({what, ": rollback requests"}, requests + 1, pair_requests[0]);
    check_eq({what, ": pin falls"}, falls, pin_falls);
    check_intfault(-1, what);
    clear_events();
  endtask

  task test_sync_ack_pulse_lag();
    int window;
    int cases;
    window = 32;
    cases  = 0;
    bring_up();
    host_gaps(0, 0);
    wr(REG_ERR_MIN, 16);
    set_policy(1, SEV_FATAL, 0, 0, 0, 0);
    set_policy(2, SEV_RECOVERABLE, 0, 0, 0, 0);

    pmic_cfg.ack_manual = 1;
    pmic_cfg.ack_level  = 0;
    for (int skew = SKEW_NONE; skew <= SKEW_LAG_B; skew++) begin
      lag_err_ack_case(skew_e'(skew), 0);
      cases++;
    end
    lag_err_ack_case(SKEW_LAG_B, 1);
    pulse(1, 1);
    wait_pin(0, 12, "fatal before the last_a_q upsets");
    wr(REG_ERR_RELEASE, 0);
    last_a_alone_case(0, ack_bit_err(), 1);
    last_a_alone_case(0, ack_bit_err(), 5);
    cases += 3;
    pmic_cfg.ack_level = 1;
    tick(3);
    pmic_cfg.ack_level = 0;
    wait_pin(1, 20, "release after the last_a_q upsets");
    pmic_cfg.ack_manual = 0;

    wr(REG_CTRL, 32'h1 << CTRL_RST_REQ_EN_BIT);
    wr(REG_EVENT_EN, 32'h1 << EV_RST_DONE);
    rstc_cfg.never_answer = 1;
    rstc_cfg.hold_high = 1;
    for (int skew = SKEW_NONE; skew <= SKEW_LAG_B; skew++) begin
      lag_rst_ack_case(skew_e'(skew));
      cases++;
    end
    rstc_cfg.never_answer = 0;
    rstc_cfg.hold_high = 0;
    wr(REG_CTRL, 32'h0);

    wr(REG_RB_WINDOW, window);
    wr(REG_RB_TIMEOUT, 1000);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    pair_cfg[0].never_ack = 1;
    pair_cfg[0].hold_ack  = 1;
    for (int skew = SKEW_NONE; skew <= SKEW_LAG_B; skew++) begin
      lag_rb_ack_case(skew_e'(skew), 2, window);
      cases++;
    end
    pair_cfg[0].never_ack = 0;
    pair_cfg[0].hold_ack  = 0;
    measure($sformatf("%0d one-cycle acknowledges on err_ack_i, rst_ack_i and rb_ack_i[0]", cases));
    audit_log(-1, 64);
  endtask
