  bit random_on = 0;
  bit in_pop = 0;
  int unsigned random_threads = 0;
  int unsigned random_ops = 0;
  int unsigned random_resets = 0;

  function bit [31:0] random_policy(int variant);
    int unsigned pick;
    bit [1:0] sev;
    pick = $urandom_range(99, 0);
    if (pick < 10) sev = SEV_IGNORE;
    else if (pick < 45) sev = SEV_INTERRUPT;
    else if (pick < 80 - 10 * variant) sev = SEV_RECOVERABLE;
    else sev = SEV_FATAL;
    return policy_word(sev, $urandom_range(NUM_PAIRS - 1, 0), $urandom_range(3, 0),
                       $urandom_range(3, 0) == 0 ? $urandom_range(15, 0) : $urandom_range(2, 0),
                       $urandom_range(1, 0));
  endfunction

  function void random_pairs(int variant);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].rb_latency = $urandom_range(20, 1);
      pair_cfg[p].rb_latency_max = pair_cfg[p].rb_latency + $urandom_range(20, 0);
      pair_cfg[p].drop_latency = $urandom_range(8, 1);
      pair_cfg[p].never_ack = $urandom_range(99, 0) < 4;
      pair_cfg[p].hold_ack = $urandom_range(99, 0) < 3;
      pair_cfg[p].recur = recur_e'($urandom_range(4, 0));
      if ($urandom_range(99, 0) < 3) pair_cfg[p].recur = RECUR_LEVEL_STUCK;
      pair_cfg[p].recur_delay = $urandom_range(30, 1);
      pair_cfg[p].recur_percent = $urandom_range(80, 20);
      pair_cfg[p].pulse_width = $urandom_range(20, 1);
      pair_cfg[p].lines = '0;
      pair_cfg[p].lines[$urandom_range(NUM_FAULTS - 1, 0)] = 1;
      if ($urandom_range(1, 0)) pair_cfg[p].lines[$urandom_range(NUM_FAULTS - 1, 0)] = 1;
      pair_clear[p]++;
    end
    rstc_cfg.ack_latency = $urandom_range(20, 1);
    rstc_cfg.drop_latency = $urandom_range(10, 1);
    rstc_cfg.never_answer = $urandom_range(99, 0) < 5;
    rstc_cfg.hold_high = $urandom_range(99, 0) < 5;
    rstc_cfg.pulse_reset = variant == 1 && $urandom_range(99, 0) < 30;
    rstc_cfg.reset_delay = $urandom_range(10, 1);
    rstc_cfg.reset_width = $urandom_range(4, 1);
    pmic_cfg.ack_delay = $urandom_range(12, 1);
    pmic_cfg.ack_hold = $urandom_range(3, 0) == 0 ? $urandom_range(40, 0) : 0;
  endfunction

  // a raw write whose response the scoreboard judges, with the monitor told of accepted pin settings
  task random_write(logic [11:0] addr, logic [31:0] data, output bit err);
    logic [31:0] rdata;
    bit ok;
    host.transfer(1, addr, data, 4'hF, 3'b001, rdata, err, ok);
    if (!ok) err = 1;
    if (!err)
      case (addr)
        REG_ERR_CFG: pmic_cfg.toggle = data[0];
        REG_ERR_PERIOD: pmic_cfg.half = data[23:0] / 2;
        REG_ERR_MIN: pmic_cfg.min_low = data[23:0];
        default: ;
      endcase
  endtask

  task random_pin_config();
    logic [31:0] state;
    bit err;
    rd(REG_STATE, state);
    if (!state[STATE_ASSERTED_BIT] || state[STATE_RELEASE_BIT]) return;
    random_write(REG_ERR_CFG, $urandom_range(99, 0) < 40, err);
    random_write(REG_ERR_PERIOD, 2 * $urandom_range(24, 1), err);
  endtask

  task random_config(int variant);
    bit err;
    random_pairs(variant);
    for (int i = 0; i < NUM_FAULTS; i++) random_write(REG_POLICY0 + 12'(4 * i), random_policy(variant), err);
    for (int k = 0; k < NUM_PROFILES; k++)
      random_write(REG_ESC_PROF0 + 12'(4 * k),
                   esc_word($urandom_range(4, 0), $urandom_range(3, 0) == 0 ? 0 : $urandom_range(300, 8)), err);
    random_write(REG_CTRL, {30'h0, $urandom_range(99, 0) < 50, $urandom_range(99, 0) < 70}, err);
    random_write(REG_ALARM_TIMEOUT, $urandom_range(400, 20), err);
    random_write(REG_RST_TIMEOUT, $urandom_range(200, 10), err);
    random_write(REG_RB_CFG, rb_cfg_word($urandom_range(7, 1), $urandom_range(NUM_PAIRS - 1, 0)), err);
    random_write(REG_RB_WINDOW, $urandom_range(200, 32), err);
    random_write(REG_RB_TIMEOUT, $urandom_range(300, 20), err);
    random_write(REG_EVENT_EN, $urandom & 32'h1FF, err);
    random_write(REG_ERR_MIN, $urandom_range(30, 0), err);
    random_pin_config();
    random_write(REG_ERR_RELEASE, 0, err);
  endtask

  // pops and overflow clears are left out, so the log audit can count them
  function logic [11:0] random_address();
    int unsigned pick;
    logic [11:0] addr;
    pick = $urandom_range(9, 0);
    case (pick)
      0: addr = 12'(4 * $urandom_range(34, 0));
      1: addr = REG_STATUS0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0));
      2: addr = REG_INJECT0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0));
      3: addr = REG_LEVEL0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0));
      4: addr = REG_POLICY0 + 12'(4 * $urandom_range(NUM_FAULTS - 1, 0));
      5: addr = 12'($urandom_range(4095, 0));
      default: addr = 12'(4 * $urandom_range(34, 0));
    endcase
    if (addr == REG_LOG_POP || addr == REG_LOG_OVERFLOW) addr = REG_STATE;
    return addr;
  endfunction

  task random_op(int variant);
    int unsigned pick;
    logic [31:0] data;
    bit err, ok, valid;
    entry_t entry;
    pick = $urandom_range(999, 0);
    if (pick < 250) begin
      host.transfer(0, random_address(), '0, 4'h0, 3'($urandom_range(7, 0)), data, err,
                              ok);
    end else if (pick < 320) begin
      random_write(REG_STATUS0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0)), $urandom, err);
    end else if (pick < 360) begin
      random_write(REG_EVENTS, $urandom, err);
    end else if (pick < 500) begin
      in_pop = 1;
      pop_entry(valid, entry);
      in_pop = 0;
    end else if (pick < 550) begin
      random_write(REG_ALARM_ACK, $urandom, err);
    end else if (pick < 640) begin
      if (!vif.err_out_n || $urandom_range(3, 0) == 0)
        random_write(REG_ERR_RELEASE, $urandom, err);
    end else if (pick < 710) begin
      random_write(REG_POLICY0 + 12'(4 * $urandom_range(NUM_FAULTS - 1, 0)),
                   $urandom_range(9, 0) == 0 ? $urandom : random_policy(variant), err);
    end else if (pick < 725) begin
      random_write(REG_ESC_PROF0 + 12'(4 * $urandom_range(3, 0)),
                   esc_word($urandom_range(15, 0), $urandom_range(200, 0)), err);
    end else if (pick < 745) begin
      random_write(REG_CTRL, $urandom & 32'h3, err);
    end else if (pick < 775) begin
      case ($urandom_range(5, 0))
        0: random_write(REG_ALARM_TIMEOUT, $urandom_range(300, 0), err);
        1: random_write(REG_RST_TIMEOUT, $urandom_range(200, 0), err);
        2: random_write(REG_RB_WINDOW, $urandom_range(200, 28), err);
        3: random_write(REG_RB_TIMEOUT, $urandom_range(300, 0), err);
        4: random_write(REG_RB_CFG, $urandom & 32'h77, err);
        default: random_write(REG_EVENT_EN, $urandom, err);
      endcase
    end else if (pick < 800) begin
      if ($urandom_range(1, 0)) random_pin_config();
      else random_write(REG_ERR_MIN, $urandom_range(40, 0), err);
    end else if (pick < 810) begin
      data = '0;
      if ($urandom_range(1, 0)) data[$urandom_range(31, 0)] = 1;
      random_write(REG_INJECT0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0)), data, err);
    end else if (pick < 830 + 20 * (variant == 2)) begin
      case ($urandom_range(4, 0))
        0: random_write(REG_LOCK, $urandom, err);
        1: random_write(REG_KEY, KEY_FIRST, err);
        2: random_write(REG_KEY, KEY_SECOND, err);
        default: begin
          random_write(REG_KEY, KEY_FIRST, err);
          random_write(REG_KEY, KEY_SECOND, err);
        end
      endcase
    end else if (pick < 834) begin
      random_write(REG_TEST, 32'h1 << TEST_MISMATCH_BIT, err);
    end else if (pick < 836) begin
      random_write(REG_TEST, 32'h1 << TEST_PARITY_BIT, err);
    end else if (pick < 850) begin
      random_write(REG_FF_INFO, $urandom, err);
    end else if (pick < 870) begin
      rd(REG_LOG_OVERFLOW, data);
      if (variant == 2 && $urandom_range(1, 0)) begin
        random_write(REG_LOG_OVERFLOW, 0, err);
        overflow_cleared = 1;
      end
    end else if (pick < 885) begin
      host.transfer(1, random_address(), $urandom, 4'($urandom_range(15, 0)),
                              3'($urandom_range(7, 0)), data, err, ok);
    end else if (pick < 895) begin
      random_write(REG_INTFAULT, $urandom, err);
    end else begin
      tick($urandom_range(20, 1));
    end
    random_ops++;
  endtask

  task random_software(int variant);
    int unsigned resets;
    random_threads++;
    resets = reset_count;
    while (random_on) begin
      if (reset_count != resets) begin
        wait (vif.rst_n);
        if (edge_num < 0) at_edge(0);
        resets = reset_count;
        random_config(variant);
      end else begin
        random_op(variant);
      end
    end
    random_threads--;
  endtask

  task random_faults(int variant);
    int unsigned pick, i, width;
    random_threads++;
    while (random_on) begin
      pick = $urandom_range(99, 0);
      if (pick < 50) tick($urandom_range(30 - 10 * variant, 1));
      else if (pick < 72) begin
        i = $urandom_range(NUM_FAULTS - 1, 0);
        line(i, !vif.stim_fault[i]);
        tick();
      end else if (pick < 80) begin
        i = $urandom_range(NUM_FAULTS - 1, 0);
        width = $urandom_range(20, 1);
        line(i, 1);
        tick(width);
        line(i, 0);
      end else if (pick < 85 + 5 * variant) begin
        for (int n = $urandom_range(40, 2); n > 0; n--) line($urandom_range(NUM_FAULTS - 1, 0), 1);
        tick($urandom_range(3, 1));
        vif.stim_fault = '0;
      end else if (pick < 95) begin
        pair_trigger[$urandom_range(NUM_PAIRS - 1, 0)]++;
        tick();
      end else begin
        vif.stim_fault = '0;
        tick();
      end
    end
    vif.stim_fault = '0;
    random_threads--;
  endtask

  task random_reset_driver(int variant);
    random_threads++;
    while (random_on) begin
      tick($urandom_range(9000 - 2000 * variant, 3000 - 1000 * variant));
      if (!random_on) break;
      while (in_pop) tick();
      #($urandom_range(4, 1));
      vif.tb_rst_n = 0;
      random_resets++;
      if ($urandom_range(1, 0)) random_pairs(variant);
      tick($urandom_range(4, 1));
      vif.tb_rst_n = 1;
    end
    random_threads--;
  endtask

  task test_random_mix(int variant);
    int unsigned cycles;
    cycles = 60000;
    void'($value$plusargs("CYCLES=%d", cycles));
    process::self().srandom(seed * 7919 + variant * 104729);
    reset_block(4);
    random_pairs(variant);
    random_config(variant);
    random_on = 1;
    fork
      random_faults(variant);
      random_software(variant);
      random_reset_driver(variant);
    join_none
    tick(cycles);
    random_on = 0;
    while (random_threads != 0) tick();

    // quiet down before the log audit
    rstc_cfg.pulse_reset = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pair_cfg[p].recur = RECUR_NONE;
      pair_cfg[p].hold_ack = 0;
      pair_cfg[p].never_ack = 0;
      pair_clear[p]++;
    end
    vif.stim_fault = '0;
    while (!vif.rst_n) tick();
    tick(20);
    unlock();
    for (int k = 0; k < STATUS_WORDS; k++) wr(REG_INJECT0 + 12'(4 * k), 0);
    measure($sformatf("%0d software operations, %0d resets from the testbench, %0d from the reset controller, %0d pin releases checked by the monitor",
                      random_ops, random_resets, rstc_resets, pmic_releases));
    audit_log(-1, 2 * NUM_FAULTS + 400);
  endtask
