module jf_lsc_core #(
    parameter int ID = 0,
    parameter int STATE_WORDS = 40,
    parameter int MISC_W = 64,
    parameter int IN_W = 16,
    parameter int RETIRE_DIST = 2
) (
    input  logic                     clk,
    output logic                     req_valid_o,
    input  logic                     req_ready_i,
    output logic                     req_write_o,
    output logic        [      31:0] req_addr_o,
    output logic        [      31:0] req_wdata_o,
    output logic        [       3:0] req_strb_o,
    input  logic                     rsp_valid_i,
    input  logic        [      31:0] rsp_data_i,
    input  logic                     rsp_error_i,
    output logic                     ret_valid_o,
    output logic        [      31:0] ret_pc_o,
    output logic                     ret_wr_en_o,
    output logic        [       5:0] ret_wr_idx_o,
    output logic        [      31:0] ret_wr_data_o,
    output logic                     ret_bus_o,
    output logic        [MISC_W-1:0] misc_o,
    input  logic        [  IN_W-1:0] in_i,
    input  logic                     run_i,
    input  logic                     restore_valid_i,
    input  logic                     restore_pc_i,
    input  logic        [       5:0] restore_idx_i,
    input  logic        [      31:0] restore_data_i,
    // instructions issued since run rose, of the request on the port
    output int unsigned              seq_o
);

  import jf_lsc_tb_pkg::*;

  localparam int CMP_W = CMP_MISC_LSB + MISC_W;
  localparam int QUEUE_DEPTH = 16;

  typedef struct {
    int unsigned id;
    logic [31:0] pc;
    logic [31:0] next_pc;
    bit wr_en;
    int idx;
    logic [31:0] data;
    bit bus;
    bit load;
    bit done;
    bit started;
    int wait_cycles;
  } entry_t;

  // architectural state, written only by retiring work and restore beats
  logic [31:0] regs[MAX_WORDS];
  logic [31:0] pc;

  // pipeline, dropped while run is low
  entry_t queue[$];
  int unsigned loads[$];
  bit pending[MAX_WORDS];
  bit req_q;
  bit req_write_q;
  logic [31:0] req_addr_q;
  logic [31:0] req_wdata_q;
  logic [3:0] req_strb_q;
  int unsigned req_id_q;
  int unsigned req_seq_q;
  int unsigned seq;
  int unsigned next_id;
  logic [IN_W-1:0] in_q;

  // outputs registered from the state, and the flips of an injected fault
  logic [CMP_W-1:0] vec_q;
  logic [CMP_W-1:0] flip;
  logic [CMP_W-1:0] vec;
  int unsigned seq_q;
  bit retire_q;
  bit head_faulty_q;

  // a retire fault hits once per run, and again after each restart while it recurs
  bit ret_fault_used;

  initial begin
    for (int k = 0; k < MAX_WORDS; k++) regs[k] = mix32(32'(k) + 32'(ID) * 100);
    pc = 32'hDEAD_0000;
    req_q = 0;
    seq = 0;
    next_id = 0;
    in_q = '0;
    vec_q = '0;
    flip = '0;
    seq_q = 0;
    retire_q = 0;
    head_faulty_q = 0;
    ret_fault_used = 0;
    foreach (pending[k]) pending[k] = 0;
  end

  function automatic logic [31:0] state_sum();
    logic [31:0] sum;
    sum = pc;
    for (int k = 0; k < STATE_WORDS; k++)
    sum ^= (regs[k] << (k % 32)) | (regs[k] >> (32 - (k % 32)));
    return sum;
  endfunction

  function automatic logic [MISC_W-1:0] misc_value();
    logic [MISC_W+31:0] value;
    logic [31:0] sum;
    sum   = state_sum();
    value = '0;
    for (int b = 0; b < MISC_W; b += 32)
    value[b+:32] = sum ^ mix32(32'(b) ^ 32'(queue.size())) ^ 32'(in_q);
    return value[MISC_W-1:0];
  endfunction

  function automatic bit head_ready();
    if (queue.size() == 0) return 0;
    return queue[0].started && queue[0].wait_cycles == 0 && (!queue[0].load || queue[0].done);
  endfunction

  function automatic logic [CMP_W-1:0] output_vector(output bit faulty);
    logic [CMP_W-1:0] v;
    v = '0;
    faulty = 0;
    v[CMP_REQ_VALID] = req_q;
    v[CMP_REQ_WRITE] = req_write_q;
    v[CMP_REQ_ADDR_LSB+:32] = req_addr_q;
    v[CMP_REQ_WDATA_LSB+:32] = req_wdata_q;
    v[CMP_REQ_STRB_LSB+:4] = req_strb_q;
    if (queue.size() > 0) begin
      v[CMP_RET_VALID] = head_ready();
      v[CMP_RET_PC_LSB+:32] = queue[0].next_pc;
      v[CMP_RET_WR_EN] = queue[0].wr_en;
      v[CMP_RET_IDX_LSB+:6] = 6'(queue[0].idx);
      v[CMP_RET_DATA_LSB+:32] = queue[0].data;
      v[CMP_RET_BUS] = queue[0].bus;
      if (head_ready() && fault[ID].ret_left > 0 && !ret_fault_used && (queue[0].pc == fault[ID].ret_pc ||
          (fault[ID].ret_pc == ANY_DEVICE_READ && queue[0].load && queue[0].bus))) begin
        v[fault[ID].ret_bit] = !v[fault[ID].ret_bit];
        faulty = 1;
      end
    end
    v[CMP_MISC_LSB+:MISC_W] = misc_value();
    return v;
  endfunction

  function automatic void push(logic [31:0] at, exec_t x, bit load, bit bus, bit started);
    entry_t e;
    e = '{
        id: next_id,
        pc: at,
        next_pc: x.next_pc,
        wr_en: x.wr_en,
        idx: x.idx,
        data: x.value,
        bus: bus,
        load: load,
        done: 0,
        started: started,
        wait_cycles: started ? RETIRE_DIST - 1 : 0
    };
    queue.push_back(e);
    next_id++;
    seq++;
  endfunction

  function automatic bit busy(int k);
    return pending[k];
  endfunction

  // one instruction, or none when a hazard holds it
  function automatic void issue();
    logic [31:0] instr, epc;
    fields_t f;
    exec_t   x;
    int first, second, count, epc_idx;
    bit irq;

    if (req_q || queue.size() >= QUEUE_DEPTH) return;
    epc_idx = epc_index(STATE_WORDS);
    epc = regs[epc_idx];
    irq = in_q[0];

    // interrupt entry and re-arm, each retiring as one instruction
    if (irq && epc[1:0] == 2'b00) begin
      x = '{
          next_pc: HANDLER_PC,
          wr_en: 1,
          idx: epc_idx,
          value: {pc[31:2], 2'b01},
          kind: KIND_NONE,
          addr: 0,
          wdata: 0,
          strb: 0,
          halt: 0
      };
      regs[epc_idx] = x.value;
      push(pc, x, 0, 0, 1);
      pc = HANDLER_PC;
      return;
    end
    if (!irq && epc[1:0] == 2'b10) begin
      x = '{
          next_pc: pc,
          wr_en: 1,
          idx: epc_idx,
          value: 0,
          kind: KIND_NONE,
          addr: 0,
          wdata: 0,
          strb: 0,
          halt: 0
      };
      regs[epc_idx] = 0;
      push(pc, x, 0, 0, 1);
      return;
    end

    instr = fetch(pc);
    f = decode(instr, STATE_WORDS);
    sources(f, first, second, count);
    if (count > 0 && busy(first)) return;
    if (count > 1 && busy(second)) return;
    x = execute(instr, pc, regs, STATE_WORDS);
    if (x.halt) return;
    if (x.wr_en && busy(x.idx)) return;

    case (x.kind)
      KIND_READ: begin
        // every older instruction retires before a device read is requested
        if (is_device(x.addr) && queue.size() != 0) return;
        req_q = 1;
        req_write_q = 0;
        req_addr_q = x.addr;
        req_wdata_q = 0;
        req_strb_q = 4'hF;
        req_id_q = next_id;
        req_seq_q = seq;
        pending[x.idx] = 1;
        push(pc, x, 1, is_device(x.addr), 0);
      end
      KIND_WRITE: begin
        req_q = 1;
        req_write_q = 1;
        req_addr_q = x.addr;
        req_wdata_q = x.wdata;
        req_strb_q = x.strb;
        req_id_q = next_id;
        req_seq_q = seq;
        push(pc, x, 0, 1, 0);
      end
      default: begin
        if (x.wr_en) regs[x.idx] = x.value;
        push(pc, x, 0, 0, 1);
      end
    endcase
    pc = x.next_pc;
  endfunction

  always @(posedge clk) begin
    logic [CMP_W-1:0] v;
    bit faulty;
    if (!run_i) begin
      queue.delete();
      loads.delete();
      foreach (pending[k]) pending[k] = 0;
      req_q = 0;
      req_write_q = 0;
      req_addr_q = 0;
      req_wdata_q = 0;
      req_strb_q = 0;
      seq = 0;
      in_q = '0;
      ret_fault_used = 0;
      if (restore_valid_i) begin
        if (restore_pc_i) pc = restore_data_i;
        else regs[restore_idx_i] = restore_data_i;
      end
    end else begin
      // read response, to the oldest outstanding load
      if (rsp_valid_i && loads.size() > 0) begin
        int unsigned id;
        id = loads.pop_front();
        foreach (queue[k]) begin
          if (queue[k].id == id) begin
            queue[k].data = rsp_error_i ? READ_ERROR_VALUE : rsp_data_i;
            queue[k].done = 1;
            regs[queue[k].idx] = queue[k].data;
            pending[queue[k].idx] = 0;
          end
        end
      end

      // retire offered in this cycle
      if (retire_q && queue.size() > 0) begin
        if (head_faulty_q) begin
          ret_fault_used = 1;
          fault[ID].ret_left--;
          faults_applied[ID]++;
          fault_applied_edge[ID] = edge_num + 1;
        end
        void'(queue.pop_front());
      end

      foreach (queue[k]) if (queue[k].started && queue[k].wait_cycles > 0) queue[k].wait_cycles--;

      // request handshake
      if (req_q && req_ready_i) begin
        foreach (queue[k]) begin
          if (queue[k].id == req_id_q) begin
            queue[k].started = 1;
            queue[k].wait_cycles = RETIRE_DIST - 1;
            if (queue[k].load) loads.push_back(req_id_q);
          end
        end
        req_q = 0;
      end

      in_q = in_i;
      issue();
    end

    v = output_vector(faulty);
    vec_q <= v;
    retire_q <= head_ready();
    head_faulty_q <= faulty;
    seq_q <= req_seq_q;
  end

  // injected faults, changed between edges
  always @(negedge clk) begin
    longint next;
    next = edge_num + 1;
    flip = '0;
    if (next >= fault[ID].out_edge && next < fault[ID].out_edge + fault[ID].out_cycles) begin
      flip[fault[ID].out_bit] = 1;
      faults_applied[ID]++;
      fault_applied_edge[ID] = next;
    end
    if (next == fault[ID].reg_edge + 1) begin
      regs[fault[ID].reg_idx][fault[ID].reg_bit] = !regs[fault[ID].reg_idx][fault[ID].reg_bit];
      faults_applied[ID]++;
      fault_applied_edge[ID] = fault[ID].reg_edge;
    end
  end

  // requests and retires are offered only while run is high
  always_comb begin
    vec = vec_q;
    vec[CMP_REQ_VALID] = vec_q[CMP_REQ_VALID] & run_i;
    vec[CMP_RET_VALID] = vec_q[CMP_RET_VALID] & run_i;
    vec = vec ^ flip;
  end

  assign req_valid_o = vec[CMP_REQ_VALID];
  assign req_write_o = vec[CMP_REQ_WRITE];
  assign req_addr_o = vec[CMP_REQ_ADDR_LSB+:32];
  assign req_wdata_o = vec[CMP_REQ_WDATA_LSB+:32];
  assign req_strb_o = vec[CMP_REQ_STRB_LSB+:4];
  assign ret_valid_o = vec[CMP_RET_VALID];
  assign ret_pc_o = vec[CMP_RET_PC_LSB+:32];
  assign ret_wr_en_o = vec[CMP_RET_WR_EN];
  assign ret_wr_idx_o = vec[CMP_RET_IDX_LSB+:6];
  assign ret_wr_data_o = vec[CMP_RET_DATA_LSB+:32];
  assign ret_bus_o = vec[CMP_RET_BUS];
  assign misc_o = vec[CMP_MISC_LSB+:MISC_W];
  assign seq_o = seq_q;

endmodule
