package jf_lsc_e2e_tests_pkg;

  import jf_lsc_tb_pkg::*;
  import jf_lsc_ref_pkg::*;
  import jf_lsc_tests_pkg::*;
  import jf_lsc_e2e_fcu_pkg::jf_lsc_e2e_fcu;
  import jf_lsc_e2e_fcu_pkg::fcu_edge;
  import jf_lsc_e2e_fcu_pkg::PAIR_ACTIVE;
  import jf_lsc_e2e_fcu_pkg::PAIR_ISOLATED;
  import jf_lsc_e2e_fcu_pkg::PAIR_FAILED;

  // what the pair ends with: safe state, both cores, memory and devices
  class jf_lsc_e2e_state;
    logic [31:0] safe[MAX_WORDS];
    logic [31:0] safe_pc;
    logic [31:0] regs[2][MAX_WORDS];
    logic [31:0] pc[2];
    logic [31:0] mem[bit [29:0]];
    int unsigned pops;
    int unsigned counter_reads;
    dev_write_t dev_writes[$];
  endclass

  class jf_lsc_e2e_tests extends jf_lsc_tests;

    virtual jf_lsc_tb_if fcu_vif;
    jf_lsc_e2e_fcu fcu;
    int NUM_PAIRS;
    int window = 96;

    // core registers, copied by the top on request
    bit snap_request = 0;
    logic [31:0] core_regs[2][MAX_WORDS];
    logic [31:0] core_pc[2];

    // jf_lsc side of the episodes since the last bring-up
    int ack_rises = 0;
    int mismatch_rises = 0;
    bit e2e_last_ack = 0;
    bit e2e_last_mismatch = 0;
    longint unsigned freezes_base = 0;

    function new(virtual jf_lsc_tb_if vif, virtual jf_lsc_tb_if fcu_vif, jf_lsc_apb_host host,
                 jf_lsc_ref_model model, jf_lsc_e2e_fcu fcu, int num_pairs, int lag,
                 int state_words, int misc_w, int in_w, int store_depth, int retire_dist,
                 int max_reads);
      super.new(vif, host, model, lag, state_words, misc_w, in_w, store_depth, retire_dist,
                max_reads);
      this.fcu_vif = fcu_vif;
      this.fcu = fcu;
      NUM_PAIRS = num_pairs;
    endfunction

    function void e2e_edge(sample_t s);
      if (s.rb_ack && !e2e_last_ack) ack_rises++;
      if (s.mismatch && !e2e_last_mismatch) mismatch_rises++;
      e2e_last_ack = s.rb_ack;
      e2e_last_mismatch = s.mismatch;
    endfunction

    task fcu_tick(int n = 1);
      repeat (n) @(negedge fcu_vif.clk);
    endtask

    task fcu_reset_block(int low_cycles);
      @(negedge fcu_vif.clk);
      fcu_vif.rst_n = 0;
      fcu_tick(low_cycles);
      fcu_vif.rst_n = 1;
      while (fcu_edge < 0) fcu_tick();
    endtask

    // Both blocks reset together, the FCU programmed and its pin released, and the device
    // regions set. The system keeps its settings and loses its contents once jf_lsc is out of
    // reset, because flops that power up without a reset edge drive the system port until the
    // first clock edge.
    task bring_up_pair(int retry_limit, int spare_budget);
      fork
        reset_block(4);
        fcu_reset_block(5);
      join
      sys_reset_contents();
      fcu.program_lines(retry_limit, spare_budget, window);
      fcu.release_pin();
      config_devices();
      ack_rises = 0;
      mismatch_rises = 0;
      freezes_base = model.freezes;
      fcu.occurrences = 0;
      fcu.requests = 0;
      fcu.completions = 0;
      fcu.episodes_ended = 0;
      fcu.request_edges.delete();
    endtask

    function void e2e_program(int length, int device_percent);
      prog_cfg_t c;
      c = default_program();
      c.length = length;
      c.device_percent = device_percent;
      make_program(c);
    endfunction

    task take_state(output jf_lsc_e2e_state st);
      st = new();
      snap_request = 1;
      for (int n = 0; n < 4 && snap_request; n++) tick();
      if (snap_request) tb_error("testbench: the core registers were not copied");
      st.regs = core_regs;
      st.pc = core_pc;
      st.safe = model.safe;
      st.safe_pc = model.safe_pc;
      st.mem = sys_mem;
      st.pops = dev0_pops;
      st.counter_reads = dev1_reads;
      foreach (dev_log[k])
        if (k >= dev_log_base && dev_log[k].addr != IRQ_ACK_ADDR)
          st.dev_writes.push_back(dev_log[k]);
    endtask

    function void compare_words(string what, logic [31:0] expected, logic [31:0] seen);
      if (expected !== seen)
        tb_error($sformatf("%s is 0x%08h, expected 0x%08h", what, seen, expected));
    endfunction

    function void compare_memory(string what, logic [31:0] expected[bit [29:0]],
                                 logic [31:0] seen[bit [29:0]]);
      logic [31:0] value, byte_addr;
      foreach (expected[a]) begin
        value = seen.exists(a) ? seen[a] : initial_word(a);
        byte_addr = {a, 2'b00};
        if (value !== expected[a])
          tb_error($sformatf(
                   "%s: 0x%08h holds 0x%08h, expected 0x%08h", what, byte_addr, value, expected[a]
                   ));
      end
      foreach (seen[a]) begin
        byte_addr = {a, 2'b00};
        if (!expected.exists(a) && seen[a] !== initial_word(a))
          tb_error($sformatf(
                   "%s: 0x%08h written to 0x%08h, never written in the reference",
                   what,
                   byte_addr,
                   seen[a]
                   ));
      end
    endfunction

    function void compare_devices(string what, dev_write_t expected[$], dev_write_t seen[$]);
      check_eq($sformatf("%s: device writes", what), expected.size(), seen.size());
      foreach (seen[k]) begin
        if (k >= expected.size()) break;
        if (seen[k].addr !== expected[k].addr || seen[k].data !== expected[k].data ||
            seen[k].strb !== expected[k].strb)
          tb_error($sformatf(
                   "%s: device write %0d to 0x%08h data 0x%08h, expected 0x%08h data 0x%08h",
                   what,
                   k,
                   seen[k].addr,
                   seen[k].data,
                   expected[k].addr,
                   expected[k].data
                   ));
      end
    endfunction

    // a finished program against the interpreter, in the safe state and in both cores
    function void check_against_iss(jf_lsc_e2e_state st, string what);
      for (int k = 0; k < SW; k++) begin
        compare_words($sformatf("%s: safe word %0d", what, k), iss.regs[k], st.safe[k]);
        for (int c = 0; c < 2; c++)
        compare_words($sformatf("%s: word %0d of core %0d", what, k, c), iss.regs[k],
                      st.regs[c][k]);
      end
      compare_words($sformatf("%s: safe pc", what), iss.pc, st.safe_pc);
      for (int c = 0; c < 2; c++)
      compare_words($sformatf("%s: pc of core %0d", what, c), iss.pc, st.pc[c]);
      compare_memory(what, iss.mem, st.mem);
      check_eq($sformatf("%s: device pops", what), iss.pops, st.pops);
      check_eq($sformatf("%s: device counter reads", what), iss.counter_reads, st.counter_reads);
      compare_devices(what, iss.dev_writes, st.dev_writes);
    endfunction

    function void check_same(jf_lsc_e2e_state expected, jf_lsc_e2e_state seen, string what);
      for (int k = 0; k < SW; k++) begin
        compare_words($sformatf("%s: safe word %0d", what, k), expected.safe[k], seen.safe[k]);
        for (int c = 0; c < 2; c++)
        compare_words($sformatf("%s: word %0d of core %0d", what, k, c), expected.regs[c][k],
                      seen.regs[c][k]);
      end
      compare_words($sformatf("%s: safe pc", what), expected.safe_pc, seen.safe_pc);
      for (int c = 0; c < 2; c++)
      compare_words($sformatf("%s: pc of core %0d", what, c), expected.pc[c], seen.pc[c]);
      compare_memory(what, expected.mem, seen.mem);
      check_eq($sformatf("%s: device pops", what), expected.pops, seen.pops);
      check_eq($sformatf("%s: device counter reads", what), expected.counter_reads,
               seen.counter_reads);
      compare_devices(what, expected.dev_writes, seen.dev_writes);
    endfunction

    // A pair taken out of service holds the state of the fault-free run after its last clean
    // retire: the interpreter is stepped until its PC and words meet the safe state, and the
    // memory and devices must then agree. A device read whose replay is held has reached the
    // device once without retiring.
    function void check_prefix(jf_lsc_e2e_state st);
      jf_lsc_iss walk;
      bit found, same;
      longint unsigned steps;
      int unsigned extra_pops, extra_counts;
      walk  = new(SW, boot_pc, sys_cfg.read_errors);
      found = 0;
      for (steps = 0; steps < 200000 && !found; steps++) begin
        walk.run(steps);
        same = walk.pc == st.safe_pc;
        for (int k = 0; k < SW && same; k++) same = walk.regs[k] === st.safe[k];
        found = same;
        if (walk.halted && !found) break;
      end
      if (!found) begin
        tb_error($sformatf("safe state (pc 0x%08h) is no state of the fault-free run", st.safe_pc));
        return;
      end
      extra_pops   = 0;
      extra_counts = 0;
      if (model.replay_held) begin
        if (in_region(model.replay_addr, DEV0_BASE, DEV_MASK)) extra_pops = 1;
        else extra_counts = 1;
      end
      compare_memory("memory at the last clean retire", walk.mem, st.mem);
      check_eq("device pops at the last clean retire", walk.pops + extra_pops, st.pops);
      check_eq("device counter reads at the last clean retire", walk.counter_reads + extra_counts,
               st.counter_reads);
      compare_devices("devices at the last clean retire", walk.dev_writes, st.dev_writes);
      measure($sformatf(
              "safe state equal to the fault-free run after %0d instructions, pc 0x%08h",
              walk.steps,
              st.safe_pc
              ));
    endfunction

    // a one-cycle flip of one output of one core, once the pair compares every cycle
    task inject_transient(output int copy, output int flip_bit);
      wait_running();
      copy = $urandom_range(1, 0);
      flip_bit = $urandom_range(CMP_W - 1, 0);
      fault[copy].out_edge = next_edge() + 1;
      fault[copy].out_bit = flip_bit;
      fault[copy].out_cycles = 1;
    endtask

    task wait_episode_end(int ended, int max_cycles);
      int n;
      for (n = 0; n < max_cycles && !(fcu.episodes_ended >= ended && fcu.state == PAIR_ACTIVE); n++)
        tick();
      if (n == max_cycles)
        tb_error($sformatf(
                 "FCU episode not ended in %0d cycles (pair state %0d)", max_cycles, fcu.state));
    endtask

    task wait_bus_quiet();
      for (int n = 0; n < 4000 && (sys_pending != 0 || model.writes_in_flight() != 0); n++) tick();
      tick(20);
    endtask

    // A transient fault in one core, recovered by one rollback. The FCU logs one occurrence,
    // runs one handshake and ends the episode back in ACTIVE.
    task test_e2e_transient();
      jf_lsc_e2e_state clean, faulty;
      int copy, flip_bit;
      bring_up_pair(3, 0);
      random_system($urandom_range(1, 0));
      e2e_program(300, 6);
      start_program();
      run_to_halt();
      take_state(clean);
      check_against_iss(clean, "fault-free run");
      check_eq("FCU occurrences in the fault-free run", 0, fcu.occurrences);
      fcu.check_registers(1);

      bring_up_pair(3, 0);
      start_program();
      tick($urandom_range(150, 30));
      inject_transient(copy, flip_bit);
      wait_episode_end(1, 20000);
      run_to_halt();
      take_state(faulty);
      check_same(clean, faulty, "after the transient");
      check_against_iss(faulty, "after the transient");

      check_eq("FCU occurrences", 1, fcu.occurrences);
      check_eq("FCU rollback requests", 1, fcu.requests);
      check_eq("FCU handshakes completed", 1, fcu.completions);
      check_eq("jf_lsc freezes", 1, model.freezes - freezes_base);
      check_eq("mismatch_o rises", 1, mismatch_rises);
      check_eq("rb_ack_o rises", 1, ack_rises);
      rd_check(LSC_REG_MISMATCH_COUNT, 1);
      rd_check(LSC_REG_STATUS, {29'h0, ST_RUN}, 32'h7);
      fcu.check_registers(1);
      measure($sformatf(
              "copy %0d bit %0d flipped, rb_req_o rose on FCU edge %0d, episode ended",
              copy,
              flip_bit,
              fcu.last_rb_req_rise
              ));
    endtask

    // A fault that comes back after every restart, until the FCU gives up after its retry
    // limit and isolates the pair (spare budget 1) or fails it (spare budget 0).
    localparam int RETRY_LIMIT = 3;

    task recurring_run(int spare_budget);
      jf_lsc_e2e_state st;
      int copy;
      int unsigned applied[2];
      bring_up_pair(RETRY_LIMIT, spare_budget);
      applied = faults_applied;
      random_system(0);
      e2e_program(500, 4);
      start_program();
      tick(60);
      copy = $urandom_range(1, 0);
      fault[copy].ret_pc = trace_pc(model.commits + 20);
      fault[copy].ret_bit = CMP_RET_DATA_LSB + $urandom_range(31, 0);
      fault[copy].ret_left = 1000;
      for (int n = 0; n < 40000; n++) begin
        if (fcu.state == (spare_budget > 0 ? PAIR_ISOLATED : PAIR_FAILED)) break;
        tick();
      end
      tick(200);
      fault_clear();
      wait_bus_quiet();

      check_eq("FCU occurrences", RETRY_LIMIT + 1, fcu.occurrences);
      check_eq("FCU rollback requests", RETRY_LIMIT, fcu.requests);
      check_eq("jf_lsc freezes", RETRY_LIMIT + 1, model.freezes - freezes_base);
      check_eq("mismatch_o rises", RETRY_LIMIT + 1, mismatch_rises);
      check_eq("rb_ack_o rises", RETRY_LIMIT, ack_rises);
      check_eq("faults applied", RETRY_LIMIT + 1, faults_applied[copy] - applied[copy]);
      rd_check(LSC_REG_MISMATCH_COUNT, RETRY_LIMIT + 1);
      take_state(st);
      check_prefix(st);
      if (spare_budget > 0) begin
        check_eq("FCU pair state", PAIR_ISOLATED, fcu.state);
        check_eq("jf_lsc state", ST_ISOLATED, model.state);
        rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
        if (vif.mismatch || vif.rb_ack) tb_error("mismatch_o or rb_ack_o high in ISOLATED");
        measure($sformatf(
                "isolated on FCU edge %0d after %0d rollbacks", fcu.isolate_edge, fcu.requests));
      end else begin
        check_eq("FCU pair state", PAIR_FAILED, fcu.state);
        check_eq("jf_lsc state", ST_FROZEN, model.state);
        rd_check(LSC_REG_STATUS, {29'h0, ST_FROZEN}, 32'h7);
        if (!vif.mismatch) tb_error("mismatch_o low while the pair waits FROZEN");
        if (fcu.pin_level()) tb_error("err_out_n_o high after the no-spare outcome");
        check_eq("pin fall, FAILED edge + 3", fcu.failed_edge + 3, fcu.pin_low_edge);
        measure(
            $sformatf(
            "FAILED on FCU edge %0d, err_out_n_o low from %0d", fcu.failed_edge, fcu.pin_low_edge));
      end
      fcu.check_registers(1);
    endtask

    task test_e2e_recurring();
      if (NUM_PAIRS < 2) begin
        tb_error("a spare budget of 1 is out of range with one pair, this test needs two");
        return;
      end
      recurring_run(1);
    endtask

    task test_e2e_no_spare();
      recurring_run(0);
    endtask

    // FCU reset with the first APB access on edge 0: the policy write is held through the reset
    // and completes on edge 1.
    task fcu_reset_first_access(int low_cycles);
      bit written;
      longint done_edge;
      @(negedge fcu_vif.clk);
      fcu_vif.rst_n = 0;
      fcu_tick(2);
      written = 0;
      fork
        begin
          fcu.program_mismatch_line();
          done_edge = fcu_edge;
          written   = 1;
        end
      join_none
      fcu_tick(low_cycles);
      fcu.occurrences = 0;
      fcu.request_edges.delete();
      fcu.episodes_ended = 0;
      fcu_vif.rst_n = 1;
      for (int n = 0; n < 20 && !written; n++) fcu_tick();
      if (!written) tb_error("FCU write held through its reset never completed");
      check_eq("FCU write held through its reset completes on edge", 1, done_edge);
      fcu.program_lines(RETRY_LIMIT, 0, window);
    endtask

    task test_e2e_fcu_reset();
      jf_lsc_e2e_state clean, faulty;
      int copy, flip_bit, variant;
      string phase;
      bring_up_pair(RETRY_LIMIT, 0);
      random_system(0);
      e2e_program(400, 6);
      start_program();
      run_to_halt();
      take_state(clean);
      check_against_iss(clean, "fault-free run");

      bring_up_pair(RETRY_LIMIT, 0);
      start_program();

      // the FCU reset while jf_lsc restores or acknowledges: rb_req_i falls, the pair restarts
      tick($urandom_range(80, 20));
      inject_transient(copy, flip_bit);
      variant = $urandom_range(1, 0);
      if (variant == 0) begin
        wait_state(ST_RESTORE, 2000, "rollback");
        tick($urandom_range(SW, 0));
      end else begin
        for (int n = 0; n < 2000 && !vif.rb_ack; n++) tick();
        if (!vif.rb_ack) tb_error("rb_ack_o never rose");
      end
      check_eq("FCU rollback requests before its reset", 1, fcu.requests);
      fcu_reset_first_access($urandom_range(4, 1));
      wait_state(ST_RUN, SW + 200, "restart after the FCU reset");
      check_eq("rb_ack_o rises", 1, ack_rises);
      phase = "acknowledges";
      if (variant == 0) phase = "restores";
      measure($sformatf(
              "FCU reset while jf_lsc %s, jf_lsc restarted on edge %0d", phase, model.run_edge));

      // the FCU reset while mismatch_o waits: the first access makes it a recoverable occurrence
      tick($urandom_range(60, 10));
      inject_transient(copy, flip_bit);
      for (int n = 0; n < 200 && !vif.mismatch; n++) tick();
      if (!vif.mismatch) tb_error("mismatch_o never rose");
      fcu_reset_first_access($urandom_range(4, 1));
      wait_episode_end(1, 20000);
      if (fcu.request_edges.size() == 0 || fcu.request_edges[0] != 4)
        tb_error(
            $sformatf(
            "rb_req_o rose on FCU edges %p after the reset, expected on edge 4", fcu.request_edges
            ));
      run_to_halt();
      take_state(faulty);
      check_same(clean, faulty, "after the FCU resets");
      check_against_iss(faulty, "after the FCU resets");

      check_eq("jf_lsc freezes", 2, model.freezes - freezes_base);
      check_eq("mismatch_o rises", 2, mismatch_rises);
      check_eq("rb_ack_o rises", 2, ack_rises);
      rd_check(LSC_REG_MISMATCH_COUNT, 2);
      rd_check(LSC_REG_STATUS, {29'h0, ST_RUN}, 32'h7);
      check_eq("FCU occurrences after its last reset", 1, fcu.occurrences);
      fcu.check_registers(0);
    endtask

    task main_e2e();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      process::self().srandom(seed);
      memory_seed = mix32(seed);
      #1;
      $display("test %s seed %0d, jf_lsc LAG %0d STATE_WORDS %0d, Jackfish-FCU with %0d pairs",
               test_name, seed, LAG, SW, NUM_PAIRS);
      case (test_name)
        "e2e_transient": test_e2e_transient();
        "e2e_recurring": test_e2e_recurring();
        "e2e_no_spare": test_e2e_no_spare();
        "e2e_fcu_reset": test_e2e_fcu_reset();
        default: tb_error($sformatf("unknown test '%s'", test_name));
      endcase
      finish_test();
    endtask

  endclass

endpackage
