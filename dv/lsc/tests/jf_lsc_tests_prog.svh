  // random programs for the behavioral core, run alone on the interpreter for the expected end
  typedef struct {
    int length;
    int loops;
    int window_words;
    int device_percent;
    int device_write_percent;
    int branch_percent;
    bit read_errors;
    bit handler;
  } prog_cfg_t;

  logic [31:0] boot_pc = 32'h0000_0100;
  int dev_log_base = 0;
  int unsigned acks_base = 0;
  logic [31:0] halt_pc = 0;
  longint program_start_edge = 0;
  jf_lsc_iss iss;
  bit interrupts_used = 0;
  int unsigned irq_raised = 0;
  bit irq_source_on = 0;
  bit noise_on = 0;

  function prog_cfg_t default_program();
    prog_cfg_t c;
    c.length = 300;
    c.loops = 4;
    c.window_words = 48;
    c.device_percent = 4;
    c.device_write_percent = 3;
    c.branch_percent = 8;
    c.read_errors = 0;
    c.handler = 0;
    return c;
  endfunction

  function int general_reg();
    return $urandom_range(zero_index(SW) - 1, 0);
  endfunction

  function int mem_offset(prog_cfg_t c);
    int window_base;
    window_base = 32'h200;
    return window_base + 4 * $urandom_range(c.window_words - 1, 0);
  endfunction

  function logic [31:0] random_alu();
    int pick;
    pick = $urandom_range(6, 0);
    case (pick)
      0: return encode_r(OP_ADD, general_reg(), general_reg(), general_reg());
      1: return encode_r(OP_SUB, general_reg(), general_reg(), general_reg());
      2: return encode_r(OP_XOR, general_reg(), general_reg(), general_reg());
      3: return encode_r(OP_MIX, general_reg(), general_reg(), general_reg());
      4: return encode_i(OP_ADDI, general_reg(), general_reg(), $urandom_range(65535, 0));
      5: return encode_i(OP_LUI, general_reg(), zero_index(SW), $urandom_range(65535, 0));
      default: return encode_i(OP_ANDI, general_reg(), general_reg(), $urandom_range(65535, 0));
    endcase
  endfunction

  // one straight-line instruction, a forward branch counting as one
  function logic [31:0] random_instruction(prog_cfg_t c, int room);
    int pick, base;
    pick = $urandom_range(99, 0);
    base = $urandom_range(3, 0) == 0 ? general_reg() : zero_index(SW);
    if (pick < c.device_percent)
      return encode_mem(OP_LW, general_reg(), zero_index(SW),
                        $urandom_range(1, 0) ? REGION_DEV0 : REGION_DEV1, 4 * $urandom_range(15, 0));
    pick -= c.device_percent;
    if (pick < c.device_write_percent)
      return encode_mem(OP_SW, general_reg(), zero_index(SW),
                        $urandom_range(1, 0) ? REGION_DEV0 : REGION_DEV1, 32 + 4 * $urandom_range(15, 0));
    pick -= c.device_write_percent;
    if (pick < c.branch_percent && room > 1) begin
      bit [3:0] op;
      op = $urandom_range(2, 0) == 0 ? OP_BEQ : ($urandom_range(1, 0) ? OP_BNE : OP_BLTU);
      if ($urandom_range(4, 0) == 0)
        return encode_i(OP_JAL, general_reg(), 0, $urandom_range(room < 5 ? room : 5, 1));
      return encode_i(op, general_reg(), general_reg(), $urandom_range(room < 5 ? room : 5, 1));
    end
    pick = $urandom_range(99, 0);
    if (pick < 20) return encode_mem(OP_LW, general_reg(), base, REGION_MEM, mem_offset(c));
    if (pick < 38) return encode_mem(OP_SW, general_reg(), base, REGION_MEM, mem_offset(c));
    if (pick < 44) return encode_mem(OP_SB, general_reg(), base, REGION_MEM, mem_offset(c) + $urandom_range(3, 0));
    if (pick < 47 && c.read_errors)
      return encode_mem(OP_LW, general_reg(), zero_index(SW), REGION_ERR, 4 * $urandom_range(63, 0));
    return random_alu();
  endfunction

  function void put(ref int at, input logic [31:0] instr);
    prog[at] = instr;
    at++;
  endfunction

  // fills program memory from BOOT_PC and the handler, and runs the interpreter
  function void make_program(prog_cfg_t c);
    int at, emitted, segment, loop_reg, zero_reg, count_reg;
    prog.delete();
    zero_reg = zero_index(SW);
    loop_reg = loop_index(SW);
    count_reg = count_index(SW);
    at = int'(boot_pc >> 2);

    // every general word gets a value
    for (int k = 0; k < zero_reg; k++) begin
      put(at, encode_i(OP_LUI, k, zero_reg, $urandom_range(65535, 0)));
      put(at, encode_i(OP_ADDI, k, k, $urandom_range(65535, 0)));
    end

    emitted = 0;
    while (emitted < c.length) begin
      // a loop, its body without branches, bounded by its own counter
      if (c.loops > 0 && $urandom_range(c.length / (c.loops + 1), 0) == 0) begin
        int body, first;
        body = $urandom_range(6, 2);
        put(at, encode_i(OP_ANDI, loop_reg, loop_reg, 0));
        put(at, encode_i(OP_ADDI, loop_reg, loop_reg, $urandom_range(5, 2)));
        first = at;
        for (int k = 0; k < body; k++) begin
          prog_cfg_t straight;
          straight = c;
          straight.branch_percent = 0;
          put(at, random_instruction(straight, 0));
        end
        put(at, encode_i(OP_ADDI, loop_reg, loop_reg, -1));
        put(at, encode_i(OP_BNE, loop_reg, zero_reg, first - at));
        emitted += body + 4;
        continue;
      end
      segment = $urandom_range(12, 4);
      for (int k = 0; k < segment; k++) put(at, random_instruction(c, segment - k));
      emitted += segment;
    end
    put(at, {OP_HALT, 28'h0});
    halt_pc = 32'(at - 1) << 2;

    // interrupt handler: count, acknowledge to the device, return
    at = int'(HANDLER_PC >> 2);
    put(at, encode_i(OP_ADDI, count_reg, count_reg, 1));
    put(at, encode_mem(OP_SW, count_reg, zero_reg, REGION_DEV1, IRQ_ACK_ADDR[11:0]));
    put(at, encode_r(OP_RETI, 0, 0, 0));

    sys_cfg.read_errors = c.read_errors;
    iss = new(SW, boot_pc, c.read_errors);
    iss.take_system();
    iss.run(200000);
    if (!iss.halted) tb_error("testbench: the program does not halt on the interpreter");
    measure($sformatf("program of %0d words, %0d instructions executed on the interpreter",
                      prog.size(), iss.steps));
  endfunction

  // a short program for the tests that need the pair running
  function void make_small_program(int length = 40);
    prog_cfg_t c;
    c = default_program();
    c.length = length;
    c.loops = 1;
    make_program(c);
  endfunction

  // the interpreter starts from the system as it is when the pair starts
  task start_program();
    dev_log_base = dev_log.size();
    acks_base = irq_acks;
    iss = new(SW, boot_pc, sys_cfg.read_errors);
    iss.take_system();
    iss.run(200000);
    program_start_edge = next_edge();
    start_pair(boot_pc);
  endtask

  // the committed PC reaches the halt, and every released write has left
  task run_to_halt(int max_cycles = 200000);
    int n;
    for (n = 0; n < max_cycles; n++) begin
      if (model.state == ST_RUN && model.safe_pc == halt_pc && !fcu_busy && !vif.mismatch &&
          !irq_source_on && model.writes_in_flight() == 0)
        break;
      if (model.state == ST_ISOLATED || model.state == ST_FAILED) break;
      tick();
    end
    if (n == max_cycles)
      tb_error($sformatf("program did not halt in %0d cycles (safe pc 0x%08h, halt 0x%08h, state %0d)",
                         max_cycles, model.safe_pc, halt_pc, model.state));
    tick(40);
    measure($sformatf("halted %0d cycles after start, %0d commits, %0d rollbacks",
                      next_edge() - program_start_edge, model.commits, fcu_rollbacks));
  endtask

  // the safe state through one more rollback, the memory and the devices against the interpreter
  task check_final_state(bit interrupts = 0);
    dev_write_t seen[$];
    int acks;
    if (model.state != ST_RUN) begin
      tb_error($sformatf("final check: state %0d, not RUN", model.state));
      return;
    end
    fcu_rollback();
    tick(LAG + 8);
    model.final_check();

    for (int k = 0; k < SW; k++) begin
      if (k == epc_index(SW) && interrupts) begin
        if (!(model.safe[k] inside {0, 2}))
          tb_error($sformatf("final state: word %0d (return) is 0x%08h", k, model.safe[k]));
      end else if (k == count_index(SW) && interrupts) begin
        if (model.safe[k] != irq_acks - acks_base)
          tb_error($sformatf("final state: %0d interrupts counted, %0d acknowledged to the device",
                             model.safe[k], irq_acks - acks_base));
      end else if (model.safe[k] !== (iss.regs[k] ^ 32'(k == 0 && model.break_kind == "final")))
        tb_error($sformatf("final state: word %0d is 0x%08h, interpreter 0x%08h", k, model.safe[k],
                           iss.regs[k]));
    end
    check_eq("final state: pc", iss.pc, model.safe_pc);

    // memory, both ways
    foreach (iss.mem[a])
      if (mem_read({a, 2'b00}) !== iss.mem[a])
        tb_error($sformatf("final memory: 0x%08h holds 0x%08h, interpreter 0x%08h", {a, 2'b00},
                           mem_read({a, 2'b00}), iss.mem[a]));
    foreach (sys_mem[a])
      if (!iss.mem.exists(a) && sys_mem[a] !== initial_word(a))
        tb_error($sformatf("final memory: 0x%08h written to 0x%08h, the interpreter never wrote it",
                           {a, 2'b00}, sys_mem[a]));

    // devices: each pop once, each write once and in order
    foreach (dev_log[k]) if (k >= dev_log_base && dev_log[k].addr != IRQ_ACK_ADDR) seen.push_back(dev_log[k]);
    check_eq("device pops", iss.pops, dev0_pops);
    check_eq("device counter reads", iss.counter_reads, dev1_reads);
    check_eq("device writes", iss.dev_writes.size(), seen.size());
    foreach (seen[k]) begin
      if (k >= iss.dev_writes.size()) break;
      if (seen[k].addr != iss.dev_writes[k].addr || seen[k].data != iss.dev_writes[k].data ||
          seen[k].strb != iss.dev_writes[k].strb)
        tb_error($sformatf("device write %0d: 0x%08h data 0x%08h, interpreter 0x%08h data 0x%08h", k,
                           seen[k].addr, seen[k].data, iss.dev_writes[k].addr, iss.dev_writes[k].data));
    end
    if (interrupts && irq_acks == acks_base) tb_error("no interrupt was taken");
    measure($sformatf("final state equal to the interpreter: %0d words, %0d memory words, %0d device pops, %0d device writes",
                      SW, iss.mem.size(), iss.pops, seen.size()));
  endtask

  // random bus timing for a program run
  function void random_system(bit backpressure);
    sys_cfg.ready_percent = backpressure ? $urandom_range(90, 40) : 100;
    sys_cfg.latency_min = $urandom_range(3, 1);
    sys_cfg.latency_max = sys_cfg.latency_min + $urandom_range(backpressure ? 20 : 6, 0);
    sys_cfg.wlatency_min = $urandom_range(3, 1);
    sys_cfg.wlatency_max = sys_cfg.wlatency_min + $urandom_range(10, 0);
    sys_cfg.write_error_percent = 0;
  endfunction

  // inputs beside the interrupt toggle at random
  task input_noise();
    while (noise_on) begin
      tick($urandom_range(20, 1));
      vif.in = {$urandom() & ~32'h1} | vif.in[0];
    end
  endtask

  // the interrupt source: raised at random, lowered when the handler's acknowledge reaches it
  task irq_source(int count);
    int unsigned acks;
    irq_source_on = 1;
    for (int k = 0; k < count; k++) begin
      tick($urandom_range(120, 20));
      acks = irq_acks;
      vif.in[0] = 1;
      irq_raised++;
      for (int n = 0; n < 20000 && irq_acks == acks; n++) tick();
      vif.in[0] = 0;
    end
    irq_source_on = 0;
  endtask

  task bring_up();
    sys_reset_contents();
    reset_block(4);
    config_devices();
  endtask
