  task pair_setup(int limit, int spares, int window = 64, int timeout = 1000);
    wr(REG_RB_CFG, rb_cfg_word(limit, spares));
    wr(REG_RB_WINDOW, window);
    wr(REG_RB_TIMEOUT, timeout);
    pair_lines_default();
    set_pair_policies();
  endtask

  task wait_pair_done(int p, int max_cycles, string what);
    logic [31:0] word;
    for (int n = 0; n < max_cycles; n += 20) begin
      tick(20);
      if (vif.rb_req[p] == 0 && vif.pair_isolate[p] == 0) begin
        rd(REG_PAIR_STATE, word);
        if (pair_state_of(word, p) == PAIR_ACTIVE) return;
      end
    end
    tb_error($sformatf("%s: pair %0d still in an episode after %0d cycles", what, p, max_cycles));
  endtask

  // wait until the pair leaves its episode as ISOLATED or FAILED
  task wait_pair_out(int p, int max_cycles, string what, output int state);
    logic [31:0] word;
    state = -1;
    for (int n = 0; n < max_cycles; n += 10) begin
      tick(10);
      rd(REG_PAIR_STATE, word);
      state = pair_state_of(word, p);
      if (state == PAIR_ISOLATED || state == PAIR_FAILED) return;
    end
    tb_error($sformatf("%s: pair %0d neither isolated nor failed after %0d cycles (state %0d)",
                       what, p, max_cycles, state));
  endtask

  task check_permanent_outcome(int p, bit isolated, string what);
    int state;
    logic [31:0] word;
    wait_pair_out(p, 3000, what, state);
    tick(8);
    if (isolated) begin
      check_eq($sformatf("%s: pair %0d state", what, p), PAIR_ISOLATED, state);
      check_eq($sformatf("%s: pair_isolate_o[%0d]", what, p), 1, vif.pair_isolate[p]);
      rd(REG_EVENTS, word);
      check_eq($sformatf("%s: PAIR_ISOLATED event", what), 1, word[EV_PAIR_ISOLATED]);
    end else begin
      check_eq($sformatf("%s: pair %0d state", what, p), PAIR_FAILED, state);
      check_eq($sformatf("%s: pair_isolate_o[%0d]", what, p), 0, vif.pair_isolate[p]);
      check_eq($sformatf("%s: pin", what), 0, vif.err_out_n);
      rd(REG_STATE, word);
      check_eq($sformatf("%s: STATE.GLOBAL", what), GLOBAL_SAFE_FAILURE,
               word[STATE_GLOBAL_LSB+:GLOBAL_STATE_W]);
    end
  endtask

  // recurrences during the pair's own handshake and in the window
  task test_rollback_recurrence();
    logic [31:0] word;
    int unsigned requests;
    bring_up();
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 64);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    pair_cfg[0].rb_latency = 30;
    pair_cfg[0].drop_latency = 4;

    pair_trigger[0]++;
    for (int n = 0; n < 20 && !vif.rb_req[0]; n++) tick();
    tick(8);
    rd(REG_PAIR_ATTEMPT, word);
    check_eq("attempt during the first rollback", 1, word[2:0]);
    rd(REG_STATE, word);
    check_eq("STATE.GLOBAL during a rollback", GLOBAL_ROLLBACK,
             word[STATE_GLOBAL_LSB+:GLOBAL_STATE_W]);
    pulse(0, 1);
    if (NUM_PAIRS > 1) pulse(1, 1);
    for (int n = 0; n < 200 && pair_requests[0] < 2; n++) tick();
    check_eq("rollbacks after a recurrence during the handshake", 2, pair_requests[0]);
    tick(6);
    rd(REG_PAIR_ATTEMPT, word);
    check_eq("attempt after a recurrence during the handshake", 2, word[2:0]);
    wait_pair_done(0, 400, "episode with one recurrence");
    check_eq("rollbacks in the episode", 2, pair_requests[0]);
    if (NUM_PAIRS > 1) check_eq("rollbacks of the other pair", 1, pair_requests[1]);
    rd_check(REG_PAIR_ATTEMPT, 0);
    rd(REG_EVENTS, word);
    check_eq("RB_DONE event", 1, word[EV_RB_DONE]);
    check_eq("irq_o with RB_DONE", 1, vif.irq);

    // recurrences in the window up to the limit
    requests = pair_requests[0];
    pair_cfg[0].rb_latency = 6;
    pair_trigger[0]++;
    for (int attempt = 1; attempt <= 3; attempt++) begin
      for (int n = 0; n < 200 && pair_completions[0] < requests + attempt; n++) tick();
      tick(8);
      rd(REG_PAIR_STATE, word);
      check_eq($sformatf("pair state in the window of attempt %0d", attempt), PAIR_OBSERVE,
               pair_state_of(word, 0));
      pulse(0, 1);
    end
    check_permanent_outcome(0, NUM_PAIRS > 1, "recurrence in the window at the limit");
    check_eq("rollbacks up to the limit", requests + 3, pair_requests[0]);
    if (NUM_PAIRS > 1) begin
      // an isolated pair logs its faults and gets no rollback
      pulse(0, 1);
      tick(40);
      check_eq("rollbacks of an isolated pair", requests + 3, pair_requests[0]);
    end
    audit_log();
  endtask

  task test_retry_limit(int limit);
    bring_up();
    host_gaps(0, 0);
    pair_setup(limit, NUM_PAIRS - 1, 40);
    pair_cfg[0].recur = RECUR_PERMANENT;
    pair_cfg[0].recur_delay = 3;
    pair_cfg[0].rb_latency = 5;
    pair_trigger[0]++;
    check_permanent_outcome(0, NUM_PAIRS > 1, $sformatf("RETRY_LIMIT %0d", limit));
    check_eq($sformatf("rollbacks with RETRY_LIMIT %0d", limit), limit, pair_requests[0]);
    if (NUM_PAIRS > 1) rd_check(REG_STATE, GLOBAL_DEGRADED << STATE_GLOBAL_LSB, 32'h7 << STATE_GLOBAL_LSB);
    measure($sformatf("RETRY_LIMIT %0d: %0d rollbacks before the fault was permanent", limit,
                      pair_requests[0]));
    audit_log(limit + 1);
  endtask

  task test_spares(int spares);
    logic [31:0] word;
    bring_up();
    host_gaps(0, 0);
    pair_setup(1, spares, 40);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].recur = RECUR_PERMANENT;
      pair_cfg[p].recur_delay = 2;
      pair_cfg[p].rb_latency = 4;
    end
    for (int p = 0; p <= spares && p < NUM_PAIRS; p++) begin
      pair_trigger[p]++;
      check_permanent_outcome(p, p < spares, $sformatf("spare budget %0d, pair %0d", spares, p));
      rd(REG_STATE, word);
      check_eq($sformatf("isolated pairs with spare budget %0d", spares),
               (1 << (p < spares ? p + 1 : p)) - 1, word[STATE_ISOLATE_LSB+:8]);
      if (p < spares)
        check_eq("STATE.GLOBAL with isolated pairs", GLOBAL_DEGRADED,
                 word[STATE_GLOBAL_LSB+:GLOBAL_STATE_W]);
    end
    wr(REG_ERR_RELEASE, 0);
    expect_pin_stays(0, 60, "release with no spare left");
    measure($sformatf("spare budget %0d: %0d pairs isolated, then safe failure", spares,
                      $countones(vif.pair_isolate)));
    audit_log();
  endtask

  task test_two_pairs_permanent();
    logic [31:0] word;
    if (NUM_PAIRS < 3) begin
      tb_error("two pairs permanent with one spare left needs three pairs");
      return;
    end
    bring_up();
    host_gaps(0, 0);
    pair_setup(1, 2, 40, 40);
    pair_cfg[2].recur = RECUR_PERMANENT;
    pair_cfg[2].rb_latency = 4;
    pair_trigger[2]++;
    check_permanent_outcome(2, 1, "first permanent pair");

    // pairs 0 and 1 time out on the same edge with one spare left
    pair_cfg[0].never_ack = 1;
    pair_cfg[1].never_ack = 1;
    line(0, 1);
    line(1, 1);
    tick(1);
    line(0, 0);
    line(1, 0);
    tick(60);
    check_eq("pair_isolate_o after two pairs turned permanent together", 3'b101,
             8'(vif.pair_isolate) & 8'h7);
    rd(REG_PAIR_STATE, word);
    check_eq("pair 0 state", PAIR_ISOLATED, pair_state_of(word, 0));
    check_eq("pair 1 state", PAIR_FAILED, pair_state_of(word, 1));
    check_eq("pair 2 state", PAIR_ISOLATED, pair_state_of(word, 2));
    wait_pin(0, 10, "safe failure");
    audit_log(4);
  endtask

  task test_rb_ack_never();
    longint fall;
    bring_up();
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 64, 50);
    pair_cfg[0].never_ack = 1;
    pair_trigger[0]++;
    wait_rb_req(0, 1, 20, "rollback request", fall);
    wait_rb_req(0, 0, 60, "rollback timeout", fall);
    check_eq("rollback request length with RB_TIMEOUT 50", 50, fall - pair_req_rise_edge[0]);
    check_permanent_outcome(0, NUM_PAIRS > 1, "rollback acknowledge that never comes");
    check_eq("rollbacks before the timeout", 1, pair_requests[0]);
    audit_log(1);
  endtask

  // a pair acknowledge left high across rst_n
  task test_rb_ack_stuck_reset();
    logic [31:0] word;
    int unsigned requests;
    bring_up();
    host_gaps(0, 0);
    pair_setup(3, NUM_PAIRS - 1, 64, 60);
    pair_cfg[0].hold_ack = 1;
    pair_cfg[0].rb_latency = 4;
    pair_trigger[0]++;
    tick(30);
    check_eq("pair acknowledge held", 1, vif.rb_ack[0]);
    check_eq("rollback request dropped", 0, vif.rb_req[0]);
    audit_log(1);

    for (int round = 0; round < 2; round++) begin
      reset_block(3);
      pair_setup(3, NUM_PAIRS - 1, 64, 60);
      requests = pair_requests[0];
      pair_trigger[0]++;
      tick(12);
      rd(REG_PAIR_STATE, word);
      check_eq("pair waits for its acknowledge to fall", PAIR_RB_WAIT, pair_state_of(word, 0));
      if (round == 0) begin
        // the wait times out
        for (int n = 0; n < 70; n++) begin
          if (vif.rb_req[0]) begin
            tb_error("rb_req_o rose while the pair acknowledge was held high");
            break;
          end
          tick();
        end
        check_eq("rollbacks with the acknowledge held", requests, pair_requests[0]);
        check_permanent_outcome(0, NUM_PAIRS > 1, "stuck acknowledge");
      end else begin
        // the acknowledge falls and the rollback proceeds
        tick(10);
        pair_cfg[0].hold_ack = 0;
        wait_pair_done(0, 400, "rollback after the acknowledge fell");
        check_eq("rollbacks after the acknowledge fell", requests + 1, pair_requests[0]);
        check_eq("pair_isolate_o after the acknowledge fell", 0, vif.pair_isolate[0]);
      end
      audit_log(1);
    end
  endtask

  // a level-mode recoverable with the longest filter, dropped with the acknowledge or held
  task test_level_recoverable_filter15();
    int unsigned requests;
    logic [31:0] word;
    bring_up();
    host_gaps(0, 0);
    pair_setup(2, NUM_PAIRS - 1, 32);
    set_policy(0, SEV_RECOVERABLE, 0, 0, 15, 1);
    wr(REG_EVENT_EN, 32'h1 << EV_RB_DONE);
    pair_cfg[0].recur = RECUR_LEVEL_DROP;
    pair_cfg[0].rb_latency = 4;
    pair_cfg[0].drop_latency = 3;

    // transient
    pair_trigger[0]++;
    tick(40);
    wait_pair_done(0, 300, "transient level fault");
    check_eq("rollbacks for a transient level fault", 1, pair_requests[0]);
    check_eq("pair_isolate_o after a transient level fault", 0, vif.pair_isolate[0]);
    rd(REG_EVENTS, word);
    check_eq("RB_DONE after a transient level fault", 1, word[EV_RB_DONE]);
    measure("level-mode recoverable, filter 15, line dropped with the acknowledge: one rollback, episode ended");

    // persistent
    requests = pair_requests[0];
    pair_cfg[0].recur = RECUR_LEVEL_STUCK;
    pair_trigger[0]++;
    check_permanent_outcome(0, NUM_PAIRS > 1, "persistent level fault");
    check_eq("rollbacks for a persistent level fault", requests + 2, pair_requests[0]);
    pair_clear[0]++;
    measure($sformatf("level-mode recoverable, filter 15, line held: %0d rollbacks, then permanent",
                      pair_requests[0] - requests));
    audit_log(2);
  endtask
