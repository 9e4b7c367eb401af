package jf_lsc_tb_pkg;

  // constants below are shared with the models and tests, so some stay unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  `include "jf_lsc_regmap.vh"

  // widest compare vector, 143 + 128 bits, in whole groups
  localparam int MAX_CMP_W = 288;
  localparam int MAX_WORDS = 64;

  // error bookkeeping
  int unsigned error_count = 0;
  int unsigned error_print_limit = 200;

  // numbered edges, -3 while rst_n is low, 0 on the first edge out of reset
  longint edge_num = -3;
  longint unsigned cycle_count = 0;
  longint unsigned cycle_limit = 400_000;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= error_print_limit) $display("%0t ERROR edge %0d: %s", $time, edge_num, msg);
    else if (error_count == error_print_limit + 1)
      $display("%0t further errors are not printed", $time);
  endfunction

  function automatic void tb_note(string msg);
    $display("%0t edge %0d: %s", $time, edge_num, msg);
  endfunction

  function automatic void check_eq(string what, longint unsigned expected, longint unsigned seen);
    if (expected != seen) tb_error($sformatf("%s expected 0x%0h seen 0x%0h", what, expected, seen));
  endfunction

  // instruction set of the behavioral core
  localparam bit [3:0] OP_ADD = 4'd0;
  localparam bit [3:0] OP_SUB = 4'd1;
  localparam bit [3:0] OP_XOR = 4'd2;
  localparam bit [3:0] OP_MIX = 4'd3;
  localparam bit [3:0] OP_ADDI = 4'd4;
  localparam bit [3:0] OP_LUI = 4'd5;
  localparam bit [3:0] OP_LW = 4'd6;
  localparam bit [3:0] OP_SW = 4'd7;
  localparam bit [3:0] OP_SB = 4'd8;
  localparam bit [3:0] OP_BEQ = 4'd9;
  localparam bit [3:0] OP_BNE = 4'd10;
  localparam bit [3:0] OP_BLTU = 4'd11;
  localparam bit [3:0] OP_JAL = 4'd12;
  localparam bit [3:0] OP_RETI = 4'd13;
  localparam bit [3:0] OP_ANDI = 4'd14;
  localparam bit [3:0] OP_HALT = 4'd15;

  // address regions selected by imm[15:12] of a load or store
  localparam bit [3:0] REGION_MEM = 4'd0;
  localparam bit [3:0] REGION_DEV0 = 4'd1;
  localparam bit [3:0] REGION_DEV1 = 4'd2;
  localparam bit [3:0] REGION_ERR = 4'd3;

  // system address map
  localparam bit [31:0] DEV0_BASE = 32'h8000_0000;
  localparam bit [31:0] DEV1_BASE = 32'h9000_0000;
  localparam bit [31:0] DEV_MASK = 32'hFFFF_F000;
  localparam bit [31:0] ERR_BASE = 32'h0000_F000;
  localparam bit [31:0] IRQ_ACK_ADDR = DEV1_BASE + 32'h10;
  localparam bit [31:0] HANDLER_PC = 32'h0000_8000;
  localparam bit [31:0] READ_ERROR_VALUE = 32'hE4E4_E4E4;

  // state words the program generator keeps for itself, counted from the top
  function automatic int epc_index(int words);
    return words - 1;
  endfunction

  function automatic int count_index(int words);
    return words - 2;
  endfunction

  function automatic int loop_index(int words);
    return words - 3;
  endfunction

  function automatic int zero_index(int words);
    return words - 4;
  endfunction

  // program memory, read by both core copies, HALT where nothing was written
  logic [31:0] prog[int];

  function automatic logic [31:0] fetch(logic [31:0] pc);
    int index;
    index = int'(pc >> 2);
    if (prog.exists(index)) return prog[index];
    return {OP_HALT, 28'h0};
  endfunction

  function automatic logic [31:0] encode_r(bit [3:0] op, int rd, int rs1, int rs2);
    return {op, 6'(rd), 6'(rs1), 6'(rs2), 10'h0};
  endfunction

  function automatic logic [31:0] encode_i(bit [3:0] op, int rd, int rs1, int imm);
    return {op, 6'(rd), 6'(rs1), 16'(imm)};
  endfunction

  function automatic logic [31:0] encode_mem(bit [3:0] op, int rd, int base, bit [3:0] region,
                                             int offset);
    return {op, 6'(rd), 6'(base), region, 12'(offset)};
  endfunction

  // device regions as the cores and the models see them, set with the DEVr registers
  logic [31:0] dev_base[2] = '{DEV0_BASE, DEV1_BASE};
  logic [31:0] dev_mask[2] = '{DEV_MASK, DEV_MASK};

  function automatic bit in_region(logic [31:0] addr, logic [31:0] base, logic [31:0] mask);
    return mask != 0 && ((addr ^ base) & mask) == 0;
  endfunction

  function automatic bit is_device(logic [31:0] addr);
    return in_region(addr, dev_base[0], dev_mask[0]) || in_region(addr, dev_base[1], dev_mask[1]);
  endfunction

  // one executed instruction, without the value of a load
  localparam int KIND_NONE = 0;
  localparam int KIND_READ = 1;
  localparam int KIND_WRITE = 2;

  typedef struct {
    logic [31:0] next_pc;
    bit wr_en;
    int idx;
    logic [31:0] value;
    int kind;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    bit halt;
  } exec_t;

  typedef struct {
    int rd;
    int rs1;
    int rs2;
    bit [3:0] op;
    logic [15:0] imm;
  } fields_t;

  function automatic fields_t decode(logic [31:0] instr, int words);
    fields_t f;
    f.op  = instr[31:28];
    f.rd  = int'(instr[27:22]) % words;
    f.rs1 = int'(instr[21:16]) % words;
    f.rs2 = int'(instr[15:10]) % words;
    f.imm = instr[15:0];
    return f;
  endfunction

  function automatic logic [31:0] effective_address(fields_t f, logic [31:0] base);
    logic [11:0] offset;
    offset = 12'(base + 32'(f.imm[11:0]));
    if (f.op != OP_SB) offset[1:0] = 2'b00;
    case (f.imm[15:12])
      REGION_DEV0: return DEV0_BASE | 32'(offset);
      REGION_DEV1: return DEV1_BASE | 32'(offset);
      REGION_ERR: return ERR_BASE | 32'(offset);
      default: return 32'(offset);
    endcase
  endfunction

  // source registers an instruction reads, for the load scoreboard
  function automatic void sources(fields_t f, output int first, output int second,
                                  output int count);
    first  = f.rs1;
    second = f.rs2;
    case (f.op)
      OP_ADD, OP_SUB, OP_XOR, OP_MIX: count = 2;
      OP_ADDI, OP_LUI, OP_ANDI, OP_LW: count = 1;
      OP_SW, OP_SB, OP_BEQ, OP_BNE, OP_BLTU: begin
        second = f.rd;
        count  = 2;
      end
      default: count = 0;
    endcase
  endfunction

  function automatic exec_t execute(logic [31:0] instr, logic [31:0] pc,
                                    logic [31:0] regs[MAX_WORDS], int words);
    exec_t   x;
    fields_t f;
    logic [31:0] a, b, d, simm, target;
    f = decode(instr, words);
    a = regs[f.rs1];
    b = regs[f.rs2];
    d = regs[f.rd];
    simm = {{16{f.imm[15]}}, f.imm};
    target = pc + (simm << 2);
    x = '{
        next_pc: pc + 4,
        wr_en: 0,
        idx: f.rd,
        value: 0,
        kind: KIND_NONE,
        addr: 0,
        wdata: 0,
        strb: 0,
        halt: 0
    };
    case (f.op)
      OP_ADD: {x.wr_en, x.value} = {1'b1, a + b};
      OP_SUB: {x.wr_en, x.value} = {1'b1, a - b};
      OP_XOR: {x.wr_en, x.value} = {1'b1, a ^ b};
      OP_MIX:
      {x.wr_en, x.value} = {
        1'b1, ((a << b[4:0]) | (a >> (6'd32 - {1'b0, b[4:0]}))) ^ 32'h9E37_79B9
      };
      OP_ADDI: {x.wr_en, x.value} = {1'b1, a + simm};
      OP_LUI: {x.wr_en, x.value} = {1'b1, f.imm, a[15:0]};
      OP_ANDI: {x.wr_en, x.value} = {1'b1, a & {16'h0, f.imm}};
      OP_LW: begin
        x.wr_en = 1;
        x.kind  = KIND_READ;
        x.addr  = effective_address(f, a);
        x.strb  = 4'hF;
      end
      OP_SW: begin
        x.kind  = KIND_WRITE;
        x.addr  = effective_address(f, a);
        x.wdata = d;
        x.strb  = 4'hF;
      end
      OP_SB: begin
        x.kind = KIND_WRITE;
        x.addr = effective_address(f, a);
        x.wdata = {4{d[7:0]}};
        x.strb = 4'b0001 << x.addr[1:0];
        x.addr[1:0] = 2'b00;
      end
      OP_BEQ: if (d == a) x.next_pc = target;
      OP_BNE: if (d != a) x.next_pc = target;
      OP_BLTU: if (d < a) x.next_pc = target;
      OP_JAL: begin
        x.wr_en   = 1;
        x.value   = pc + 4;
        x.next_pc = target;
      end
      OP_RETI: begin
        x.wr_en = 1;
        x.idx = epc_index(words);
        x.value = 32'd2;
        x.next_pc = regs[epc_index(words)] & ~32'h3;
      end
      default: begin
        x.halt = 1;
        x.next_pc = pc;
      end
    endcase
    return x;
  endfunction

  // system memory and devices, shared by the system model and the interpreter
  function automatic logic [31:0] mix32(logic [31:0] v);
    v = v ^ (v >> 16);
    v = v * 32'h7FEB_352D;
    v = v ^ (v >> 15);
    v = v * 32'h846C_A68B;
    return v ^ (v >> 16);
  endfunction

  logic [31:0] memory_seed = 32'h1234_5678;

  function automatic logic [31:0] initial_word(logic [29:0] word_addr);
    return mix32({2'b00, word_addr} ^ memory_seed);
  endfunction

  function automatic logic [31:0] fifo_value(int unsigned k);
    return mix32(32'(k) ^ 32'hF1F0_0000 ^ memory_seed);
  endfunction

  function automatic logic [31:0] counter_value(int unsigned k);
    return 32'hC000_0000 | 32'(k);
  endfunction

  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } dev_write_t;

  // system model settings
  typedef struct {
    int unsigned ready_percent;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned wlatency_min;
    int unsigned wlatency_max;
    bit read_errors;
    int unsigned write_error_percent;
  } sys_cfg_t;

  sys_cfg_t sys_cfg = '{100, 1, 4, 1, 4, 0, 0};

  // what the system saw, kept here so the tests read it
  logic [31:0] sys_mem[bit [29:0]];
  dev_write_t dev_log[$];
  int unsigned dev0_pops = 0;
  int unsigned dev1_reads = 0;
  int unsigned irq_acks = 0;
  int unsigned sys_write_errors = 0;
  int unsigned sys_pending = 0;

  // a response the test injects while nothing is outstanding
  bit sys_stray_read = 0;
  bit sys_stray_write = 0;

  function automatic logic [31:0] mem_read(logic [31:0] addr);
    if (sys_mem.exists(addr[31:2])) return sys_mem[addr[31:2]];
    return initial_word(addr[31:2]);
  endfunction

  function automatic void mem_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    word = mem_read(addr);
    for (int b = 0; b < 4; b++) if (strb[b]) word[8*b+:8] = data[8*b+:8];
    sys_mem[addr[31:2]] = word;
  endfunction

  function automatic void sys_reset_contents();
    sys_mem.delete();
    dev_log.delete();
    dev0_pops = 0;
    dev1_reads = 0;
    irq_acks = 0;
    sys_write_errors = 0;
  endfunction

  // injected faults, one descriptor per copy: 0 is M, 1 is C
  typedef struct {
    // flip of compare vector bit out_bit in the out_cycles cycles sampled from edge out_edge on
    longint out_edge;
    int out_bit;
    int out_cycles;
    // flip of state word reg_idx bit reg_bit just after edge reg_edge
    longint reg_edge;
    int reg_idx;
    int reg_bit;
    // flip of compare vector bit ret_bit on each retire of the instruction at ret_pc, or of
    // any device read with ANY_DEVICE_READ
    logic [31:0] ret_pc;
    int ret_bit;
    int ret_left;
  } fault_t;

  localparam bit [31:0] ANY_DEVICE_READ = 32'hFFFF_FFFE;

  fault_t fault[2];
  int unsigned faults_applied[2] = '{0, 0};
  longint fault_applied_edge[2] = '{-1000, -1000};

  function automatic void fault_clear();
    for (int c = 0; c < 2; c++) begin
      fault[c] = '{
          out_edge: -1000,
          out_bit: 0,
          out_cycles: 0,
          reg_edge: -1000,
          reg_idx: 0,
          reg_bit: 0,
          ret_pc: 32'hFFFF_FFFF,
          ret_bit: 0,
          ret_left: 0
      };
    end
  endfunction

  // comparator flags forced by the failing self-test: 1 force, 2 forced, 3 release
  int force_groups = 0;

  // scoreboard statistics
  int unsigned compares = 0;

  `include "jf_lsc_apb_host.svh"

endpackage
