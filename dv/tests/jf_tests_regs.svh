  // raw transfers with chosen strobes and protection
  task wr_raw(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, logic [2:0] prot,
                        bit expect_err);
    logic [31:0] rdata;
    bit err, ok;
    host.transfer(1, addr, data, strb, prot, rdata, err, ok);
    if (ok && err != expect_err)
      tb_error($sformatf("apb write 0x%03h strb %b prot %b pslverr expected %0d seen %0d", addr,
                         strb, prot, expect_err, err));
  endtask

  task rd_raw(logic [11:0] addr, logic [2:0] prot, bit expect_err,
                        output logic [31:0] data);
    bit err, ok;
    host.transfer(0, addr, '0, 4'h0, prot, data, err, ok);
    if (ok && err != expect_err)
      tb_error($sformatf("apb read 0x%03h prot %b pslverr expected %0d seen %0d", addr, prot,
                         expect_err, err));
  endtask

  function logic [31:0] params_value();
    logic [31:0] value;
    value = '0;
    value[9:0] = 10'(NUM_FAULTS);
    value[19:16] = 4'(NUM_PAIRS);
    value[30:24] = 7'(LOG_DEPTH);
    return value;
  endfunction

  task check_reset_values();
    logic [31:0] state;
    rd_check(REG_ID, ID_VALUE);
    rd_check(REG_PARAMS, params_value());
    rd_check(REG_CTRL, 0);
    rd_check(REG_ALARM_TIMEOUT, RST_ALARM_TIMEOUT);
    rd_check(REG_ALARM_ACK, 0);
    rd_check(REG_ERR_CFG, 0);
    rd_check(REG_ERR_PERIOD, RST_ERR_PERIOD);
    rd_check(REG_ERR_MIN, RST_ERR_MIN);
    rd_check(REG_ERR_RELEASE, 0);
    rd_check(REG_RST_TIMEOUT, RST_RST_TIMEOUT);
    rd_check(REG_RB_CFG, RST_RB_CFG);
    rd_check(REG_RB_WINDOW, RST_RB_WINDOW);
    rd_check(REG_RB_TIMEOUT, RST_RB_TIMEOUT);
    rd_check(REG_TEST, 0);
    rd_check(REG_LOCK, 0);
    rd_check(REG_KEY, 0);
    for (int k = 0; k < NUM_PROFILES; k++) rd_check(REG_ESC_PROF0 + 12'(4 * k), 0);
    rd_check(REG_EVENTS, 0);
    rd_check(REG_EVENT_EN, 0);
    rd_check(REG_INTFAULT, 0);
    // asserted, pin low, handshakes idle; the acknowledge flag depends on the monitor
    rd(REG_STATE, state);
    check_eq("STATE after reset", 32'h0000_0002, state & ~(32'h1 << STATE_ACK_SEEN_BIT));
    rd_check(REG_PAIR_STATE, 0);
    rd_check(REG_PAIR_ATTEMPT, 0);
    rd_check(REG_LOG_STATUS, 0);
    rd_check(REG_LOG_OVERFLOW, 0);
    rd_check(REG_LOG_HEAD, 0);
    rd_check(REG_LOG_HEAD_TS_LO, 0);
    rd_check(REG_LOG_HEAD_TS_HI, 0);
    rd_check(REG_LOG_POP, 0);
    rd_check(REG_FF_INFO, 0);
    rd_check(REG_FF_TS_LO, 0);
    rd_check(REG_FF_TS_HI, 0);
    for (int k = 0; k < STATUS_WORDS; k++) begin
      rd_check(REG_STATUS0 + 12'(4 * k), 0);
      rd_check(REG_INJECT0 + 12'(4 * k), 0);
      rd_check(REG_LEVEL0 + 12'(4 * k), 0);
    end
    for (int i = 0; i < NUM_FAULTS; i++) rd_check(REG_POLICY0 + 12'(4 * i), 32'h0001_0003);
  endtask

  task test_reset_values();
    logic [31:0] state;
    reset_block(4);
    host_gaps(0, 0);
    check_reset_values();
    release_pin("release after reset");
    rd(REG_STATE, state);
    check_eq("STATE.ASSERTED after release", 0, state[STATE_ASSERTED_BIT]);
    check_eq("STATE.PIN after release", 1, state[STATE_PIN_BIT]);

    // a second reset brings every value back
    wr(REG_CTRL, 32'h3);
    wr(REG_ALARM_TIMEOUT, 32'h55);
    wr(REG_POLICY0, policy_word(SEV_INTERRUPT, 0, 1, 3, 0));
    wr(REG_EVENT_EN, 32'h1FF);
    wr(REG_LOCK, 0);
    reset_block(2);
    check_reset_values();
    audit_log(0);
  endtask

  task test_apb_rejects();
    logic [31:0] data;
    bit [31:0] policy_bad;
    bring_up();
    host_gaps(0, 2);

    // unmapped and misaligned reads return 0 with an error
    rd_raw(12'h08C, 3'b001, 1, data);
    check_eq("unmapped read data", 0, data);
    rd_raw(12'h0FC, 3'b001, 1, data);
    check_eq("unmapped read data", 0, data);
    rd_raw(12'h001, 3'b001, 1, data);
    check_eq("misaligned read data", 0, data);
    rd_raw(12'h00A, 3'b001, 1, data);
    rd_raw(12'h1C0, 3'b001, 1, data);
    rd_raw(12'h7FC, 3'b001, 1, data);
    if (STATUS_WORDS < 16) begin
      rd_raw(REG_STATUS0 + 12'(4 * STATUS_WORDS), 3'b001, 1, data);
      rd_raw(REG_INJECT0 + 12'(4 * STATUS_WORDS), 3'b001, 1, data);
      rd_raw(REG_LEVEL0 + 12'(4 * STATUS_WORDS), 3'b001, 1, data);
    end
    if (NUM_FAULTS < 512) rd_raw(REG_POLICY0 + 12'(4 * NUM_FAULTS), 3'b001, 1, data);

    // reads are not checked for protection
    rd_raw(REG_ID, 3'b000, 0, data);
    check_eq("unprivileged read of ID", ID_VALUE, data);

    // rejected writes
    wr_rej(12'h08C, 32'h1);
    wr_rej(REG_CTRL + 12'h1, 32'h1);
    wr_rej(REG_ID, 32'h0);
    wr_rej(REG_PARAMS, 32'h0);
    wr_rej(REG_STATE, 32'h0);
    wr_rej(REG_PAIR_STATE, 32'h0);
    wr_rej(REG_LOG_STATUS, 32'h0);
    wr_rej(REG_LOG_HEAD, 32'h0);
    wr_rej(REG_FF_TS_LO, 32'h0);
    wr_rej(REG_LEVEL0, 32'h0);
    wr_raw(REG_CTRL, 32'h1, 4'b0111, 3'b001, 1);
    wr_raw(REG_CTRL, 32'h1, 4'b1111, 3'b000, 1);
    wr_raw(REG_ERR_RELEASE, 32'h0, 4'b0001, 3'b001, 1);
    rd_check(REG_CTRL, 0);
    wr_rej(REG_ALARM_TIMEOUT, 32'h0);
    wr_rej(REG_ALARM_TIMEOUT, 32'h0100_0000);
    wr_rej(REG_RST_TIMEOUT, 32'h0);
    wr_rej(REG_RB_TIMEOUT, 32'h0);
    wr_rej(REG_RB_WINDOW, 32'd31);
    wr_rej(REG_RB_CFG, rb_cfg_word(0, 0));
    if (NUM_PAIRS < 8) wr_rej(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS));
    if (NUM_PAIRS < 8) begin
      policy_bad = policy_word(SEV_FATAL, NUM_PAIRS, 0, 0, 1);
      wr_rej(REG_POLICY0, policy_bad);
    end

    // pin configuration only while asserted
    wr_rej(REG_ERR_CFG, 32'h1);
    wr_rej(REG_ERR_PERIOD, 32'h20);
    rd_check(REG_ALARM_TIMEOUT, RST_ALARM_TIMEOUT);
    rd_check(REG_RST_TIMEOUT, RST_RST_TIMEOUT);
    rd_check(REG_RB_TIMEOUT, RST_RB_TIMEOUT);
    rd_check(REG_RB_WINDOW, RST_RB_WINDOW);
    rd_check(REG_RB_CFG, RST_RB_CFG);
    rd_check(REG_ERR_CFG, 0);
    rd_check(REG_ERR_PERIOD, RST_ERR_PERIOD);
    rd_check(REG_POLICY0, 32'h0001_0003);

    // accepted writes at the edges of each range, reserved bits dropped
    wr(REG_ALARM_TIMEOUT, 32'hFF00_0010);
    rd_check(REG_ALARM_TIMEOUT, 32'h10);
    wr(REG_ALARM_TIMEOUT, 32'h00FF_FFFF);
    rd_check(REG_ALARM_TIMEOUT, 32'h00FF_FFFF);
    wr(REG_RB_WINDOW, 32'd32);
    rd_check(REG_RB_WINDOW, 32'd32);
    wr(REG_RB_CFG, rb_cfg_word(7, NUM_PAIRS - 1));
    rd_check(REG_RB_CFG, rb_cfg_word(7, NUM_PAIRS - 1));
    wr(REG_CTRL, 32'hFFFF_FFF0);
    rd_check(REG_CTRL, 0);
    wr(REG_POLICY0, 32'hFFFE_0000 | policy_word(SEV_INTERRUPT, NUM_PAIRS - 1, 3, 15, 1));
    rd_check(REG_POLICY0, policy_word(SEV_INTERRUPT, NUM_PAIRS - 1, 3, 15, 1));
    wr(REG_POLICY0, 32'h0001_0003);

    // a rejected status clear clears nothing
    line(0, 1);
    tick(8);
    line(0, 0);
    tick(6);
    wr_raw(REG_STATUS0, 32'h1, 4'b0001, 3'b001, 1);
    rd_check(REG_STATUS0, 32'h1, 32'h1);
    wr(REG_STATUS0, 32'h1);
    rd_check(REG_STATUS0, 32'h0, 32'h1);

    // the fault above asserted the pin, so pin configuration is now writable
    wr_rej(REG_ERR_PERIOD, 32'h11);
    wr_rej(REG_ERR_PERIOD, 32'h0);
    wr_rej(REG_ERR_PERIOD, 32'h0100_0000);
    wr(REG_ERR_PERIOD, 32'h00FF_FFFE);
    rd_check(REG_ERR_PERIOD, 32'h00FF_FFFE);
    wr(REG_ERR_PERIOD, 32'h2);
    rd_check(REG_ERR_PERIOD, 32'h2);
    wr(REG_ERR_PERIOD, RST_ERR_PERIOD);
    wr(REG_ERR_CFG, 32'h0);
    release_pin("release after rejects");
    audit_log();
  endtask

  task test_lock_key();
    logic [31:0] events;
    bring_up();
    host_gaps(0, 1);
    wr(REG_EVENT_EN, 32'h1 << EV_LOCK_VIOLATION);
    wr(REG_CTRL, 32'h1);
    rd_check(REG_CTRL, 32'h1);
    wr(REG_LOCK, 32'h0);
    rd_check(REG_LOCK, 32'h1);

    // locked registers reject writes and flag the violation
    wr_rej(REG_CTRL, 32'h3);
    rd_check(REG_CTRL, 32'h1);
    rd(REG_EVENTS, events);
    check_eq("LOCK_VIOLATION after a locked write", 1, events[EV_LOCK_VIOLATION]);
    tick(2);
    check_eq("irq_o with LOCK_VIOLATION enabled", 1, vif.irq);
    wr(REG_EVENTS, 32'h1 << EV_LOCK_VIOLATION);
    rd_check(REG_EVENTS, 32'h0, 32'h1 << EV_LOCK_VIOLATION);
    wr_rej(REG_POLICY0, policy_word(SEV_IGNORE, 0, 0, 0, 0));
    rd_check(REG_POLICY0, 32'h0001_0003);
    wr_rej(REG_ALARM_TIMEOUT, 32'h20);
    wr_rej(REG_EVENT_EN, 32'h0);
    wr_rej(REG_INJECT0, 32'h1);
    wr_rej(REG_ESC_PROF0, 32'h1);
    wr_rej(REG_TEST, 32'h1);
    wr_rej(REG_RB_CFG, rb_cfg_word(2, 0));
    // locked and malformed at once still flags the violation
    wr(REG_EVENTS, 32'h1FF);
    wr_raw(REG_ERR_MIN, 32'h5, 4'b0011, 3'b001, 1);
    rd(REG_EVENTS, events);
    check_eq("LOCK_VIOLATION after a locked malformed write", 1, events[EV_LOCK_VIOLATION]);
    rd_check(REG_INJECT0, 0);
    rd_check(REG_EVENT_EN, 32'h1 << EV_LOCK_VIOLATION);

    // uncovered registers stay writable
    wr(REG_EVENTS, 32'h1FF);
    wr(REG_STATUS0, 32'hFFFF_FFFF);
    wr(REG_ALARM_ACK, 0);
    wr(REG_LOG_POP, 0);
    wr(REG_FF_INFO, 0);
    wr(REG_LOG_OVERFLOW, 0);
    wr(REG_INTFAULT, 32'h7F);
    wr(REG_LOCK, 32'h0);
    rd(REG_EVENTS, events);
    check_eq("no LOCK_VIOLATION from uncovered writes", 0, events[EV_LOCK_VIOLATION]);

    // interrupted key sequences keep the lock
    wr(REG_KEY, KEY_FIRST);
    wr(REG_EVENTS, 32'h1FF);
    wr(REG_KEY, KEY_SECOND);
    wr_rej(REG_CTRL, 32'h0);
    wr(REG_KEY, KEY_FIRST);
    wr_rej(REG_CTRL, 32'h0);
    wr(REG_KEY, KEY_SECOND);
    wr_rej(REG_CTRL, 32'h0);
    wr(REG_KEY, KEY_FIRST);
    wr_raw(REG_KEY, KEY_SECOND, 4'b1111, 3'b000, 1);
    wr(REG_KEY, KEY_SECOND);
    wr_rej(REG_CTRL, 32'h0);
    wr(REG_KEY, KEY_FIRST);
    wr(REG_KEY, 32'h1234_5678);
    wr(REG_KEY, KEY_SECOND);
    wr_rej(REG_CTRL, 32'h0);
    wr(REG_KEY, KEY_SECOND);
    wr_rej(REG_CTRL, 32'h0);
    rd_check(REG_LOCK, 32'h1);

    // reads do not disturb the sequence, and a repeated first key re-arms it
    wr(REG_KEY, KEY_FIRST);
    rd_check(REG_LOCK, 32'h1);
    wr(REG_KEY, KEY_SECOND);
    rd_check(REG_LOCK, 32'h0);
    wr(REG_CTRL, 32'h0);
    rd_check(REG_CTRL, 32'h0);
    wr(REG_LOCK, 32'h0);
    wr(REG_KEY, KEY_FIRST);
    wr(REG_KEY, KEY_FIRST);
    wr(REG_KEY, KEY_SECOND);
    rd_check(REG_LOCK, 32'h0);

    // a lock written with the key armed still locks
    wr(REG_KEY, KEY_FIRST);
    wr(REG_LOCK, 32'h0);
    wr(REG_KEY, KEY_SECOND);
    rd_check(REG_LOCK, 32'h1);
    unlock();
    rd_check(REG_LOCK, 32'h0);

    // back to back without gaps
    host_gaps(0, 0);
    wr(REG_LOCK, 32'h0);
    wr_rej(REG_CTRL, 32'h2);
    unlock();
    wr(REG_CTRL, 32'h2);
    rd_check(REG_CTRL, 32'h2);
    wr(REG_CTRL, 32'h0);
    audit_log(0);
  endtask

  task test_reset_mid_traffic();
    logic [31:0] data;
    int unsigned aborts;
    bring_up();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      set_policy(p, SEV_RECOVERABLE, p, 0, 0, 0);
      pair_cfg[p].lines = '0;
      pair_cfg[p].lines[p] = 1;
      pair_cfg[p].rb_latency = 30;
    end
    set_policy(NUM_PAIRS, SEV_INTERRUPT, 0, 0, 2, 0);
    wr(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS - 1));

    for (int round = 0; round < 4; round++) begin
      host_gaps(0, round % 2);
      start_traffic();
      for (int p = 0; p < NUM_PAIRS; p++) pair_trigger[p]++;
      line(NUM_PAIRS, 1);
      tick(10 + $urandom_range(30, 0));
      aborts = host.aborts;

      // reset in the middle of a transfer, away from the clock edge
      traffic_on = 0;
      #($urandom_range(4, 1));
      vif.tb_rst_n = 0;
      line(NUM_PAIRS, 0);
      tick(1 + round);
      while (host.busy) tick();
      if (host.aborts != aborts + 1)
        tb_error($sformatf("reset in back-to-back traffic aborted %0d transfers, expected 1",
                           host.aborts - aborts));
      check_eq("pready in reset", 0, vif.pready);

      if (round % 2 == 0) begin
        // first sample of psel at edge 0
        vif.tb_rst_n = 1;
        at_edge(-1);
        host_gaps(0, 0);
        host.read(REG_ID, data, 0);
        check_eq("read at edge 0 data", ID_VALUE, data);
        check_eq("read at edge 0 completion edge", 2, last_done());
      end else begin
        // psel already high while the block is in reset
        host_gaps(0, 0);
        fork
          host.write(REG_CTRL, 32'h1, 0);
          begin
            tick(2);
            vif.tb_rst_n = 1;
          end
        join
        check_eq("write taken at edge 0 completion edge", 1, last_done());
        rd_check(REG_CTRL, 32'h1);
        wr(REG_CTRL, 32'h0);
      end
      rd_check(REG_ALARM_TIMEOUT, RST_ALARM_TIMEOUT);
      rd_check(REG_RB_CFG, RST_RB_CFG);
      rd_check(REG_PAIR_STATE, 0);
      rd_check(REG_LOG_STATUS, 0);
      check_eq("rb_req_o after reset", 0, vif.rb_req);
      check_eq("pin after reset", 0, vif.err_out_n);

      // the block works again
      for (int p = 0; p < NUM_PAIRS; p++) set_policy(p, SEV_RECOVERABLE, p, 0, 0, 0);
      set_policy(NUM_PAIRS, SEV_INTERRUPT, 0, 0, 2, 0);
      wr(REG_RB_CFG, rb_cfg_word(3, NUM_PAIRS - 1));
      release_pin("release after reset in traffic");
      tick(40);
    end
    audit_log();
  endtask
