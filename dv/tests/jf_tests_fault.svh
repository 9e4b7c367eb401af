  function void pair_lines_default();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].lines = '0;
      pair_cfg[p].lines[p] = 1;
    end
  endfunction

  task set_pair_policies(int filter = 0, bit level = 0);
    for (int p = 0; p < NUM_PAIRS; p++) set_policy(p, SEV_RECOVERABLE, p, 0, filter, level);
  endtask

  function bit all_pairs_requesting();
    return vif.rb_req == 8'((1 << NUM_PAIRS) - 1);
  endfunction

  // latency from the first sample of a fault run to the pin under full load
  task test_fatal_latency(int filter);
    longint first_sample, latency;
    string results;
    int trials;
    int expected_occurrences;
    trials = 4;
    results = "";
    expected_occurrences = 0;
    bring_up();
    host_gaps(0, 0);
    wr(REG_RB_CFG, rb_cfg_word(7, NUM_PAIRS - 1));
    wr(REG_RB_TIMEOUT, 32'd4000);
    wr(REG_RB_WINDOW, 32'd64);
    pair_lines_default();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].rb_latency = 50 + 3 * p;
      pair_cfg[p].drop_latency = 5;
    end
    for (int i = 0; i < NUM_FAULTS; i++) begin
      if (i < NUM_PAIRS) set_policy(i, SEV_RECOVERABLE, i, 0, 0, 0);
      else
        case (i % 4)
          1: set_policy(i, SEV_INTERRUPT, 0, i % 4, $urandom_range(15, 0), i % 8 == 1);
          2: set_policy(i, SEV_RECOVERABLE, i % NUM_PAIRS, 0, $urandom_range(15, 0), 0);
          default: set_policy(i, SEV_FATAL, 0, 0, filter, 1);
        endcase
    end

    for (int trial = 0; trial < trials; trial++) begin
      start_traffic();
      for (int p = 0; p < NUM_PAIRS; p++) pair_trigger[p]++;
      tick(12 + $urandom_range(7, 0));
      if (!all_pairs_requesting())
        tb_error($sformatf("not every pair is rolling back: rb_req_o %b", vif.rb_req));

      // every line rises on one cycle
      lines_all(1);
      first_sample = next_edge();
      wait_pin(0, 6 + filter + 4, "fatal latency");
      latency = pin_fall_edge - first_sample;
      if (latency != 6 + filter)
        tb_error($sformatf("fatal fault to pin took %0d cycles with filter %0d, expected %0d",
                           latency, filter, 6 + filter));
      results = {results, $sformatf(" %0d", latency)};
      if (!all_pairs_requesting())
        tb_error($sformatf("rollbacks disturbed by the fatal fault: rb_req_o %b",
                           vif.rb_req));
      tick(30);
      lines_all(0);
      stop_traffic();
      expected_occurrences += NUM_FAULTS + NUM_PAIRS;
      tick(400);
      release_pin("release after latency trial");
    end
    measure($sformatf(
            "fatal fault to pin, filter %0d, every line rising, back-to-back APB, %0d pairs rolling back: measured%s, expected %0d",
            filter, NUM_PAIRS, results, 6 + filter));
    audit_log(expected_occurrences);
  endtask

  task test_fatal_during_rollbacks();
    longint first_sample;
    int unsigned requests[MAX_PAIRS];
    int unsigned completions[MAX_PAIRS];
    logic [31:0] word;
    bring_up();
    wr(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS - 1));
    wr(REG_RB_WINDOW, 32'd48);
    pair_lines_default();
    set_pair_policies();
    set_policy(NUM_PAIRS, SEV_FATAL, 0, 0, 3, 0);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].rb_latency = 10 + 7 * p;
      pair_cfg[p].drop_latency = 2 + p;
      requests[p] = pair_requests[p];
      completions[p] = pair_completions[p];
    end
    for (int p = 0; p < NUM_PAIRS; p++) pair_trigger[p]++;
    tick(8);
    if (!all_pairs_requesting())
      tb_error($sformatf("not every pair is rolling back: rb_req_o %b", vif.rb_req));
    first_sample = next_edge();
    pulse(NUM_PAIRS, 4);
    wait_pin(0, 20, "fatal during rollbacks");
    check_eq("fatal during rollbacks, pin fall edge", first_sample + 9, pin_fall_edge);
    tick(300);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check_eq($sformatf("pair %0d rollbacks", p), requests[p] + 1, pair_requests[p]);
      check_eq($sformatf("pair %0d completions", p), completions[p] + 1, pair_completions[p]);
    end
    rd_check(REG_PAIR_STATE, 0);
    rd_check(REG_PAIR_ATTEMPT, 0);
    rd(REG_EVENTS, word);
    check_eq("RB_DONE after the episodes", 1, word[EV_RB_DONE]);
    check_eq("pair_isolate_o", 0, vif.pair_isolate);
    release_pin("release after fatal during rollbacks");
    audit_log(NUM_PAIRS + 1);
  endtask

  // status clear completing around the edge that sets the bit
  task test_status_clear_collision();
    longint base, clear_edge, e3;
    logic [31:0] word;
    int fault;
    fault = 5;
    bring_up();
    host_gaps(0, 0);
    set_policy(fault, SEV_INTERRUPT, 0, 0, 0, 0);
    for (int j = 0; j <= 6; j++) begin
      wr(REG_STATUS0, 32'h1 << fault);
      tick(4);
      base = next_edge() + 4;
      clear_edge = base + 7;
      e3 = base + j + 1 + 3;
      fork
        write_at(clear_edge, REG_STATUS0, 32'h1 << fault);
        begin
          before_edge(base + j + 1);
          pulse(fault, 1);
        end
      join
      tick(6);
      rd(REG_STATUS0, word);
      check_eq($sformatf("status after clear at %0d and set at %0d", clear_edge, e3),
               clear_edge <= e3, word[fault]);
    end

    // level mode holds the bit while the line is high
    set_policy(fault, SEV_INTERRUPT, 0, 0, 0, 1);
    line(fault, 1);
    tick(8);
    wr(REG_STATUS0, 32'h1 << fault);
    rd_check(REG_STATUS0, 32'h1 << fault, 32'h1 << fault);
    line(fault, 0);
    tick(6);
    rd_check(REG_STATUS0, 32'h1 << fault, 32'h1 << fault);
    wr(REG_STATUS0, 32'h1 << fault);
    rd_check(REG_STATUS0, 32'h0, 32'h1 << fault);
    audit_log(8);
  endtask

  // a line already high is unmasked at each severity
  task test_unmask_high_line();
    longint written;
    logic [31:0] word;
    int fault;
    longint first_ts;
    bring_up();
    wr(REG_CTRL, 32'h1);
    wr(REG_ALARM_TIMEOUT, 32'h1000);
    wr(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS - 1));
    first_ts = -1;
    for (int sev = SEV_INTERRUPT; sev <= SEV_FATAL; sev++) begin
      fault = 3 + sev;
      set_policy(fault, SEV_IGNORE, 0, 0, 0, 1);
      line(fault, 1);
      tick(10);
      rd_check(REG_STATUS0, 0, 32'h1 << fault);
      wr(REG_POLICY0 + 12'(4 * fault), policy_word(2'(sev), 0, 0, 0, 1));
      written = last_done();
      if (first_ts < 0) first_ts = written - 1;
      case (sev)
        SEV_INTERRUPT: begin
          tick(6);
          rd(REG_STATE, word);
          check_eq("alarm armed by unmasked interrupt", 1, word[STATE_ARMED_BIT]);
          rd(REG_EVENTS, word);
          check_eq("INTERRUPT event by unmasked interrupt", 1, word[EV_INTERRUPT]);
          wr(REG_ALARM_ACK, 0);
        end
        SEV_RECOVERABLE: begin
          tick(8);
          check_eq("rollback start edge of unmasked recoverable", written + 3,
                   pair_req_rise_edge[0]);
        end
        default: begin
          wait_pin(0, 12, "unmasked fatal");
          check_eq("pin fall edge of unmasked fatal", written + 5, pin_fall_edge);
        end
      endcase
      rd_check(REG_STATUS0, 32'h1 << fault, 32'h1 << fault);
      line(fault, 0);
      tick(8);
      if (sev == SEV_FATAL) release_pin("release after unmasked fatal");
      tick(60);
      drain_log();
      expect_entry(fault, written - 1, sev, 0, "unmasked line");
    end
    rd_check(REG_FF_INFO, (32'h1 << ENTRY_VALID_BIT) | (SEV_INTERRUPT << ENTRY_SEV_LSB) | 4);
    rd_check(REG_FF_TS_LO, first_ts[31:0]);
    rd_check(REG_FF_TS_HI, first_ts[63:32]);
    audit_log(3);
  endtask

  // buckets rise with occurrences and fall on leak ticks
  task test_escalation_leak();
    longint profile_edge;
    int a, b;
    int offsets_a[8];
    int sev_a[8];
    int offsets_b[3];
    int sev_b[3];
    longint sample_edge[8];
    offsets_a = '{5, 15, 25, 140, 150, 254, 270, 390};
    sev_a = '{1, 1, 2, 1, 2, 2, 2, 1};
    offsets_b = '{5, 50, 60};
    sev_b = '{2, 2, 3};
    a = 1;
    b = 2;
    bring_up();
    host_gaps(0, 0);
    wr(REG_RB_CFG, rb_cfg_word(7, NUM_PAIRS - 1));
    wr(REG_RB_WINDOW, 32'd32);
    pair_cfg[0].rb_latency = 3;
    pair_cfg[0].drop_latency = 2;
    set_policy(a, SEV_INTERRUPT, 0, 1, 0, 0);
    set_policy(b, SEV_RECOVERABLE, 0, 2, 0, 0);

    // interrupt up to recoverable, threshold 2, leak every 64 cycles
    wr(REG_ESC_PROF0 + 12'h4, esc_word(2, 64));
    profile_edge = last_done();
    for (int k = 0; k < 8; k++) begin
      sample_edge[k] = profile_edge + offsets_a[k];
      before_edge(sample_edge[k]);
      pulse(a, 1);
    end
    tick(100);
    drain_log();
    for (int k = 0; k < 8; k++)
      expect_entry(a, sample_edge[k], sev_a[k], sev_a[k] == 2,
                   $sformatf("interrupt occurrence %0d", k));

    // recoverable up to fatal, threshold 1, leak every 40 cycles
    wr(REG_ESC_PROF0 + 12'h8, esc_word(1, 40));
    profile_edge = last_done();
    for (int k = 0; k < 3; k++) begin
      sample_edge[k] = profile_edge + offsets_b[k];
      before_edge(sample_edge[k]);
      pulse(b, 1);
    end
    wait_pin(0, 20, "escalated fatal");
    check_eq("escalated fatal pin fall edge", sample_edge[2] + 6, pin_fall_edge);
    tick(100);
    drain_log();
    for (int k = 0; k < 3; k++)
      expect_entry(b, sample_edge[k], sev_b[k], sev_b[k] == 3,
                   $sformatf("recoverable occurrence %0d", k));
    release_pin("release after escalated fatal");
    audit_log(11);
  endtask

  // a level-mode recoverable stays recoverable while it is held
  task test_level_escalation_held();
    longint first, second;
    int fault;
    fault = 3;
    bring_up();
    wr(REG_RB_CFG, rb_cfg_word(7, NUM_PAIRS - 1));
    wr(REG_RB_WINDOW, 32'd2000);
    wr(REG_ESC_PROF0 + 12'hC, esc_word(1, 0));
    set_policy(fault, SEV_RECOVERABLE, 0, 3, 0, 1);
    pair_cfg[0].rb_latency = 5;

    first = next_edge();
    line(fault, 1);
    expect_pin_stays(1, 150, "held level recoverable with threshold 1");
    check_eq("rollbacks for the held recoverable", 1, pair_requests[0]);
    line(fault, 0);
    tick(10);

    // the next rise is escalated to fatal and held while high
    second = next_edge();
    line(fault, 1);
    wait_pin(0, 12, "escalated level fault");
    check_eq("escalated level fault pin fall edge", second + 6, pin_fall_edge);
    tick(20);
    wr(REG_ERR_RELEASE, 0);
    expect_pin_stays(0, 40, "release while escalated level fault is high");
    line(fault, 0);
    tick(6);
    release_pin("release after escalated level fault");
    tick(10);
    drain_log();
    expect_entry(fault, first, SEV_RECOVERABLE, 0, "first level occurrence");
    expect_entry(fault, second, SEV_FATAL, 1, "second level occurrence");
    audit_log(2);
  endtask
