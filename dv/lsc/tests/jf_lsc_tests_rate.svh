  // straight bursts of one kind of access, every one to its own word
  localparam int BURST = 300;
  localparam int SKIP = 30;
  localparam int READ_LATENCY = 2;

  function void make_burst(int kind);
    int at, zero_reg, words;
    prog.delete();
    zero_reg = zero_index(SW);
    words = zero_reg;
    at = int'(boot_pc >> 2);
    for (int k = 0; k < words; k++) put(at, encode_i(OP_LUI, k, zero_reg, $urandom_range(65535, 0)));
    for (int k = 0; k < BURST; k++) begin
      case (kind)
        0: put(at, encode_mem(OP_SW, k % words, zero_reg, REGION_MEM, 4 * k));
        1: put(at, encode_mem(OP_LW, k % words, zero_reg, REGION_MEM, 4 * k));
        default:
        if (k % 2 == 0) put(at, encode_mem(OP_SW, k % words, zero_reg, REGION_MEM, 4 * (k / 2)));
        else put(at, encode_mem(OP_LW, k % words, zero_reg, REGION_MEM, 32'h800 + 4 * (k / 2)));
      endcase
    end
    put(at, {OP_HALT, 28'h0});
    halt_pc = 32'(at - 1) << 2;
  endfunction

  // steady rate over the middle of a list of edges
  function real rate_of(longint edges[$]);
    int first, last;
    if (edges.size() < 2 * SKIP + 10) return 0.0;
    first = SKIP;
    last = edges.size() - SKIP;
    return real'(last - first) / real'(edges[last] - edges[first]);
  endfunction

  task run_burst(int kind, int ready_percent);
    reset_block(2);
    config_devices();
    sys_cfg.ready_percent = ready_percent;
    sys_cfg.latency_min = READ_LATENCY;
    sys_cfg.latency_max = READ_LATENCY;
    sys_cfg.wlatency_min = 1;
    sys_cfg.wlatency_max = 3;
    make_burst(kind);
    start_program();
    clear_counters();
    accept_edges.delete();
    write_edges.delete();
    read_edges.delete();
    run_to_halt();
  endtask

  // writes at min(1, STORE_DEPTH / (RETIRE_DIST + LAG + 3)) per cycle
  task test_throughput_writes();
    real target, rate, ready;
    bring_up();
    target = real'(STORE_DEPTH) / real'(RETIRE_DIST + LAG + 3);
    if (target > 1.0) target = 1.0;
    if (model.break_kind == "rate") target += 0.1;

    run_burst(0, 100);
    rate = rate_of(write_edges);
    measure($sformatf("write burst, system always ready: %0.3f writes per cycle, target %0.3f", rate,
                      target));
    if (rate < target - 0.02)
      tb_error($sformatf("write rate %0.3f below the target %0.3f", rate, target));
    check_final_state();

    run_burst(0, 70);
    rate = rate_of(write_edges);
    ready = real'(ready_cycles) / real'(observed_edges);
    measure($sformatf("write burst, system ready %0.2f of cycles: %0.3f writes per cycle, %0d ready cycles left unused with a write released",
                      ready, rate, wasted_ready));
    if (wasted_ready > BURST / 50)
      tb_error($sformatf("%0d cycles with the system ready, the port empty and a released write waiting",
                         wasted_ready));
    if (rate < 0.9 * (target < ready ? target : ready))
      tb_error($sformatf("write rate %0.3f under backpressure, below 0.9 of %0.3f", rate,
                         target < ready ? target : ready));
    check_final_state();
  endtask

  // one request per cycle with no same-word hold
  task test_throughput_reads();
    real rate, ready, target;
    bring_up();
    target = real'(STORE_DEPTH) / real'(RETIRE_DIST + LAG + 3);

    run_burst(1, 100);
    rate = rate_of(accept_edges);
    if (model.break_kind == "rate") rate -= 0.5;
    measure($sformatf("read burst, system always ready, latency 2: %0.3f requests per cycle, MAX_READS %0d",
                      rate, MAX_READS));
    if (MAX_READS >= 4 && rate < 0.98)
      tb_error($sformatf("read requests accepted at %0.3f per cycle, one expected", rate));
    check_final_state();

    run_burst(1, 70);
    rate = rate_of(read_edges);
    ready = real'(ready_cycles) / real'(observed_edges);
    measure($sformatf("read burst, system ready %0.2f of cycles: %0.3f reads per cycle, port empty %0d cycles with a read waiting",
                      ready, rate, idle_port));
    if (idle_port > BURST / 50)
      tb_error($sformatf("system port empty for %0d cycles with a read waiting", idle_port));
    if (MAX_READS >= 4 && rate < 0.9 * ready)
      tb_error($sformatf("read rate %0.3f under backpressure, below 0.9 of %0.3f", rate, ready));
    check_final_state();

    // the port takes one request per cycle, so it is never empty while one is waiting
    run_burst(2, 100);
    rate = rate_of(accept_edges);
    target = alternating_target(1.0);
    measure($sformatf("alternating reads and writes, system always ready: %0.3f requests per cycle, target %0.3f, port empty %0d cycles with a request waiting",
                      rate, target, idle_port));
    if (idle_port > BURST / 50)
      tb_error($sformatf("system port empty for %0d cycles with a request waiting", idle_port));
    if (rate < 0.99 * target)
      tb_error($sformatf("alternating requests accepted at %0.3f per cycle, target %0.3f", rate,
                         target));
    check_final_state();

    run_burst(2, 70);
    rate = rate_of(accept_edges);
    ready = real'(ready_cycles) / real'(observed_edges);
    target = alternating_target(ready);
    measure($sformatf("alternating reads and writes, system ready %0.2f of cycles: %0.3f requests per cycle, target %0.3f, port empty %0d cycles with a request waiting",
                      ready, rate, target, idle_port));
    if (idle_port > BURST / 50)
      tb_error($sformatf("system port empty for %0d cycles with a request waiting", idle_port));
    if (rate < 0.9 * target)
      tb_error($sformatf("alternating requests under backpressure at %0.3f per cycle, below 0.9 of %0.3f",
                         rate, target));
    check_final_state();
  endtask

  // Requests per cycle of alternating reads and writes with the system ready in a fraction of
  // cycles. A read holds its slot of the read limit for about 1 / ready cycles on the port plus
  // the read latency. With MAX_READS 1 the next read also waits, with probability
  // (1 - ready)^latency, for the write issued between the two to be taken.
  function real alternating_target(real ready);
    real target, writes, wait_port, period;

    // one request per ready cycle, and two per write the queue allows
    target = ready;
    writes = real'(STORE_DEPTH) / real'(RETIRE_DIST + LAG + 3);
    if (writes < 1.0) target = target < 2.0 * writes ? target : 2.0 * writes;

    // two per read the limit allows
    wait_port = 1.0 / ready;
    if (MAX_READS == 1) period = wait_port + READ_LATENCY + (1.0 - ready) ** READ_LATENCY / ready;
    else period = (wait_port + READ_LATENCY) / MAX_READS;
    if (2.0 / period < target) target = 2.0 / period;
    return target;
  endfunction
