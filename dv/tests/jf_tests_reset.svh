  // reset synchronizer chains

  localparam jf_ref_pkg::sync_flop_e RESET_FLOPS[4] = '{
      jf_ref_pkg::SYNC_RST_A1,
      jf_ref_pkg::SYNC_RST_A2,
      jf_ref_pkg::SYNC_RST_B1,
      jf_ref_pkg::SYNC_RST_B2
  };

  int unsigned reset_count_at_start;

  // state that any reset of the block would clear, read back after every upset
  task check_not_reset(logic [31:0] first_fault, string what);
    rd_check(REG_CTRL, 32'h1);
    rd_check(REG_RB_WINDOW, 32'd48);
    rd_check(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    rd_check(REG_FF_INFO, first_fault);
    if (reset_count != reset_count_at_start)
      tb_error($sformatf("%s: rst_n was pulsed by the testbench", what));
  endtask

  // Every chain flop forced low after release for 1, 2 and 5 cycles, with the pin asserted by a
  // level fatal fault and the last pair held in RB_REQ by a pair that never acknowledges.
  task test_rst_chain_upset();
    longint start, detect_edge, rise, fall;
    int first, upsets, p, fatal_line;
    int unsigned requests, rises, falls;
    logic [31:0] word, first_fault;
    string what;
    upsets = 0;
    p = NUM_PAIRS - 1;
    fatal_line = NUM_FAULTS - 1;
    bring_up();
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 48, 32'hFF_FFFF);
    wr(REG_CTRL, 32'h1);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    reset_count_at_start = reset_count;

    // rollback held and pin asserted
    requests = pair_requests[p];
    pair_cfg[p].never_ack = 1;
    pair_trigger[p]++;
    wait_rb_req(p, 1, 20, "rollback request", rise);
    pulse(fatal_line, 2);
    wait_pin(0, 12, "fatal before the upsets");
    fall = pin_fall_edge;
    falls = pin_falls;
    rises = pin_rises;
    tick(pmic_cfg.ack_delay + 8);
    rd(REG_FF_INFO, first_fault);
    check_eq("first fault captured", 1, first_fault[31]);

    foreach (RESET_FLOPS[f]) begin
      foreach (SYNC_DURATIONS[d]) begin
        what = $sformatf(
            "%s forced low for %0d cycles, pin asserted, pair %0d in RB_REQ",
            sync_flop_name(
                RESET_FLOPS[f]
            ),
            SYNC_DURATIONS[d],
            p
        );
        drain_log();
        first = log_seen.size();
        if (vif.clk) @(negedge vif.clk);
        start = edge_num;
        detect_edge = sync_detect_edge(RESET_FLOPS[f], start, SYNC_DURATIONS[d]);
        sync_force(RESET_FLOPS[f], 0, 0, SYNC_DURATIONS[d]);
        tick(12);

        check_eq({what, ": pin"}, 0, vif.err_out_n);
        check_eq({what, ": pin falls"}, falls, pin_falls);
        check_eq({what, ": pin rises"}, rises, pin_rises);
        check_eq({what, ": pin fall edge"}, fall, pin_fall_edge);
        check_eq({what, ": rb_req_o"}, 1, vif.rb_req[p]);
        check_eq({what, ": request rise edge"}, rise, rb_req_rise_edge[p]);
        check_eq({what, ": rollback requests"}, requests + 1, pair_requests[p]);
        rd(REG_PAIR_STATE, word);
        check_eq({what, ": PAIR_STATE"}, PAIR_RB_REQ, pair_state_of(word, p));
        rd(REG_STATE, word);
        check_eq({what, ": STATE.FATAL"}, 1, word[0]);
        check_eq({what, ": STATE.ASSERTED"}, 1, word[STATE_ASSERTED_BIT]);
        check_not_reset(first_fault, what);
        check_intfault(detect_edge >= 0 ? jf_ref_pkg::INT_RST_SYNC : -1, what);
        check_sync_log(first, detect_edge >= 0 ? jf_ref_pkg::INT_RST_SYNC : -1, detect_edge, what);
        clear_intfault();
        upsets++;
      end
    end

    // the pair finishes its rollback once and the pin is released as usual
    pair_cfg[p].never_ack = 0;
    wait_pair_done(p, 600, "rollback after the upsets");
    check_eq("rollback requests after the upsets", requests + 1, pair_requests[p]);
    rd(REG_EVENTS, word);
    check_eq("RB_DONE event after the upsets", 1, word[EV_RB_DONE]);
    clear_events();
    release_pin("release after the reset chain upsets");
    check_eq("pin rises", rises + 1, pin_rises);
    measure($sformatf(
            "%0d reset synchronizer upsets with the pin asserted and pair %0d in RB_REQ, no reset",
            upsets,
            p
            ));
    audit_log(-1, 64);
  endtask

  // registers and outputs after a reset, with the state before it made unlike reset
  task check_reset_state(string what);
    check_eq({what, ": pin"}, 0, vif.err_out_n);
    check_eq({what, ": rb_req_o"}, 0, vif.rb_req);
    check_eq({what, ": irq_o"}, 0, vif.irq);
    rd_check(REG_CTRL, 32'h0);
    rd_check(REG_EVENT_EN, 32'h0);
    rd_check(REG_RB_WINDOW, 32'h100);
    rd_check(REG_EVENTS, 32'h0);
    rd_check(REG_INTFAULT, 32'h0);
    rd_check(REG_LOG_STATUS, 32'h0);
    rd_check(REG_FF_INFO, 32'h0);
    rd_check(REG_PAIR_STATE, 32'h0);
    rd_check(REG_POLICY0 + 12'(4 * (NUM_FAULTS - 1)), 32'h1_0003);
  endtask

  task reset_pulse_setup(string what);
    logic [31:0] word;
    int p;
    longint rise;
    p = NUM_PAIRS - 1;
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 48, 32'hFF_FFFF);
    wr(REG_CTRL, 32'h1);
    wr(REG_EVENT_EN, 32'h1 << EV_LOG_NOT_EMPTY);
    set_policy(NUM_FAULTS - 1, SEV_INTERRUPT, 0, 0, 3, 0);
    pulse(NUM_FAULTS - 1, 6);
    tick(12);
    check_eq({what, ": irq_o before the reset"}, 1, vif.irq);
    pair_cfg[p].never_ack = 1;
    pair_trigger[p]++;
    wait_rb_req(p, 1, 20, {what, ": rollback request"}, rise);
    rd(REG_LOG_STATUS, word);
    check_eq({what, ": log entries before the reset"}, 2, word);
    check_eq({what, ": pin released before the reset"}, 1, vif.err_out_n);
  endtask

  // A reset one cycle long, and one shorter than a cycle that no rising edge samples, each
  // clear both chains and so the whole block.
  task test_rst_short_pulse();
    longint done;
    logic [31:0] data;
    string what;
    bring_up();
    for (int shape = 0; shape < 2; shape++) begin
      what = shape == 0 ? "rst_n low for one cycle" : "rst_n low for 2 ns between two edges";
      reset_pulse_setup(what);
      traffic_on = 0;
      while (host.busy) tick();
      if (shape == 0) begin
        @(negedge vif.clk);
        vif.tb_rst_n = 0;
        #1;
        check_eq({what, ": pin at once"}, 0, vif.err_out_n);
        check_eq({what, ": rb_req_o at once"}, 0, vif.rb_req);
        @(negedge vif.clk);
        vif.tb_rst_n = 1;
      end else begin
        @(posedge vif.clk);
        #1;
        vif.tb_rst_n = 0;
        #1;
        check_eq({what, ": pin at once"}, 0, vif.err_out_n);
        check_eq({what, ": rb_req_o at once"}, 0, vif.rb_req);
        vif.tb_rst_n = 1;
      end
      pair_cfg[NUM_PAIRS-1].never_ack = 0;

      // the first access is taken at edge 0
      at_edge(-1);
      host_gaps(0, 0);
      host.read(REG_ID, data, 0);
      check_eq({what, ": read at edge 0"}, ID_VALUE, data);
      done = last_done();
      check_eq({what, ": read at edge 0 completion edge"}, 2, done);
      check_reset_state(what);
      release_pin({what, ", release after the reset"});
    end
    audit_log(-1, 64);
  endtask

  // The late chain's first flop is held low from the cycle after the first edge that samples
  // rst_n high, so the other chain releases first and fixes edge 0. One cycle late sets
  // nothing. Two cycles late makes the chains differ in cycles -1 and 0, so RST_SYNC is set at
  // edge 1 and logged with timestamp -2, modulo 2^64.
  task rst_skew_case(jf_ref_pkg::sync_flop_e late, int cycles, int fault);
    string what;
    longint first;
    int entries;
    logic [31:0] data;
    what = $sformatf("release with %s %0d cycles late", sync_flop_name(late), cycles);
    @(negedge vif.clk);
    vif.tb_rst_n = 0;
    tick(3);
    vif.tb_rst_n = 1;
    at_edge(-2);
    @(negedge vif.clk);
    fork
      sync_force(late, 0, 0, cycles);
      begin
        at_edge(-1);
        host_gaps(0, 0);
        host.read(REG_ID, data, 0);
      end
    join
    check_eq({what, ": read at edge 0"}, ID_VALUE, data);
    check_eq({what, ": read at edge 0 completion edge"}, 2, last_done());
    tick(4);
    check_intfault(cycles >= 2 ? jf_ref_pkg::INT_RST_SYNC : -1, what);
    clear_intfault();
    release_pin({what, ", release after reset"});

    // timestamps count from edge 0
    first = next_edge() + 2;
    before_edge(first);
    line(fault, 1);
    wait_pin(0, 12, what);
    line(fault, 0);
    check_eq({what, ": pin fall edge"}, first + 6, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 8);
    check_intfault(-1, what);
    drain_log();
    entries = cycles >= 2 ? 2 : 1;
    check_eq({what, ": log entries"}, entries, log_seen.size());
    expect_entry(fault, first, SEV_FATAL, 0, what);
    if (cycles >= 2) expect_entry(INT_BASE + jf_ref_pkg::INT_RST_SYNC, -2, SEV_FATAL, 0, what);
    release_pin({what, ", release"});
  endtask

  task test_rst_release_skew();
    bring_up();
    host_gaps(0, 0);
    rst_skew_case(jf_ref_pkg::SYNC_RST_B1, 1, NUM_FAULTS - 1);
    rst_skew_case(jf_ref_pkg::SYNC_RST_A1, 1, 0);
    rst_skew_case(jf_ref_pkg::SYNC_RST_B1, 2, 0);
    rst_skew_case(jf_ref_pkg::SYNC_RST_A1, 2, NUM_FAULTS - 1);
    audit_log(-1, 64);
  endtask
