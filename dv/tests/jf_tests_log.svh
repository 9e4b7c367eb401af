  function logic [31:0] entry_word(int index, int sev, bit esc);
    logic [31:0] word;
    word = '0;
    word[ENTRY_VALID_BIT] = 1;
    word[ENTRY_INDEX_LSB+:INDEX_W] = 10'(index);
    word[ENTRY_SEV_LSB+:SEV_W] = 2'(sev);
    word[ENTRY_ESC_BIT] = esc;
    return word;
  endfunction

  // every line rises on one cycle, then again while the log is full
  task test_log_all_lines();
    longint first_sample, added, written;
    logic [31:0] word;
    int logged;
    int rounds;
    bring_up();
    host_gaps(0, 0);
    set_all_policies(SEV_INTERRUPT);
    logged = NUM_FAULTS < LOG_DEPTH ? NUM_FAULTS : LOG_DEPTH;

    first_sample = next_edge();
    lines_all(1);
    tick(3);
    lines_all(0);
    tick(2 * NUM_FAULTS + 40);
    rd_check(REG_LOG_STATUS, logged);
    rd_check(REG_LOG_OVERFLOW, NUM_FAULTS - logged);
    rd_check(REG_FF_INFO, entry_word(0, SEV_INTERRUPT, 0));
    rd_check(REG_FF_TS_LO, first_sample[31:0]);
    rd_check(REG_FF_TS_HI, first_sample[63:32]);
    rd(REG_EVENTS, word);
    check_eq("LOG_NOT_EMPTY event", 1, word[EV_LOG_NOT_EMPTY]);
    check_eq("LOG_OVERFLOW event", NUM_FAULTS > logged, word[EV_LOG_OVERFLOW]);
    check_eq("INTERRUPT event", 1, word[EV_INTERRUPT]);
    rd_check(REG_LOG_HEAD, entry_word(0, SEV_INTERRUPT, 0));
    rd_check(REG_LOG_HEAD_TS_LO, first_sample[31:0]);
    measure($sformatf("%0d lines on one cycle: %0d logged, %0d counted as overflow", NUM_FAULTS,
                      logged, NUM_FAULTS - logged));

    // a clear of LOG_OVERFLOW around the edge a whole vector is added
    rounds = 0;
    for (int k = -1; k <= 2; k++) begin
      first_sample = next_edge() + 2;
      added = first_sample + 8;
      written = added + k;
      fork
        begin
          before_edge(first_sample);
          lines_all(1);
          tick(3);
          lines_all(0);
        end
        write_at(written, REG_LOG_OVERFLOW, 0);
      join
      overflow_cleared = 1;
      tick(20);
      rd(REG_LOG_OVERFLOW, word);
      check_eq($sformatf("LOG_OVERFLOW cleared %0d edges after an addition", k),
               k <= 0 ? NUM_FAULTS : 0, word);
      rounds++;
    end
    audit_log(NUM_FAULTS * (rounds + 1));
    check_eq("entries read back", logged, log_seen.size());
    for (int k = 0; k < log_seen.size() && k < logged; k++) begin
      check_eq($sformatf("entry %0d index", k), k, log_seen[k].index);
      check_eq($sformatf("entry %0d severity", k), SEV_INTERRUPT, log_seen[k].sev);
      check_eq($sformatf("entry %0d escalated", k), 0, log_seen[k].esc);
    end
  endtask

  // random bursts on consecutive cycles while software pops the log
  bit popping = 0;

  task popper();
    bit valid;
    entry_t entry;
    int n;
    n = 0;
    while (popping) begin
      pop_entry(valid, entry);
      if (++n % 7 == 0) wr(REG_FF_INFO, 0);
      if (!valid) tick($urandom_range(3, 0));
    end
  endtask

  task test_log_bursts();
    logic [MAX_FAULTS-1:0] vector, previous;
    longint expected;
    int length, density;
    bring_up();
    host_gaps(0, 0);
    set_all_policies(SEV_INTERRUPT);
    popping = 1;
    fork
      popper();
    join_none
    expected = 0;
    previous = '0;
    for (int burst = 0; burst < 10; burst++) begin
      length = $urandom_range(6, 1);
      density = $urandom_range(3, 0);
      for (int c = 0; c < length; c++) begin
        for (int w = 0; w < MAX_FAULTS / 32; w++) begin
          case (density)
            0: vector[32*w+:32] = $urandom & $urandom & $urandom;
            1: vector[32*w+:32] = $urandom;
            2: vector[32*w+:32] = $urandom | $urandom;
            default: vector[32*w+:32] = 32'hFFFF_FFFF;
          endcase
        end
        for (int i = NUM_FAULTS; i < MAX_FAULTS; i++) vector[i] = 0;
        vif.stim_fault = vector;
        expected += $countones(vector & ~previous);
        previous = vector;
        tick();
      end
      vif.stim_fault = '0;
      previous = '0;
      tick($urandom_range(40, 1));
    end
    tick(200);
    popping = 0;
    while (host.busy) tick();
    measure($sformatf("bursts: %0d occurrences from the stimulus", expected));
    audit_log(expected);
    check_log_order();
  endtask

  // queued entries keep the classification they got, whatever is written later
  task test_log_queue_full_writes();
    longint first_sample;
    logic [31:0] word;
    int first_count, f, g;
    f = 1;
    first_count = LOG_DEPTH - 4 < 12 ? LOG_DEPTH - 4 : 12;
    g = first_count + 1;
    bring_up();
    host_gaps(0, 0);
    wr(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS - 1));
    wr(REG_ESC_PROF0 + 12'h4, esc_word(1, 0));
    set_policy(f, SEV_INTERRUPT, 0, 1, 0, 0);
    for (int i = 2; i <= first_count + 3; i++) set_policy(i, SEV_INTERRUPT, 0, 0, 0, 0);

    first_sample = next_edge() + 3;
    fork
      begin
        before_edge(first_sample);
        for (int i = 1; i <= first_count; i++) line(i, 1);
        tick();
        for (int i = 1; i <= first_count; i++) line(i, 0);
        tick();
        line(f, 1);
        line(g, 1);
        tick();
        line(f, 0);
        line(g, 0);
        tick();
        line(g + 1, 1);
        line(g + 2, 1);
        tick();
        line(g + 1, 0);
        line(g + 2, 0);
      end
      begin
        write_at(first_sample + 6, REG_POLICY0 + 12'(4 * 2), policy_word(SEV_FATAL, 0, 0, 0, 0));
        write_at(first_sample + 8, REG_ESC_PROF0 + 12'h4, esc_word(0, 0));
        write_at(first_sample + 10, REG_POLICY0 + 12'(4 * g),
                 policy_word(SEV_RECOVERABLE, 0, 0, 0, 0));
      end
    join
    tick(40);
    rd_check(REG_LOG_OVERFLOW, 2);
    rd_check(REG_FF_INFO, entry_word(f, SEV_INTERRUPT, 0));
    audit_log(first_count + 4);
    for (int i = 1; i <= first_count; i++)
      expect_entry(i, first_sample, SEV_INTERRUPT, 0, "first queued vector");
    expect_entry(f, first_sample + 2, SEV_RECOVERABLE, 1, "escalated occurrence in the queue");
    expect_entry(g, first_sample + 2, SEV_INTERRUPT, 0, "second queued vector");
    check_eq("entries read back", first_count + 2, log_seen.size());
    check_log_order();
  endtask
