  // upsets of the protected state, and the fatal causes

  // PC code, state parity and store queue parity, flipped by the testbench top between edges
  bit flip_pending = 0;
  int flip_kind = UPSET_PC;
  logic [CODE_W-1:0] flip_mask = 0;
  longint flip_edge = -1000;
  longint flip_done = -1000;

  bit word_flip_open = 0;
  bit flop_flip_open = 0;
  string flop_flip_what = "";
  longint scrub_start = -1000;

  localparam logic [31:0] STATE_AND_CAUSE = 32'h0000_0F07;

  function logic [CODE_W-1:0] code_bits(int first, int second = -1);
    logic [CODE_W-1:0] mask;
    mask = 0;
    mask[first] = 1;
    if (second >= 0) mask[second] = 1;
    return mask;
  endfunction

  function void two_bits(output int first, output int second);
    first  = $urandom_range(CODE_W - 1, 0);
    second = (first + 1 + $urandom_range(CODE_W - 2, 0)) % CODE_W;
  endfunction

  function logic [31:0] status_of(bit [2:0] state, bit [3:0] causes);
    return (32'(causes) << LSC_STATUS_CAUSE_LSB) | 32'(state);
  endfunction

  function bit [3:0] cause_bit(int cause);
    return 4'(1 << cause);
  endfunction

  // one code bit of a safe-state word, through the collision tests' access, just after edge after
  task flip_word(int word, int code_bit, longint after);
    settle_word_flip();
    if (after < next_edge()) begin
      tb_error($sformatf("testbench: flip of word %0d after edge %0d asked at edge %0d", word, after,
                         next_edge()));
      return;
    end
    upset_word = word;
    upset_bit = code_bit;
    upset_edge = after;
    upset_done = -1000;
    upset_pending = 1;
    word_flip_open = 1;
    model.upset(UPSET_WORD, word, code_bits(code_bit), after);
  endtask

  task settle_word_flip();
    if (!word_flip_open) return;
    if (next_edge() <= upset_edge + 1) at_edge(upset_edge + 1);
    if (upset_pending || upset_done != upset_edge) begin
      tb_error($sformatf("testbench: word %0d bit %0d was not flipped just after edge %0d", upset_word,
                         upset_bit, upset_edge));
      upset_pending = 0;
    end
    word_flip_open = 0;
  endtask

  // the PC code word, the state parity or every store queue parity bit, just after edge after
  task flip_flop(int kind, logic [CODE_W-1:0] mask, longint after, string what);
    settle_flop_flip();
    if (after < next_edge()) begin
      tb_error($sformatf("testbench: flip of %s after edge %0d asked at edge %0d", what, after,
                         next_edge()));
      return;
    end
    flip_kind = kind;
    flip_mask = mask;
    flip_edge = after;
    flip_done = -1000;
    flip_pending = 1;
    flop_flip_open = 1;
    flop_flip_what = what;
    model.upset(kind, 0, mask, after);
  endtask

  task settle_flop_flip();
    if (!flop_flip_open) return;
    if (next_edge() <= flip_edge + 1) at_edge(flip_edge + 1);
    if (flip_pending || flip_done != flip_edge) begin
      tb_error($sformatf("testbench: %s was not flipped just after edge %0d", flop_flip_what,
                         flip_edge));
      flip_pending = 0;
    end
    flop_flip_open = 0;
  endtask

  task settle_flips();
    settle_word_flip();
    settle_flop_flip();
  endtask

  // a register read that returns the state at [s]
  task check_at(longint s, logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                string what);
    logic [31:0] value;
    before_edge(s);
    rd(addr, value);
    if (((value ^ expected) & mask) != 0)
      tb_error($sformatf("%s: register 0x%03h at [%0d] is 0x%08h, expected 0x%08h (mask 0x%08h)",
                         what, addr, s, value, expected, mask));
  endtask

  // edge numbers start again after a reset, so every flip is settled before it
  task upset_bring_up();
    settle_flips();
    bring_up();
    wr(LSC_REG_IRQ_ENABLE, 32'h7F);
  endtask

  // a halted program in RUN with every event enabled
  task protection_start(int length = 40);
    upset_bring_up();
    make_small_program(length);
    start_program();
    run_to_halt();
  endtask

  // The first enable since reset starts the scrub at word 0 on edge w + 1, and it reads one
  // word per edge while the state stays out of RESTORE.
  task start_scrub();
    longint w;
    w = next_edge() + 3;
    write_at(w, LSC_REG_CTRL, (32'h1 << LSC_CTRL_RUN_BIT) | (32'h1 << LSC_CTRL_SCRUB_EN_BIT));
    scrub_start = w + 1;
  endtask

  function longint scrub_read_edge(int word, longint from);
    longint read;
    read = scrub_start + word;
    while (read < from) read += SW;
    return read;
  endfunction

  // rb_req_i first sampled high at e0 in RUN with an idle bus: FROZEN on e0 + 3, DRAIN on
  // e0 + 4 and RESTORE on e0 + 5
  task request_rollback(longint e0, output longint restore);
    before_edge(e0);
    vif.rb_req = 1;
    restore = e0 + 5;
  endtask

  task finish_rollback();
    for (int n = 0; n < 400 && !vif.rb_ack; n++) tick();
    if (!vif.rb_ack) tb_error("rb_ack_o did not rise");
    tick(2);
    vif.rb_req = 0;
    wait_state(ST_RUN, 50, "restart after the rollback");
  endtask

  // what must hold once the pair has failed
  task check_failed(bit [3:0] causes, longint failed, string what);
    check_eq($sformatf("%s: FAILED entered", what), failed, model.failed_edge);
    check_eq($sformatf("%s: state", what), ST_FAILED, model.state);
    rd_check(LSC_REG_STATUS, status_of(ST_FAILED, causes), STATE_AND_CAUSE);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_FATAL, 32'h1 << EV_FATAL);

    // rb_req_i and a start are ignored
    vif.rb_req = 1;
    tick(SW + 20);
    vif.rb_req = 0;
    wr(LSC_REG_CTRL, 32'h1 << LSC_CTRL_RUN_BIT);
    tick(SW + 20);
    rd_check(LSC_REG_STATUS, status_of(ST_FAILED, causes), STATE_AND_CAUSE);
    model.final_check();
  endtask

  // single flips found by the scrub, counted on the edge after the read and written back
  task test_ecc_scrub_correct();
    int word, code_bit, count;
    longint read, after, s;
    longint unsigned writebacks;
    string what;
    protection_start();
    start_scrub();
    count = 0;
    writebacks = model.scrub_writebacks;
    for (int n = 0; n < 8; n++) begin
      word = $urandom_range(SW - 1, 0);
      code_bit = $urandom_range(CODE_W - 1, 0);
      read = scrub_read_edge(word, next_edge() + SW + 6);
      after = read - 2 - $urandom_range(SW - 2, 0);
      wr(LSC_REG_IRQ_STATUS, 32'h1 << EV_ECC_CORRECTED);
      flip_word(word, code_bit, after);
      what = $sformatf("word %0d bit %0d read on %0d", word, code_bit, read);
      s = read + n % 2;
      if (n % 4 < 2) check_at(s, LSC_REG_ECC_CORRECTED, count + n % 2, '1, what);
      else
        check_at(s, LSC_REG_IRQ_STATUS, 32'(n % 2) << EV_ECC_CORRECTED,
                 32'h1 << EV_ECC_CORRECTED, what);
      settle_flips();
      count++;
      check_eq($sformatf("%s: correction edge", what), read + 1, model.last_correction_edge);
    end
    rd_check(LSC_REG_ECC_CORRECTED, count);

    // written back, so the next passes find every word clean
    tick(2 * SW + 4);
    rd_check(LSC_REG_ECC_CORRECTED, count);
    check_eq("scrub write-backs", count, model.scrub_writebacks - writebacks);
    wr(LSC_REG_ECC_CORRECTED, 32'h0);
    rd_check(LSC_REG_ECC_CORRECTED, 0);
    check_final_state();
    measure($sformatf("%0d single flips corrected by %0d scrub reads", count, model.scrub_reads));
  endtask

  // every code bit of one word flipped alone, each found by the scrub and corrected
  task test_ecc_every_bit();
    int word;
    longint read;
    string what;
    protection_start();
    start_scrub();
    word = $urandom_range(SW - 1, 0);
    for (int code_bit = 0; code_bit < CODE_W; code_bit++) begin
      read = scrub_read_edge(word, next_edge() + SW + 6);
      flip_word(word, code_bit, read - 2);
      what = $sformatf("word %0d bit %0d read on %0d", word, code_bit, read);
      at_edge(read + 2);
      settle_flips();
      check_eq($sformatf("%s: correction edge", what), read + 1, model.last_correction_edge);
      check_eq($sformatf("%s: state", what), ST_RUN, model.state);
    end
    tick(2 * SW + 4);
    rd_check(LSC_REG_ECC_CORRECTED, CODE_W);
    rd_check(LSC_REG_STATUS, 32'(ST_RUN), STATE_AND_CAUSE);
    check_final_state();
    measure($sformatf("word %0d: each of its %0d code bits flipped alone and corrected", word, CODE_W));
  endtask

  // single flips corrected on the fly by restore reads, with no write-back
  task test_ecc_restore_correct();
    int first, second, low, high;
    longint e0, r, s;
    logic [31:0] expected;
    protection_start();
    first  = $urandom_range(SW - 1, 0);
    second = (first + 1 + $urandom_range(SW - 2, 0)) % SW;
    low = first < second ? first : second;
    high = first < second ? second : first;
    flip_word(first, $urandom_range(CODE_W - 1, 0), next_edge());
    settle_flips();
    flip_word(second, $urandom_range(CODE_W - 1, 0), next_edge());
    settle_flips();

    // word k is read on R + 1 + k and counted on R + 2 + k, every rollback again
    for (int pass = 0; pass < 3; pass++) begin
      e0 = next_edge() + 3;
      request_rollback(e0, r);
      case (pass)
        0: begin
          s = r + 1 + low;
          expected = 2 * pass;
        end
        1: begin
          s = r + 2 + low;
          expected = 2 * pass + 1;
        end
        default: begin
          s = r + 2 + high;
          expected = 2 * pass + 2;
        end
      endcase
      check_at(s, LSC_REG_ECC_CORRECTED, expected, '1, $sformatf(
               "restore %0d of words %0d and %0d from R %0d", pass, first, second, r));
      finish_rollback();
      check_eq("RESTORE entered", r, model.restore_edge);
      check_eq("last correction", r + 2 + high, model.last_correction_edge);
    end
    rd_check(LSC_REG_ECC_CORRECTED, 6);

    // the scrub writes both back, so the next restore counts nothing
    start_scrub();
    tick(SW + 4);
    rd_check(LSC_REG_ECC_CORRECTED, 8);
    check_final_state();
    rd_check(LSC_REG_ECC_CORRECTED, 8);
    measure($sformatf("words %0d and %0d corrected by three restores and one scrub pass, SW %0d",
                      first, second, SW));
  endtask

  // the PC corrected by its own decode, and two corrections on one edge
  task test_ecc_pc_correct();
    int word, count, code_bit;
    longint a, read, e0, r;
    protection_start();
    count = 0;

    // a flip in [a] is corrected and counted on a + 1
    for (int n = 0; n < 4; n++) begin
      a = next_edge() + 3;
      code_bit = $urandom_range(CODE_W - 1, 0);
      flip_flop(UPSET_PC, code_bits(code_bit), a, $sformatf("PC bit %0d", code_bit));
      check_at(a + n % 2, LSC_REG_ECC_CORRECTED, count + n % 2, '1, $sformatf(
               "PC bit %0d flipped after %0d", code_bit, a));
      settle_flips();
      count++;
      check_eq("PC correction edge", a + 1, model.last_correction_edge);
    end
    tick(10);
    rd_check(LSC_REG_ECC_CORRECTED, count);

    // the PC and a scrub read decoded in one cycle: the second count comes one edge later
    start_scrub();
    for (int n = 0; n < 2; n++) begin
      word = $urandom_range(SW - 1, 0);
      read = scrub_read_edge(word, next_edge() + SW + 6);
      flip_word(word, $urandom_range(CODE_W - 1, 0), read - 3);
      flip_flop(UPSET_PC, code_bits($urandom_range(CODE_W - 1, 0)), read, "PC");
      check_at(read + 1 + n, LSC_REG_ECC_CORRECTED, count + 1 + n, '1, $sformatf(
               "word %0d scrubbed on %0d with the PC", word, read));
      settle_flips();
      count += 2;
      check_eq("edge of the two corrections", read + 1, model.last_correction_edge);
    end
    rd_check(LSC_REG_ECC_CORRECTED, count);

    // the PC and a restore read decoded in one cycle, the word still flipped on the second pass
    wr(LSC_REG_CTRL, 32'h1 << LSC_CTRL_RUN_BIT);
    word = $urandom_range(SW - 1, 0);
    flip_word(word, $urandom_range(CODE_W - 1, 0), next_edge());
    settle_flips();
    for (int n = 0; n < 2; n++) begin
      e0 = next_edge() + 3;
      request_rollback(e0, r);
      flip_flop(UPSET_PC, code_bits($urandom_range(CODE_W - 1, 0)), r + 1 + word, "PC");
      check_at(r + 2 + word + n, LSC_REG_ECC_CORRECTED, count + 1 + n, '1, $sformatf(
               "word %0d restored from R %0d with the PC", word, r));
      settle_flips();
      finish_rollback();
      count += 2;
    end
    rd_check(LSC_REG_ECC_CORRECTED, count);
    check_final_state();
    measure($sformatf("%0d corrections counted, word %0d restored with the PC", count, word));
  endtask

  // Word k is read by the scrub on E and a clean retire commits word k, or another word, on
  // E + d. Only a commit of word k on E or of any word on E + 1 drops the write-back.
  task test_ecc_scrub_cancel();
    int offsets[$] = '{-1, 0, 1};
    foreach (offsets[n]) cancel_pass(1, offsets[n]);
    for (int d = 0; d <= 2; d++) cancel_pass(0, d);
  endtask

  task cancel_pass(bit same, int d);
    int k, j, z, at, fill_a, fill_b, code_bit, expected, cancels;
    int pos_x, pos_j, pos_y;
    logic [15:0] x_hi, x_lo, y_hi, j_hi;
    logic [31:0] x_value;
    longint cx, cj, cy, e, ws, cancels_before;
    string what;

    upset_bring_up();
    z = meet_zero();
    k = $urandom_range(SW - 2, 0);
    j = (k + 1 + $urandom_range(SW - 3, 0)) % (SW - 1);
    fill_a = SW + 12;
    fill_b = SW + 8;
    x_hi = 16'($urandom());
    x_lo = 16'($urandom());
    y_hi = x_hi ^ 16'($urandom_range(16'hFFFF, 1));
    j_hi = 16'($urandom());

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

    // one commit per edge from the first, so the later ones are known
    meet_wait_commit(meet_pc(pos_x + 2), 400, cx);
    cj = cx + (pos_j - (pos_x + 1));
    cy = cj + (pos_y - pos_j);
    e = same ? cy - d : cj - d;
    ws = e - 1 - k;
    code_bit = $urandom_range(CODE_W - 1, 0);
    cancels_before = model.scrub_cancels;
    flip_word(k, code_bit, cx + 3);
    write_at(ws, LSC_REG_CTRL, (32'h1 << LSC_CTRL_RUN_BIT) | (32'h1 << LSC_CTRL_SCRUB_EN_BIT));
    what = $sformatf("word %0d bit %0d read on %0d, commit of word %0d on E %s", k, code_bit, e,
                     same ? k : j, meet_signed(d));
    check_at(e + 1, LSC_REG_ECC_CORRECTED, same && d < 0 ? 0 : 1, '1, what);
    settle_flips();
    run_to_halt();
    meet_watching = 0;
    tick(SW + 4);

    if (!meet_pc_edges.exists(meet_pc(pos_j + 1)) || meet_pc_edges[meet_pc(pos_j+1)] != cj ||
        !meet_pc_edges.exists(meet_pc(pos_y + 1)) || meet_pc_edges[meet_pc(pos_y+1)] != cy)
      tb_error($sformatf("testbench: commits off edges %0d and %0d, %s", cj, cy, what));

    // a second correction when the flip outlived a dropped write-back
    if (same) expected = d >= 0;
    else expected = d == 1 ? 2 : 1;
    cancels = same && d >= 0 || !same && d == 1;
    rd_check(LSC_REG_ECC_CORRECTED, expected);
    check_eq($sformatf("%s: write-backs dropped", what), cancels, model.scrub_cancels - cancels_before);
    if (cancels) check_eq($sformatf("%s: drop edge", what), e + 1, model.last_scrub_cancel_edge);
    check_final_state();
    x_value = {x_hi, 16'h0} + {{16{x_lo[15]}}, x_lo};
    check_eq($sformatf("committed word %0d", k), {y_hi, x_value[15:0]}, model.safe[k]);
    measure($sformatf("%s: %0d corrections", what, expected));
  endtask

  // two flips in a word read by the scrub, with the program running
  task test_ecc_scrub_fatal();
    prog_cfg_t c;
    int word, first, second;
    int spare[3];
    longint read, after;
    upset_bring_up();
    c = default_program();
    c.length = 800;
    random_system(1);
    make_program(c);
    start_program();
    start_scrub();

    // words the program never writes
    spare = '{zero_index(SW), count_index(SW), epc_index(SW)};
    word = spare[$urandom_range(2, 0)];
    read = scrub_read_edge(word, next_edge() + SW + 8);
    after = read - 3 - $urandom_range(SW - 4, 0);
    two_bits(first, second);
    flip_word(word, first, after);
    flip_word(word, second, after + 1);
    if ($urandom_range(1, 0))
      check_at(read, LSC_REG_STATUS, status_of(ST_RUN, 0), STATE_AND_CAUSE, "before the scrub read");
    else
      check_at(read + 1, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_ECC)),
               STATE_AND_CAUSE, "after the scrub read");
    settle_flips();
    tick(4);
    check_eq("first ECC fatal edge", read + 1, model.first_ecc_fatal_edge);
    check_failed(cause_bit(CAUSE_ECC), read + 1, $sformatf("word %0d bits %0d and %0d", word, first,
                                                          second));
    measure($sformatf("word %0d bits %0d and %0d scrubbed on %0d, FAILED on %0d, %0d writes out",
                      word, first, second, read, model.failed_edge, model.writes_issued));
  endtask

  // two flips in a word read by a restore
  task test_ecc_restore_fatal();
    int word, first, second;
    longint e0, r;
    protection_start();
    word = $urandom_range(SW - 1, 0);
    two_bits(first, second);
    flip_word(word, first, next_edge());
    settle_flips();
    flip_word(word, second, next_edge());
    settle_flips();
    e0 = next_edge() + 3;
    request_rollback(e0, r);
    check_at(r + 2 + word, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_ECC)),
             STATE_AND_CAUSE, $sformatf("word %0d restored from R %0d", word, r));
    tick(4);
    check_eq("RESTORE entered", r, model.restore_edge);
    vif.rb_req = 0;
    check_failed(cause_bit(CAUSE_ECC), r + 2 + word, $sformatf("word %0d bits %0d and %0d", word,
                                                              first, second));
    measure($sformatf("word %0d bits %0d and %0d restored from %0d, FAILED on %0d", word, first,
                      second, r, model.failed_edge));
  endtask

  // two flips in the PC, in RUN and while ISOLATED
  task test_ecc_pc_fatal();
    int first, second;
    longint a, e0;
    protection_start();
    a = next_edge() + 3;
    two_bits(first, second);
    flip_flop(UPSET_PC, code_bits(first, second), a, "two PC bits");
    check_at(a + 1, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_ECC)), STATE_AND_CAUSE,
             "PC decoded with two flips");
    settle_flips();
    check_failed(cause_bit(CAUSE_ECC), a + 1, $sformatf("PC bits %0d and %0d", first, second));

    // recorded while ISOLATED, with no change of state
    protection_start();
    e0 = next_edge() + 2;
    before_edge(e0);
    vif.pair_isolate = 1;
    at_edge(e0 + 5);
    a = next_edge() + 3;
    flip_flop(UPSET_PC, code_bits(first, second), a, "two PC bits");
    check_at(a + 1, LSC_REG_STATUS, status_of(ST_ISOLATED, cause_bit(CAUSE_ECC)), STATE_AND_CAUSE,
             "PC decoded with two flips while ISOLATED");
    settle_flips();
    tick(20);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, (32'h1 << EV_ISOLATED) | (32'h1 << EV_FATAL));
    check_eq("first ECC fatal edge while ISOLATED", a + 1, model.first_ecc_fatal_edge);
    vif.pair_isolate = 0;
    model.final_check();
  endtask

  // a store whose queue parity fails: at its release in RUN, and at the head behind a system
  // that takes nothing while ISOLATED and while the pair drains
  localparam int QUEUE_RUN = 0;
  localparam int QUEUE_ISOLATED = 1;
  localparam int QUEUE_DRAIN = 2;

  task test_queue_parity_fatal();
    for (int mode = QUEUE_RUN; mode <= QUEUE_DRAIN; mode++) queue_parity_pass(mode);
  endtask

  function longint find_write(logic [31:0] addr);
    foreach (model.requests[id])
      if (model.requests[id].write && model.requests[id].addr == addr) return id;
    return -1;
  endfunction

  task queue_parity_pass(int mode);
    int at, z;
    longint id, t, r, e0, a;
    logic [31:0] target;
    bit [2:0] held_state;
    upset_bring_up();
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = 2;
    sys_cfg.latency_max = 2;
    sys_cfg.wlatency_min = 1;
    sys_cfg.wlatency_max = 1;
    z = meet_zero();

    prog.delete();
    at = int'(boot_pc >> 2);
    for (int k = 0; k < 3; k++) put(at, encode_i(OP_LUI, k, z, $urandom_range(65535, 1)));
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    put(at, encode_mem(OP_SW, 0, z, REGION_MEM, 32'h300));
    if (mode == QUEUE_RUN) for (int n = 0; n < 12; n++) put(at, meet_filler());
    put(at, encode_mem(OP_SW, 1, z, REGION_MEM, 32'h304));
    if (mode == QUEUE_RUN) for (int n = 0; n < 12; n++) put(at, meet_filler());
    put(at, encode_mem(OP_SW, 2, z, REGION_MEM, 32'h308));
    for (int n = 0; n < 4; n++) put(at, meet_filler());
    meet_end_program(at);
    target = 32'h304;
    start_program();
    if (mode != QUEUE_RUN) sys_cfg.ready_percent = 0;

    id = -1;
    for (int n = 0; n < 400 && id < 0; n++) begin
      tick();
      id = find_write(target);
    end
    if (id < 0) begin
      tb_error("testbench: the store to 0x304 was not taken from M");
      return;
    end
    t = model.requests[id].t;

    if (mode == QUEUE_RUN) begin
      // the head is checked and released on r, where its parity fails, and FAILED follows
      r = t + RETIRE_DIST + LAG + 3;
      flip_flop(UPSET_QUEUE, '1, t + 2, "store queue parity");
      if ($urandom_range(1, 0))
        check_at(r, LSC_REG_STATUS, status_of(ST_RUN, 0), STATE_AND_CAUSE, "on the release edge");
      else
        check_at(r + 1, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_QUEUE_PARITY)),
                 STATE_AND_CAUSE, "one edge after the release");
      settle_flips();
      tick(10);
      check_eq("release edge of the store to 0x304", r, model.requests[id].released_edge);
      check_eq("edge QUEUE_PARITY is recorded on", r + 1, model.last_queue_fatal_edge);
      check_failed(cause_bit(CAUSE_QUEUE_PARITY), r + 1, "store to 0x304");
    end else begin
      // all three released behind the system, then ISOLATED or FROZEN and DRAIN, with the
      // oldest store on the port and the other two in the queue
      for (int n = 0; n < 400 && model.writes_in_flight() < 3; n++) tick();
      if (model.writes_in_flight() != 3) tb_error("testbench: the three stores were not released");
      e0 = next_edge() + 1;
      before_edge(e0);
      if (mode == QUEUE_ISOLATED) begin
        vif.pair_isolate = 1;
        held_state = ST_ISOLATED;
      end else begin
        vif.rb_req = 1;
        held_state = ST_DRAIN;
      end
      a = e0 + 8;
      flip_flop(UPSET_QUEUE, '1, a, "store queue parity");

      // the head is checked on a + 1 with the port busy, so the cause is in on a + 2
      r = a + 1;
      if ($urandom_range(1, 0))
        check_at(r, LSC_REG_STATUS, status_of(held_state, 0), STATE_AND_CAUSE,
                 "on the edge the flipped head is checked");
      else
        check_at(r + 1, LSC_REG_STATUS, status_of(mode == QUEUE_ISOLATED ? ST_ISOLATED : ST_FAILED,
                                                  cause_bit(CAUSE_QUEUE_PARITY)), STATE_AND_CAUSE,
                 "one edge after the flipped head is checked");
      settle_flips();
      tick(4);
      check_eq("edge QUEUE_PARITY is recorded on", r + 1, model.last_queue_fatal_edge);
      sys_cfg.ready_percent = 100;
      if (mode == QUEUE_ISOLATED) begin
        tick(20);
        rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, (32'h1 << EV_ISOLATED) | (32'h1 << EV_FATAL));
        vif.pair_isolate = 0;
        model.final_check();
      end else begin
        vif.rb_req = 0;
        check_failed(cause_bit(CAUSE_QUEUE_PARITY), r + 1, "store at the head while draining");
      end
    end

    // only the first store reached the memory
    tick(10);
    if (!sys_mem.exists(30'(32'h300 >> 2))) tb_error("the store to 0x300 never reached the system");
    if (sys_mem.exists(30'(32'h304 >> 2))) tb_error("the store with bad parity reached the system");
    if (sys_mem.exists(30'(32'h308 >> 2))) tb_error("the store behind it reached the system");
    case (mode)
      QUEUE_RUN:
      measure($sformatf("RUN: store to 0x304 taken from M on %0d, released on %0d, FAILED on %0d", t,
                        r, model.last_queue_fatal_edge));
      QUEUE_ISOLATED:
      measure($sformatf("ISOLATED: store taken on %0d, parity flipped after %0d, cause recorded on %0d",
                        t, a, model.last_queue_fatal_edge));
      default:
      measure($sformatf("DRAIN: store taken on %0d, parity flipped after %0d, FAILED on %0d", t, a,
                        model.failed_edge));
    endcase
  endtask

  // a state parity error in every state the pair can be in
  task test_state_parity_fatal();
    for (int st = 0; st < 7; st++) state_parity_pass(3'(st));
  endtask

  task state_parity_pass(bit [2:0] st);
    prog_cfg_t c;
    longint a, e0, r;
    upset_bring_up();
    a = -1;
    case (st)
      ST_STOPPED: a = next_edge() + 3;
      ST_RUN: begin
        c = default_program();
        c.length = 600;
        random_system(1);
        make_program(c);
        start_program();
        tick($urandom_range(200, 20));
        a = next_edge() + 2;
      end
      ST_FROZEN: begin
        make_small_program(40);
        start_program();
        run_to_halt();
        fault[1].out_edge = next_edge() + 1;
        fault[1].out_bit = CMP_MISC_LSB;
        fault[1].out_cycles = 1;
        wait_state(ST_FROZEN, 40, "freeze");
        a = next_edge() + 3;
      end
      ST_DRAIN: begin
        // from FROZEN with an idle bus DRAIN lasts the one edge at which rb_req_i is seen
        make_small_program(40);
        start_program();
        run_to_halt();
        fault[0].out_edge = next_edge() + 1;
        fault[0].out_bit = CMP_RET_PC_LSB;
        fault[0].out_cycles = 1;
        wait_state(ST_FROZEN, 40, "freeze");
        e0 = next_edge() + 2;
        before_edge(e0);
        vif.rb_req = 1;
        a = e0 + 3;
      end
      ST_RESTORE: begin
        make_small_program(40);
        start_program();
        run_to_halt();
        e0 = next_edge() + 2;
        request_rollback(e0, r);
        a = r + $urandom_range(SW + 2, 0);
      end
      ST_ACKED: begin
        make_small_program(40);
        start_program();
        run_to_halt();
        vif.rb_req = 1;
        wait_state(ST_ACKED, SW + 60, "rollback");
        a = next_edge() + 3;
      end
      default: begin
        make_small_program(40);
        start_program();
        e0 = next_edge() + 2;
        before_edge(e0);
        vif.pair_isolate = 1;
        a = e0 + 3 + $urandom_range(6, 1);
      end
    endcase

    flip_flop(UPSET_STATE_PARITY, '1, a, "state parity");
    if (st != ST_STOPPED && $urandom_range(1, 0))
      check_at(a, LSC_REG_STATUS, status_of(st, 0), STATE_AND_CAUSE, "state with the parity flipped");
    else
      check_at(a + 1, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_STATE_PARITY)),
               STATE_AND_CAUSE, $sformatf("state parity flipped in state %0d", st));
    settle_flips();
    tick(4);
    vif.pair_isolate = 0;
    vif.rb_req = 0;
    check_failed(cause_bit(CAUSE_STATE_PARITY), a + 1, $sformatf("state %0d", st));
    measure($sformatf("state parity flipped in state %0d after edge %0d, FAILED on %0d", st, a,
                      model.failed_edge));
  endtask

  // a device read whose address after the restart differs from the held replay
  task test_replay_address_fatal();
    int at, z, base, dest, flip_bit, offset;
    longint id, first_request, t, f;
    logic [31:0] replay_addr, new_addr;
    longint unsigned issued_before;
    int unsigned flips_before;
    upset_bring_up();
    sys_cfg.ready_percent = 100;
    sys_cfg.latency_min = 8;
    sys_cfg.latency_max = 8;
    z = meet_zero();
    base = $urandom_range(SW - 4, 0);
    dest = base + 1;
    offset = 4 * $urandom_range(15, 0);
    flip_bit = $urandom_range(11, 6);
    replay_addr = DEV0_BASE | 32'(offset);
    new_addr = DEV0_BASE | (32'(offset) ^ (32'h1 << flip_bit));

    prog.delete();
    at = int'(boot_pc >> 2);
    put(at, encode_i(OP_LUI, base, z, $urandom_range(65535, 1)));
    for (int n = 0; n < 8; n++) put(at, meet_filler());
    put(at, encode_mem(OP_LW, dest, base, REGION_DEV0, offset));
    put(at, encode_i(OP_ADDI, dest + 1, dest, 1));
    for (int n = 0; n < 6; n++) put(at, meet_filler());
    put(at, encode_mem(OP_SW, dest + 1, z, REGION_MEM, 32'h240));
    meet_end_program(at);
    issued_before = model.device_reads_issued;
    start_program();

    // stopped while the read is outstanding, so its response fills the replay register
    for (int n = 0; n < 400 && sys_device_read_edge < 0; n++) tick();
    if (sys_device_read_edge < 0) begin
      tb_error("testbench: the device read never reached the system");
      return;
    end
    vif.rb_req = 1;
    wait_state(ST_ACKED, SW + 200, "rollback with the device read outstanding");
    check_eq("replay held at the restart", 1, model.replay_held);
    check_eq("replay address", replay_addr, model.replay_addr);
    rd_check(LSC_REG_STATUS, (32'h1 << LSC_STATUS_REPLAY_BIT) | (32'h1 << LSC_STATUS_HOLD_BIT) |
             32'(ST_ACKED), (32'h1 << LSC_STATUS_REPLAY_BIT) | (32'h1 << LSC_STATUS_HOLD_BIT) |
             STATE_AND_CAUSE);

    // both copies take the same other base address before they run again
    flips_before = faults_applied[0] + faults_applied[1];
    for (int copy = 0; copy < 2; copy++) begin
      fault[copy].reg_edge = next_edge();
      fault[copy].reg_idx = base;
      fault[copy].reg_bit = flip_bit;
    end
    tick(3);
    check_eq("base flips", flips_before + 2, faults_applied[0] + faults_applied[1]);
    first_request = model.next_request;
    vif.rb_req = 0;

    // checked on t + LAG + 2 and marked on the next edge, so the read leaves the buffer on
    // t + LAG + 4, where a matching read is answered, and FAILED follows on the edge after
    id = -1;
    for (int n = 0; n < 200 && id < 0; n++) begin
      tick();
      foreach (model.requests[k]) if (k >= first_request && model.requests[k].device && id < 0) id = k;
    end
    if (id < 0) begin
      tb_error("testbench: no device read after the restart");
      return;
    end
    t = model.requests[id].t;
    check_eq("device read address after the restart", new_addr, model.requests[id].addr);
    f = t + LAG + 5;
    if ($urandom_range(1, 0))
      check_at(f - 1, LSC_REG_STATUS, status_of(ST_RUN, 0), STATE_AND_CAUSE,
               "on the edge a matching read is answered");
    else
      check_at(f, LSC_REG_STATUS, status_of(ST_FAILED, cause_bit(CAUSE_REPLAY)), STATE_AND_CAUSE,
               "one edge after a matching read is answered");
    wait_state(ST_FAILED, 200, "REPLAY fatal");
    tick(4);
    check_eq("edge REPLAY is recorded on", f, model.last_replay_fatal_edge);
    check_eq("device reads on the system port", 1, model.device_reads_issued - issued_before);
    check_eq("device pops", 1, dev0_pops);
    check_eq("replays answered", 0, model.replays_answered);
    check_failed(cause_bit(CAUSE_REPLAY), f, $sformatf("device read 0x%08h against replay 0x%08h",
                                                      new_addr, replay_addr));
    check_eq("device pops at the end", 1, dev0_pops);
    measure($sformatf("device read 0x%08h against replay 0x%08h, checked on %0d, FAILED on %0d",
                      new_addr, replay_addr, t + LAG + 2, f));
  endtask

  // a fatal cause while ISOLATED is recorded only, and one on the isolation edge fails the pair
  task test_fatal_while_isolated();
    int word, other, first, second, code_bit;
    longint e0, iso, read, after, isolated_before;
    protection_start();
    start_scrub();
    e0 = next_edge() + 2;
    before_edge(e0);
    vif.pair_isolate = 1;
    iso = e0 + 3;
    check_at(iso, LSC_REG_IRQ_STATUS, 32'h0, 32'h1 << EV_ISOLATED, "isolation edge");
    check_at(iso + 4, LSC_REG_STATUS, status_of(ST_ISOLATED, 0), STATE_AND_CAUSE, "isolated");
    check_eq("ISOLATED entered", iso, model.last_isolate_edge);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED, 32'h1 << EV_ISOLATED);

    // two flips read by the scrub
    word = $urandom_range(SW - 1, 0);
    read = scrub_read_edge(word, next_edge() + SW + 8);
    after = read - 3 - $urandom_range(SW - 4, 0);
    two_bits(first, second);
    flip_word(word, first, after);
    flip_word(word, second, after + 1);
    check_at(read + 1, LSC_REG_STATUS, status_of(ST_ISOLATED, cause_bit(CAUSE_ECC)),
             STATE_AND_CAUSE, "ISOLATED after an uncorrectable scrub read");
    settle_flips();
    check_eq("first ECC fatal edge while ISOLATED", read + 1, model.first_ecc_fatal_edge);

    // corrections still counted
    other = (word + 1 + $urandom_range(SW - 2, 0)) % SW;
    code_bit = $urandom_range(CODE_W - 1, 0);
    flip_word(other, code_bit, next_edge() + 1);
    tick(SW + 4);
    rd_check(LSC_REG_ECC_CORRECTED, 1);
    vif.rb_req = 1;
    tick(SW + 20);
    vif.rb_req = 0;
    rd_check(LSC_REG_STATUS, status_of(ST_ISOLATED, cause_bit(CAUSE_ECC)), STATE_AND_CAUSE);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_ISOLATED | 32'h1 << EV_ECC_CORRECTED,
             (32'h1 << EV_ISOLATED) | (32'h1 << EV_FATAL) | (32'h1 << EV_ECC_CORRECTED));
    vif.pair_isolate = 0;
    model.final_check();

    // pair_isolate_i seen on the edge of the fatal cause: FAILED, never ISOLATED
    protection_start();
    start_scrub();
    word = $urandom_range(SW - 1, 0);
    read = scrub_read_edge(word, next_edge() + SW + 8);
    after = read - 4 - $urandom_range(SW - 5, 0);
    two_bits(first, second);
    isolated_before = model.last_isolate_edge;
    flip_word(word, first, after);
    flip_word(word, second, after + 1);
    before_edge(read + 1 - 3);
    vif.pair_isolate = 1;
    settle_flips();
    tick(8);
    check_eq("isolation never entered", isolated_before, model.last_isolate_edge);
    rd_check(LSC_REG_IRQ_STATUS, 32'h1 << EV_FATAL, (32'h1 << EV_ISOLATED) | (32'h1 << EV_FATAL));
    vif.pair_isolate = 0;
    check_failed(cause_bit(CAUSE_ECC), read + 1, "fatal cause on the isolation edge");
  endtask
