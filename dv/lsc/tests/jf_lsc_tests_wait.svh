  // a cleared write against an unbroken run of reads of normal memory

  localparam int WAIT_READS = 48;

  function bit wait_port_free(longint k);
    if (!meet_sys_port.exists(k - 1)) return 1;
    foreach (meet_sys_accepts[n]) if (meet_sys_accepts[n].e == k) return 1;
    return 0;
  endfunction

  // a request newly placed on the port at [k]
  function bit wait_port_load(longint k, output meet_access_t access);
    if (!meet_sys_port.exists(k) || !wait_port_free(k)) return 0;
    access = meet_sys_port[k];
    return 1;
  endfunction

  task test_write_wait_reads();
    int passed_over;
    passed_over = 0;
    for (int latency = 1; latency <= 3; latency++)
      for (int gap = 0; gap < 4; gap++) write_wait_pass(latency, gap, 100, passed_over);
    for (int n = 0; n < 4; n++) write_wait_pass($urandom_range(3, 1), $urandom_range(3, 0), 60, passed_over);
    if (passed_over == 0) tb_error("testbench: no pass put a read on the port against the released write");
    measure($sformatf("write passed over by a read in %0d of 16 passes, MAX_READS %0d", passed_over,
                      MAX_READS));
  endtask

  // The store is released on r. From r on, the write takes the first free edge unless a read
  // leaves on it, and then the next free edge, whatever the reads behind do.
  task write_wait_pass(int latency, int gap, int ready_percent, inout int passed_over);
    int at, z, reads_between;
    logic [31:0] store_addr;
    longint id, t, r, first_free, second_free, load_edge, limit;
    meet_access_t access;
    bit read_first;
    longint unsigned lost_before;

    bring_up();
    z = meet_zero();
    store_addr = 32'h300;
    sys_cfg.ready_percent = ready_percent;
    sys_cfg.latency_min = latency;
    sys_cfg.latency_max = latency;
    sys_cfg.wlatency_min = 1;
    sys_cfg.wlatency_max = 2;

    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 4; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 1)));
    for (int k = 0; k < 8; k++) put(at, encode_mem(OP_LW, 4 + k % 8, z, REGION_MEM, 32'h800 + 4 * k));
    put(at, encode_mem(OP_SW, 1, z, REGION_MEM, store_addr));
    for (int k = 0; k < gap; k++) put(at, encode_r(OP_ADD, 12, 0, 1));
    for (int k = 0; k < WAIT_READS; k++)
      put(at, encode_mem(OP_LW, 4 + k % 8, z, REGION_MEM, 32'h840 + 4 * k));
    meet_end_program(at);

    meet_clear();
    meet_recording = 1;
    lost_before = model.writes_lost;
    start_program();
    run_to_halt();
    meet_recording = 0;

    id = -1;
    foreach (model.requests[i]) if (model.requests[i].write && model.requests[i].addr == store_addr) id = i;
    if (id < 0) begin
      tb_error("testbench: the store was not taken from M");
      return;
    end
    // the older loads retire first, so the release edge comes from the model's commits
    t = model.requests[id].t;
    r = model.requests[id].released_edge;
    if (r < t + RETIRE_DIST + LAG + 3) begin
      tb_error($sformatf("store taken on %0d released on %0d, before its retire could commit", t, r));
      return;
    end

    // the free edges from the release on, and what took each
    first_free = -1;
    second_free = -1;
    limit = r + 400;
    for (longint k = r; k < limit && second_free < 0; k++) begin
      if (!wait_port_free(k)) continue;
      if (first_free < 0) first_free = k;
      else second_free = k;
    end
    if (second_free < 0) begin
      tb_error("testbench: the port was not free twice after the release");
      return;
    end
    read_first = wait_port_load(first_free, access) && !access.write;
    load_edge = read_first ? second_free : first_free;

    // the write is placed on its edge, and at most one read went ahead of it
    reads_between = 0;
    for (longint k = r; k < limit; k++) begin
      if (!wait_port_load(k, access)) continue;
      if (access.write && access.addr == store_addr) begin
        check_eq($sformatf("edge the store takes the port (latency %0d, gap %0d)", latency, gap),
                 load_edge, k);
        break;
      end
      if (!access.write) reads_between++;
    end
    if (reads_between > 1)
      tb_error($sformatf("%0d reads took the port ahead of the released store", reads_between));
    if (read_first) begin
      passed_over++;
      if (model.writes_lost == lost_before)
        tb_error("the model did not mark the store as passed over");
    end
    check_final_state();
    measure($sformatf("latency %0d, gap %0d, ready %0d%%: released on %0d, %s, on the port at [%0d]",
                      latency, gap, ready_percent, r,
                      read_first ? "passed over once" : "port taken at once", load_edge));
  endtask
