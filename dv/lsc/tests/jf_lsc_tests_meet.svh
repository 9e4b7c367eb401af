  // collision cases and races of the recovery and bus paths

  typedef struct {
    longint e;
    bit write;
    logic [31:0] addr;
  } meet_access_t;

  typedef struct {
    bit valid;
    bit pc;
    logic [5:0] idx;
    logic [31:0] data;
    bit same;
  } meet_beat_t;

  // port history, recorded while meet_recording is set
  bit meet_recording = 0;
  meet_access_t meet_core_accepts[$];
  meet_access_t meet_sys_accepts[$];
  meet_access_t meet_sys_port[longint];
  longint meet_responses[$];
  meet_beat_t meet_beats[longint];
  bit meet_ready[longint];
  longint meet_run_rises[$];
  longint meet_run_falls[$];
  longint meet_ack_rises[$];
  longint meet_mismatch_rises[$];
  longint meet_mismatch_falls[$];
  bit meet_last_run = 0;
  bit meet_last_ack = 0;
  bit meet_last_mismatch = 0;

  // a safe-state bit flipped by the testbench top between edge upset_edge and the next
  bit upset_pending = 0;
  longint upset_edge = -1000;
  int upset_word = 0;
  int upset_bit = 0;
  longint upset_done = -1000;

  // first edge at which the committed PC took each value
  longint meet_pc_edges[logic [31:0]];
  bit meet_watching = 0;

  function void meet_clear();
    meet_core_accepts.delete();
    meet_sys_accepts.delete();
    meet_sys_port.delete();
    meet_responses.delete();
    meet_beats.delete();
    meet_ready.delete();
    meet_run_rises.delete();
    meet_run_falls.delete();
    meet_ack_rises.delete();
    meet_mismatch_rises.delete();
    meet_mismatch_falls.delete();
  endfunction

  // values sampled at edge e are the outputs of cycle e - 1
  function void meet_hook(sample_t s);
    longint e;
    e = edge_num + 1;
    if (!meet_recording) begin
      meet_last_run = s.m_run;
      meet_last_ack = s.rb_ack;
      meet_last_mismatch = s.mismatch;
      return;
    end
    if (s.m_vec[CMP_REQ_VALID] && s.m_req_ready)
      meet_core_accepts.push_back('{e, s.m_vec[CMP_REQ_WRITE], s.m_vec[CMP_REQ_ADDR_LSB+:32]});
    if (s.sys_req_valid) meet_sys_port[e-1] = '{e - 1, s.sys_req_write, s.sys_req_addr};
    if (s.sys_req_valid && s.sys_req_ready)
      meet_sys_accepts.push_back('{e, s.sys_req_write, s.sys_req_addr});
    if (s.sys_rsp_valid) meet_responses.push_back(e);
    meet_beats[e-1] = '{s.m_restore_valid, s.m_restore_pc, s.m_restore_idx, s.m_restore_data,
                        s.m_restore_valid == s.c_restore_valid && s.m_restore_pc == s.c_restore_pc &&
                        s.m_restore_idx == s.c_restore_idx && s.m_restore_data == s.c_restore_data};
    meet_ready[e-1] = s.m_req_ready;
    if (s.m_run && !meet_last_run) meet_run_rises.push_back(e - 1);
    if (!s.m_run && meet_last_run) meet_run_falls.push_back(e - 1);
    if (s.rb_ack && !meet_last_ack) meet_ack_rises.push_back(e - 1);
    if (s.mismatch && !meet_last_mismatch) meet_mismatch_rises.push_back(e - 1);
    if (!s.mismatch && meet_last_mismatch) meet_mismatch_falls.push_back(e - 1);
    meet_last_run = s.m_run;
    meet_last_ack = s.rb_ack;
    meet_last_mismatch = s.mismatch;
  endfunction

  task meet_watch_commits();
    logic [31:0] last;
    last = model.safe_pc;
    while (meet_watching) begin
      @(negedge vif.clk);
      if (model.safe_pc !== last && !meet_pc_edges.exists(model.safe_pc))
        meet_pc_edges[model.safe_pc] = model.e;
      last = model.safe_pc;
    end
  endtask

  task meet_wait_commit(logic [31:0] pc, int max_cycles, output longint edge_seen);
    edge_seen = -1;
    for (int n = 0; n < max_cycles && !meet_pc_edges.exists(pc); n++) tick();
    if (meet_pc_edges.exists(pc)) edge_seen = meet_pc_edges[pc];
    else tb_error($sformatf("testbench: the retire before PC 0x%08h never committed", pc));
  endtask

  // The reference model keeps no count of SECDED corrections, so these reads are checked by
  // the test alone: the model's mask for the read is cleared after edge S.
  task meet_read_unmodeled(logic [11:0] addr, output logic [31:0] data);
    logic [31:0] value;
    bit done;
    done = 0;
    fork
      begin
        host.read(addr, value);
        done = 1;
      end
      begin
        for (int n = 0; n < 40 && !done; n++) begin
          @(negedge vif.clk);
          if (model.apb_busy && !model.apb_write && model.apb_addr == addr &&
              model.e == model.apb_start) begin
            model.apb_rmask = 0;
            break;
          end
        end
      end
    join
    data = value;
  endtask

  task meet_flip_safe_word(int word, int code_bit, longint after_edge);
    upset_word = word;
    upset_bit = code_bit;
    upset_edge = after_edge;
    upset_done = -1000;
    upset_pending = 1;
  endtask

  function string meet_signed(int value);
    return value < 0 ? $sformatf("- %0d", -value) : $sformatf("+ %0d", value);
  endfunction

  // hand-written programs, word SW - 1 stays zero
  function int meet_zero();
    return SW - 1;
  endfunction

  function logic [31:0] meet_filler();
    return encode_i(OP_BNE, meet_zero(), meet_zero(), 1);
  endfunction

  function logic [31:0] meet_pc(int position);
    return boot_pc + 32'(4 * position);
  endfunction

  function void meet_end_program(ref int at);
    put(at, {OP_HALT, 28'h0});
    halt_pc = 32'(at - 1) << 2;
  endfunction

  // A scrub read of word k with one flipped bit on edge E, and a clean retire that
  // commits word k on edge E + d. The rollback must restore the committed value.
  localparam int RACE_OTHER_WORD = 100;

  task test_scrub_commit_race();
    int offsets[$] = '{-2, -1, 0, 1, 2, 3, RACE_OTHER_WORD};
    foreach (offsets[n]) scrub_race_pass(offsets[n]);
  endtask

  task scrub_race_pass(int d);
    int k, j, z, at, fill_a, fill_b, code_bit;
    int pos_x, pos_j, pos_y;
    logic [15:0] x_hi, x_lo, y_hi, j_hi;
    logic [31:0] x_value;
    longint cx, cj, cy, e, ws;
    logic [31:0] count, events;
    int expected;
    string race;

    bring_up();
    random_system(0);
    z = meet_zero();
    k = $urandom_range(SW - 2, 0);
    j = (k + 1 + $urandom_range(SW - 3, 0)) % (SW - 1);
    fill_a = SW + 12;
    fill_b = SW + 8;
    x_hi = 16'($urandom());
    x_lo = 16'($urandom());
    y_hi = x_hi ^ 16'($urandom_range(16'hFFFF, 1));
    j_hi = 16'($urandom());

    // word k gets X, then word j, then k gets Y, with retires that write no word between
    prog.delete();
    at = int'(boot_pc >> 2);
    put(at, encode_i(OP_LUI, k, z, x_hi));
    pos_x = at - int'(boot_pc >> 2);
    put(at, encode_i(OP_ADDI, k, k, x_lo));
    for (int n = 0; n < fill_a; n++) put(at, meet_filler());
    pos_j = at - int'(boot_pc >> 2);
    put(at, encode_i(OP_LUI, j, z, j_hi));
    for (int n = 0; n < fill_b; n++) put(at, meet_filler());
    pos_y = at - int'(boot_pc >> 2);
    put(at, encode_i(OP_LUI, k, k, y_hi));
    for (int n = 0; n < 8; n++) put(at, meet_filler());
    meet_end_program(at);

    meet_pc_edges.delete();
    start_program();
    meet_watching = 1;
    fork
      meet_watch_commits();
    join_none

    // commits are one per edge from here, so the later ones are known from the first
    meet_wait_commit(meet_pc(pos_x + 2), 400, cx);
    cj = cx + (pos_j - (pos_x + 1));
    cy = cj + (pos_y - pos_j);
    e = d == RACE_OTHER_WORD ? cj - 1 : cy - d;
    ws = e - 1 - k;
    code_bit = $urandom_range(CODE_W - 1, 0);
    meet_flip_safe_word(k, code_bit, cx + 3);
    write_at(ws, LSC_REG_CTRL, (32'h1 << LSC_CTRL_RUN_BIT) | (32'h1 << LSC_CTRL_SCRUB_EN_BIT));
    run_to_halt();
    meet_watching = 0;
    tick(2);

    if (upset_pending || upset_done != cx + 3)
      tb_error($sformatf("testbench: the flip of word %0d was not applied after edge %0d", k, cx + 3));
    if (!meet_pc_edges.exists(meet_pc(pos_j + 1)) || meet_pc_edges[meet_pc(pos_j+1)] != cj)
      tb_error($sformatf("testbench: word %0d committed off edge %0d, the race was not placed", j, cj));
    if (!meet_pc_edges.exists(meet_pc(pos_y + 1)) || meet_pc_edges[meet_pc(pos_y+1)] != cy)
      tb_error($sformatf("testbench: word %0d committed off edge %0d, the race was not placed", k, cy));

    // the rollback restores Y into word k, checked beat by beat by the model
    check_final_state();
    x_value = {x_hi, 16'h0} + {{16{x_lo[15]}}, x_lo};
    check_eq($sformatf("committed word %0d", k), {y_hi, x_value[15:0]}, model.safe[k]);

    // one correction when the scrub read the flipped word, two when the write-back was
    // dropped for a commit of another word and the next pass read it again
    if (d < 0) expected = 0;
    else if (d == RACE_OTHER_WORD) expected = 2;
    else expected = 1;
    race = $sformatf("commit of word %0d on E %s", k, meet_signed(d));
    if (d == RACE_OTHER_WORD) race = $sformatf("commit of word %0d on E + 1", j);
    meet_read_unmodeled(LSC_REG_ECC_CORRECTED, count);
    check_eq($sformatf("ECC_CORRECTED, %s", race), expected, count);
    meet_read_unmodeled(LSC_REG_IRQ_STATUS, events);
    check_eq("IRQ_STATUS.ECC_CORRECTED", expected > 0, events[EV_ECC_CORRECTED]);

    // with no commit at all the write-back happens, so later passes find the word clean
    if (d == RACE_OTHER_WORD) begin
      meet_flip_safe_word(j, $urandom_range(CODE_W - 1, 0), next_edge() + 1);
      tick(3 * SW + 10);
      meet_read_unmodeled(LSC_REG_ECC_CORRECTED, count);
      check_eq("ECC_CORRECTED after a flip scrubbed with the pair halted", expected + 1, count);
    end
    measure($sformatf("scrub of word %0d bit %0d read on edge %0d, %s, %0d corrections", k,
                      code_bit, e, race, count));
  endtask

  // a mismatch checked on edge X with rb_req_i seen on X + o
  task test_mismatch_on_rb_req_edge();
    int offsets[$] = '{0, -1, 1, -2, 2, 0};
    bring_up();
    make_small_program(60);
    start_program();
    run_to_halt();
    meet_recording = 1;
    foreach (offsets[n]) rb_edge_pass(offsets[n]);
    meet_recording = 0;
    check_final_state();
  endtask

  task rb_edge_pass(int o);
    longint t, x, s, freeze, drain, e_end;
    int flip_bit, copy;
    logic [31:0] count_before, value;
    bit counted;
    string verdict;

    wait_running();
    wr(LSC_REG_SYNDROME, 32'h1 << LSC_SYNDROME_VALID_BIT);
    rd(LSC_REG_MISMATCH_COUNT, count_before);
    meet_clear();

    // the flip in M's cycle t or in C's cycle t + LAG is checked on t + LAG + 2
    copy = $urandom_range(1, 0);
    flip_bit = $urandom_range(CMP_W - 1, 0);
    t = next_edge() + 8;
    fault[copy].out_edge = copy == 0 ? t : t + LAG;
    fault[copy].out_bit = flip_bit;
    fault[copy].out_cycles = 1;
    x = t + LAG + 2;
    s = x + o;
    before_edge(s - 3);
    vif.rb_req = 1;

    counted = o >= 0;
    freeze = o <= 0 ? s : x;
    drain = o <= 0 ? s + 1 : s;
    for (int n = 0; n < 400 && !vif.rb_ack; n++) tick();
    tick(3);
    vif.rb_req = 0;
    wait_state(ST_RUN, 100, "restart after the rollback");
    e_end = next_edge();

    check_eq($sformatf("o %0d: freeze edge", o), freeze, model.last_freeze_edge);
    if (meet_run_falls.size() != 1 || meet_run_falls[0] != freeze + 1)
      tb_error($sformatf("o %0d: m_run_o fell on %p, expected once on %0d", o, meet_run_falls,
                         freeze + 1));
    if (meet_ack_rises.size() != 1 || meet_ack_rises[0] != drain + 1 + SW + 3)
      tb_error($sformatf("o %0d: rb_ack_o rose on %p, expected on %0d (DRAIN on %0d, idle bus)", o,
                         meet_ack_rises, drain + SW + 4, drain));
    if (o >= 2) begin
      if (meet_mismatch_rises.size() != 1 || meet_mismatch_rises[0] != x + 1 ||
          meet_mismatch_falls.size() != 1 || meet_mismatch_falls[0] != s)
        tb_error($sformatf("o %0d: mismatch_o rose on %p and fell on %p, expected %0d and %0d", o,
                           meet_mismatch_rises, meet_mismatch_falls, x + 1, s));
    end else if (meet_mismatch_rises.size() != 0)
      tb_error($sformatf("o %0d: mismatch_o rose on %p, expected no rise", o, meet_mismatch_rises));

    rd(LSC_REG_MISMATCH_COUNT, value);
    check_eq($sformatf("o %0d: MISMATCH_COUNT step", o), counted, value - count_before);
    rd(LSC_REG_SYNDROME, value);
    if (counted) begin
      check_eq($sformatf("o %0d: SYNDROME", o), (32'h1 << LSC_SYNDROME_VALID_BIT) |
               (32'h1 << (flip_bit / GROUP_W)), value);
      rd(LSC_REG_MISMATCH_CYCLE_LO, value);
      check_eq($sformatf("o %0d: MISMATCH_CYCLE_LO", o), x, value);
    end else check_eq($sformatf("o %0d: SYNDROME", o), 0, value);
    verdict = "not counted";
    if (counted) verdict = "counted";
    measure($sformatf("copy %0d bit %0d checked on %0d, rb_req_i seen on %0d: freeze %0d, rb_ack_o %0d, %s",
                      copy, flip_bit, x, s, freeze, drain + SW + 4, verdict));
    if (e_end < 0) tb_error("testbench: no restart");
  endtask

  // rb_req_i seen on every edge from before a device read issues to after its response
  task test_device_read_stop_sweep();
    int at, z, latency, first_offset, last_offset;
    longint accept_ref, issue, response, s, accept;
    bring_up();
    latency = 8;
    z = meet_zero();

    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 4; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 0)));
    for (int n = 0; n < 16; n++) put(at, meet_filler());
    put(at, encode_mem(OP_LW, 4, z, REGION_DEV0, 0));
    put(at, encode_i(OP_ADDI, 5, 4, 1));
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    put(at, encode_mem(OP_SW, 5, z, REGION_MEM, 32'h240));
    meet_end_program(at);

    // a first run without a stop fixes the edges of the read, the same after every reset
    device_sweep_pass(0, latency, accept_ref, issue, response);
    if (issue < 0 || response < 0) return;
    first_offset = -3;
    last_offset = int'(response - issue) + 3;
    for (int o = first_offset; o <= last_offset; o++) begin
      s = issue + o;
      device_sweep_pass(1, latency, accept, s, response);
      if (accept != accept_ref)
        tb_error($sformatf("testbench: device read accepted from M on %0d, first run %0d", accept,
                           accept_ref));
      if (o >= 0 && o <= int'(response - issue) && replays_pass != 1)
        tb_error($sformatf("rb_req_i seen on issue %s: %0d replays answered, one expected", meet_signed(o),
                           replays_pass));
      if (o <= -2 && replays_pass != 0)
        tb_error($sformatf("rb_req_i seen on issue %s, before the read issued: %0d replays", meet_signed(o),
                           replays_pass));
    end
    measure($sformatf("device read issued on %0d, response on %0d, rb_req_i seen on every edge from %0d to %0d",
                      issue, response, issue + first_offset, issue + last_offset));
  endtask

  function bit meet_device_on_port();
    foreach (meet_sys_port[e]) if (!meet_sys_port[e].write && in_region(meet_sys_port[e].addr, DEV0_BASE, DEV_MASK)) return 1;
    return 0;
  endfunction

  // with stop 0 the edges of the read come back in issue and response, otherwise rb_req_i
  // is seen on edge seen_edge
  task device_sweep_pass(bit stop, int latency, output longint accept, inout longint seen_edge,
                         inout longint response);
    longint unsigned issued_before;
    longint stop_edge;
    bring_up();
    issued_before = model.device_reads_issued;
    replays_before = model.replays_answered;
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = latency;
    sys_cfg.latency_max = latency;
    meet_clear();
    meet_recording = 1;
    start_program();
    accept = -1;

    // STATUS.REPLAY covers a device read in flight as well as a held replay
    if (!stop) begin
      for (int n = 0; n < 400 && !meet_device_on_port(); n++) tick();
      if (!meet_device_on_port()) tb_error("testbench: the device read never reached the system port");
      rd_check(LSC_REG_STATUS, 32'h1 << LSC_STATUS_REPLAY_BIT, 32'h1 << LSC_STATUS_REPLAY_BIT);
    end
    if (stop) begin
      if (next_edge() >= seen_edge - 3) begin
        tb_error($sformatf("testbench: edge %0d passed before rb_req_i could be raised", seen_edge - 3));
        return;
      end
      before_edge(seen_edge - 3);
      vif.rb_req = 1;

      // The zero hold reads 1 from the stop edge once the response has filled the replay, which
      // its retire cannot release before response + LAG + 3. Other passes read STATUS on the
      // stop edge for the model alone.
      stop_edge = seen_edge + 1;
      if (stop_edge > response && stop_edge <= response + LAG + 2) begin
        if ($urandom_range(1, 0))
          check_at(stop_edge, LSC_REG_STATUS, 32'h1 << LSC_STATUS_HOLD_BIT,
                   32'h1 << LSC_STATUS_HOLD_BIT, "zero hold on the stop edge");
        else
          check_at(stop_edge - 1, LSC_REG_STATUS, 0, 32'h1 << LSC_STATUS_HOLD_BIT,
                   "zero hold on the edge before the stop");
      end else check_at(stop_edge, LSC_REG_STATUS, 0, 0, "STATUS on the stop edge");
      for (int n = 0; n < 400 && !vif.rb_ack; n++) tick();
      tick(2);
      vif.rb_req = 0;
      wait_state(ST_RUN, 100, "restart after the stop");
    end
    run_to_halt();
    meet_recording = 0;
    foreach (meet_core_accepts[n])
      if (!meet_core_accepts[n].write && in_region(meet_core_accepts[n].addr, DEV0_BASE, DEV_MASK)) begin
        accept = meet_core_accepts[n].e;
        break;
      end
    if (!stop) begin
      seen_edge = -1;
      response = -1;
      foreach (meet_sys_accepts[n])
        if (!meet_sys_accepts[n].write && in_region(meet_sys_accepts[n].addr, DEV0_BASE, DEV_MASK)) begin
          seen_edge = meet_sys_accepts[n].e - 1;
          break;
        end
      foreach (meet_responses[n])
        if (seen_edge >= 0 && meet_responses[n] > seen_edge) begin
          response = meet_responses[n];
          break;
        end
      if (seen_edge < 0 || response < 0) tb_error("testbench: the device read never issued");
      else if (!meet_sys_port.exists(seen_edge) || meet_sys_port.exists(seen_edge - 1))
        tb_error($sformatf("testbench: device read not first on the port at %0d", seen_edge));
    end
    check_eq("device pops", 1, dev0_pops);
    check_eq("device reads on the system port", 1, model.device_reads_issued - issued_before);
    check_final_state();
    check_eq("device pops after the last rollback", 1, dev0_pops);
    replays_pass = model.replays_answered - replays_before;
  endtask

  longint unsigned replays_before = 0;
  longint unsigned replays_pass = 0;

  // a full store queue with a read of one of its words waiting at the request buffer head
  task test_store_full_same_word();
    int stores;
    for (int m = 0; m <= STORE_DEPTH; m++) store_full_pass(m);
    stores = STORE_DEPTH < 13 ? STORE_DEPTH : 13;
    store_hold_pass(stores, stores - 1);
    store_hold_pass(stores, 0);
  endtask

  function string meet_kind(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // with the system always ready and only the read accepted at first in flight, the read
  // behind it leaves at once, or with MAX_READS 1 on the edge the first one's response arrives
  function longint meet_next_read_edge(longint first);
    if (MAX_READS > 1) return first + 1;
    foreach (meet_responses[n]) if (meet_responses[n] > first) return meet_responses[n] + 1;
    return -1;
  endfunction

  function int meet_accept_index(bit write, logic [31:0] addr);
    foreach (meet_sys_accepts[n])
      if (meet_sys_accepts[n].write == write && meet_sys_accepts[n].addr == addr) return n;
    return -1;
  endfunction

  // The stores wait behind a slow read for their retires, so the queue fills with writes that
  // are not released while the system port is free. Only the same-word rule keeps the read of
  // word m from the system until its write has issued. The behavioral core holds 16
  // instructions, so the queue is full up to 13 entries.
  task store_hold_pass(int stores, int m);
    int at, z, iw, ir, ib, free_cycles;
    logic [31:0] word_a, word_b;
    longint load_accept, w_edge, next_read;
    bit ready_low, passed;

    bring_up();
    z = meet_zero();
    word_a = 32'h200 + 32'(4 * m);
    word_b = 32'h400;
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = 40;
    sys_cfg.latency_max = 40;

    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 4; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 0)));
    put(at, encode_mem(OP_LW, 7, z, REGION_MEM, 32'h600));
    for (int n = 0; n < stores; n++) put(at, encode_mem(OP_SW, n % 4, z, REGION_MEM, 32'h200 + 4 * n));
    put(at, encode_mem(OP_LW, 4, z, REGION_MEM, word_a));
    put(at, encode_mem(OP_LW, 5, z, REGION_MEM, word_b));
    put(at, encode_r(OP_ADD, 6, 4, 5));
    put(at, encode_r(OP_ADD, 6, 6, 7));
    put(at, encode_mem(OP_SW, 6, z, REGION_MEM, 32'h480));
    meet_end_program(at);

    meet_clear();
    meet_recording = 1;
    start_program();
    run_to_halt();
    meet_recording = 0;

    load_accept = -1;
    foreach (meet_core_accepts[n])
      if (!meet_core_accepts[n].write && meet_core_accepts[n].addr == word_a) load_accept = meet_core_accepts[n].e;
    iw = meet_accept_index(1, word_a);
    ir = meet_accept_index(0, word_a);
    ib = meet_accept_index(0, word_b);
    if (load_accept < 0 || iw < 0 || ir < 0 || ib < 0) begin
      tb_error("testbench: a request of the hold pass never reached the system");
      return;
    end
    w_edge = meet_sys_accepts[iw].e;
    if (!(iw < ir && ir < ib))
      tb_error($sformatf("system order: write of word %0d at %0d, its read at %0d, next read at %0d", m,
                         iw, ir, ib));

    // The read leaves on the edge its write is taken, the next read as the limit allows. When
    // the read of word m passed over a released write, that write takes the next edge.
    check_eq($sformatf("system accept of the read of word %0d", m), w_edge + 1, meet_sys_accepts[ir].e);
    passed = model.lost_edges.exists(meet_sys_accepts[ir].e - 1);
    next_read = meet_next_read_edge(meet_sys_accepts[ir].e);
    if (passed && next_read == meet_sys_accepts[ir].e + 1) next_read++;
    check_eq("system accept of the read behind it", next_read, meet_sys_accepts[ib].e);

    // the port was free while the read waited, and the buffer behind it was full
    free_cycles = 0;
    ready_low = 0;
    for (longint e = load_accept + 1; e < w_edge - 1; e++) begin
      if (!meet_sys_port.exists(e)) free_cycles++;
      if (meet_ready.exists(e) && !meet_ready[e]) ready_low = 1;
    end
    if (free_cycles == 0) tb_error("testbench: the system port was never free while the read waited");
    if (!ready_low) tb_error($sformatf("m_req_ready_o never low behind the waiting read of word %0d", m));
    check_final_state();
    measure($sformatf("read of word %0d behind %0d unreleased writes waited %0d cycles with the port free",
                      m, stores, free_cycles));
  endtask

  task store_full_pass(int m);
    int at, z, next_write;
    logic [31:0] word_a, word_b, word_c;
    longint load_accept, second_accept, open_edge, write_edge, read_a_edge, read_b_edge;
    meet_access_t order[$];
    bit passed;

    bring_up();
    z = meet_zero();
    word_a = 32'h200 + 32'(4 * m);
    word_b = 32'h400;
    word_c = 32'h480;
    sys_cfg.ready_percent = 0;
    sys_cfg.latency_min = 2;
    sys_cfg.latency_max = 2;

    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 4; k++) begin
      put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 0)));
      put(at, encode_i(OP_ADDI, k, k, $urandom_range(65535, 0)));
    end
    for (int n = 0; n <= STORE_DEPTH; n++)
      put(at, encode_mem(OP_SW, n % 4, z, REGION_MEM, 32'h200 + 4 * n));
    put(at, encode_mem(OP_LW, 4, z, REGION_MEM, word_a));
    put(at, encode_mem(OP_LW, 5, z, REGION_MEM, word_b));
    put(at, encode_mem(OP_SW, 0, z, REGION_MEM, word_c));
    put(at, encode_r(OP_ADD, 6, 4, 5));
    put(at, encode_mem(OP_SW, 6, z, REGION_MEM, word_c + 4));
    for (int n = 0; n < 4; n++) put(at, meet_filler());
    meet_end_program(at);

    meet_clear();
    meet_recording = 1;
    start_program();

    // both reads taken from M, then a hold with the system refusing everything
    load_accept = -1;
    second_accept = -1;
    for (int n = 0; n < 400 && second_accept < 0; n++) begin
      tick();
      foreach (meet_core_accepts[i]) begin
        if (!meet_core_accepts[i].write && meet_core_accepts[i].addr == word_a) load_accept = meet_core_accepts[i].e;
        if (!meet_core_accepts[i].write && meet_core_accepts[i].addr == word_b) second_accept = meet_core_accepts[i].e;
      end
    end
    if (load_accept < 0 || second_accept < 0) begin
      tb_error("testbench: the reads were not taken from M");
      return;
    end
    tick(LAG + RETIRE_DIST + 30);
    open_edge = next_edge();
    if (meet_ready[open_edge-2])
      tb_error($sformatf("m_req_ready_o high with two reads in the buffer behind a full queue (word %0d)", m));
    if (!meet_sys_port.exists(open_edge - 2) || !meet_sys_port[open_edge-2].write ||
        meet_sys_port[open_edge-2].addr != 32'h200)
      tb_error("the oldest write is not held on the system port while the system refuses it");
    foreach (meet_core_accepts[i])
      if (meet_core_accepts[i].e > second_accept)
        tb_error($sformatf("request 0x%08h taken from M on %0d behind the waiting reads",
                           meet_core_accepts[i].addr, meet_core_accepts[i].e));
    sys_cfg.ready_percent = 100;
    run_to_halt();
    meet_recording = 0;

    // From the first write taken, the port takes one request per edge: a read that leaves the
    // buffer first, otherwise the oldest queued write, except that a write passed over by a read
    // goes on the next edge. The read of word m leaves on the edge write m is taken, and the
    // later requests follow it.
    if (meet_sys_accepts.size() == 0 || !meet_sys_accepts[0].write || meet_sys_accepts[0].addr != 32'h200) begin
      tb_error("the oldest write was not the first request taken by the system");
      return;
    end
    next_write = 1;
    write_edge = meet_sys_accepts[0].e;
    read_a_edge = m == 0 ? write_edge + 1 : -1;
    read_b_edge = -1;
    order.push_back(meet_sys_accepts[0]);
    passed = 0;
    for (longint e = write_edge + 1; order.size() < STORE_DEPTH + 3; e++) begin
      if (passed) begin
        order.push_back('{e, 1, 32'h200 + 32'(4 * next_write)});
        if (next_write == m) read_a_edge = e + 1;
        if (e == read_b_edge) read_b_edge = e + 1;
        next_write++;
        passed = 0;
      end else if (e == read_a_edge) begin
        order.push_back('{e, 0, word_a});
        read_b_edge = meet_next_read_edge(e);
        passed = next_write <= STORE_DEPTH;
      end else if (e == read_b_edge) begin
        order.push_back('{e, 0, word_b});
        passed = next_write <= STORE_DEPTH;
      end else if (next_write <= STORE_DEPTH) begin
        order.push_back('{e, 1, 32'h200 + 32'(4 * next_write)});
        if (next_write == m) read_a_edge = e + 1;
        next_write++;
      end
      if (e > write_edge + 4 * STORE_DEPTH + 200) begin
        tb_error("testbench: no schedule for the requests behind the open system");
        break;
      end
    end
    order.push_back('{-1, 1, word_c});
    order.push_back('{-1, 1, word_c + 4});
    if (meet_sys_accepts.size() < order.size())
      tb_error($sformatf("%0d system requests, at least %0d expected", meet_sys_accepts.size(),
                         order.size()));
    else
      foreach (order[n])
        if (meet_sys_accepts[n].write != order[n].write || meet_sys_accepts[n].addr != order[n].addr ||
            (order[n].e >= 0 && meet_sys_accepts[n].e != order[n].e))
          tb_error($sformatf("system request %0d is %s 0x%08h taken on %0d, expected %s 0x%08h on %0d (read of word %0d)",
                             n, meet_kind(meet_sys_accepts[n].write), meet_sys_accepts[n].addr,
                             meet_sys_accepts[n].e, meet_kind(order[n].write), order[n].addr,
                             order[n].e, m));
    check_final_state();
    measure($sformatf("read of queue word %0d of %0d taken from M on %0d, released with the system on %0d",
                      m, STORE_DEPTH + 1, load_accept, open_edge));
  endtask

  // pair_isolate_i seen on edge R + i of a RESTORE entered on R
  task test_isolate_during_restore();
    for (int i = 1; i <= SW + 3; i++) isolate_restore_pass(i);
  endtask

  task isolate_restore_pass(int i);
    longint e0, r, iso, last_beat;
    meet_beat_t beat;
    logic [31:0] status;
    bring_up();
    make_small_program(40);
    start_program();
    run_to_halt();

    // rb_req_i seen in RUN on e0 + 3 with an idle bus: DRAIN on e0 + 4, RESTORE on e0 + 5
    meet_clear();
    meet_recording = 1;
    e0 = next_edge() + 2;
    before_edge(e0);
    vif.rb_req = 1;
    r = e0 + 5;
    iso = r + i;
    before_edge(iso - 3);
    vif.pair_isolate = 1;

    // the beat of the isolation edge is still driven, the streamer stops on the next one
    at_edge(iso);
    @(negedge vif.clk);
    if (iso >= r + 2 && iso <= r + SW + 2) begin
      model.restore_valid = 1;
      model.restore_pc = iso == r + SW + 2;
      model.restore_idx = model.restore_pc ? 0 : int'(iso - r - 2);
      model.restore_data = model.restore_pc ? model.safe_pc : model.safe[model.restore_idx];
    end
    tick(SW + 20);
    meet_recording = 0;

    check_eq($sformatf("i %0d: RESTORE entered", i), r, model.restore_edge);
    check_eq($sformatf("i %0d: ISOLATED entered", i), iso, model.last_isolate_edge);
    last_beat = iso < r + SW + 2 ? iso : r + SW + 2;
    for (longint e = r - 1; e <= r + SW + 6; e++) begin
      bit expected;
      expected = e >= r + 2 && e <= last_beat;
      if (!meet_beats.exists(e)) begin
        tb_error($sformatf("testbench: no sample of cycle %0d", e));
        continue;
      end
      beat = meet_beats[e];
      if (!beat.same) tb_error($sformatf("i %0d: M and C restore ports differ at [%0d]", i, e));
      if (beat.valid != expected)
        tb_error($sformatf("i %0d: m_restore_valid_o %0d at [%0d], RESTORE on %0d, ISOLATED on %0d", i,
                           beat.valid, e, r, iso));
      else if (expected && (beat.pc != (e == r + SW + 2) || (!beat.pc && beat.idx != 6'(e - r - 2))))
        tb_error($sformatf("i %0d: beat at [%0d] is pc %0d index %0d", i, e, beat.pc, beat.idx));
    end
    if (meet_ack_rises.size() != 0) tb_error($sformatf("i %0d: rb_ack_o rose on %p", i, meet_ack_rises));
    if (meet_run_rises.size() != 0) tb_error($sformatf("i %0d: m_run_o rose on %p", i, meet_run_rises));
    rd(LSC_REG_STATUS, status);
    check_eq($sformatf("i %0d: STATUS.STATE", i), ST_ISOLATED, status[2:0]);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, 32'h1 << EV_ISOLATED);

    // rb_req_i is ignored from here on
    vif.rb_req = 0;
    tick(10);
    vif.rb_req = 1;
    tick(SW + 20);
    vif.rb_req = 0;
    vif.pair_isolate = 0;
    tick(10);
    rd_check(LSC_REG_STATUS, {29'h0, ST_ISOLATED}, 32'h7);
    model.final_check();
  endtask

  // a self-test start outside STOPPED is refused and changes nothing
  task test_selftest_while_running();
    longint w, freezes, rise;
    logic [31:0] status;
    prog_cfg_t c;
    bring_up();
    w = next_edge() + 2;
    write_at(w, LSC_REG_SELFTEST, 32'h1 << LSC_SELFTEST_START_BIT);
    tick(SELFTEST_CYCLES + 4);
    rd_check(LSC_REG_SELFTEST, (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT));
    wr(LSC_REG_IRQ_STATUS, 32'h1 << EV_SELFTEST_DONE);

    c = default_program();
    c.length = 500;
    random_system(1);
    make_program(c);
    start_program();
    for (int n = 0; n < 8; n++) begin
      tick($urandom_range(40, 3));
      if (model.state != ST_RUN) break;
      freezes = model.freezes;
      rise = mismatch_rise_edge;
      wr_rej(LSC_REG_SELFTEST, n % 2 ? 32'hF : 32'h1);
      rd_check(LSC_REG_SELFTEST, (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT));
      tick(SELFTEST_CYCLES + 4);
      rd_check(LSC_REG_SELFTEST, (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT));
      rd_check(LSC_REG_IRQ_STATUS, 32'h0, 32'h1 << EV_SELFTEST_DONE);
      meet_read_unmodeled(LSC_REG_STATUS, status);
      check_eq("STATUS.STATE after a refused self-test start", ST_RUN, status[2:0]);
      rd_check(LSC_REG_MISMATCH_COUNT, 0);
      check_eq("freezes after a refused self-test start", freezes, model.freezes);
      check_eq("mismatch_o rise after a refused self-test start", rise, mismatch_rise_edge);
    end

    // refused as well while the safe state is restored
    vif.rb_req = 1;
    wait_state(ST_RESTORE, 200, "rollback");
    tick(2);
    wr_rej(LSC_REG_SELFTEST, 32'h1);
    for (int n = 0; n < 200 && !vif.rb_ack; n++) tick();
    vif.rb_req = 0;
    wait_state(ST_RUN, 50, "restart");
    rd_check(LSC_REG_SELFTEST, (32'h1 << LSC_SELFTEST_DONE_BIT) | (32'h1 << LSC_SELFTEST_PASS_BIT));
    run_to_halt();
    check_eq("mismatches with refused self-test starts", 0, model.mismatches_checked);
    check_final_state();
  endtask
