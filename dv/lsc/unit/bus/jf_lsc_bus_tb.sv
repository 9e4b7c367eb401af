module jf_lsc_bus_tb;

  parameter int STORE_DEPTH = 8;
  parameter int MAX_READS = 4;
  parameter int LAG = 2;
  parameter int RETIRE_DIST = 2;

  localparam int WINDOW = 12;
  localparam int HIST = 64;
  localparam int REPORT_LIMIT = 10;
  localparam int WRITE_PERIOD = RETIRE_DIST + LAG + 3;
  localparam int STALL_LIMIT = 3000;

  localparam logic [31:0] MEM_BASE = 32'h1000_0000;
  localparam logic [31:0] DEV0_BASE = 32'h8000_0000;
  localparam logic [31:0] DEV0_MASK = 32'hF000_0000;
  localparam logic [31:0] DEV1_BASE = 32'h4000_0000;
  localparam logic [31:0] DEV1_MASK = 32'hFFF0_0000;

  typedef enum int {
    K_ALU,
    K_LOAD,
    K_STORE,
    K_DEV
  } kind_t;

  typedef struct {
    kind_t kind;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } instr_t;

  // one request accepted from M
  typedef struct {
    int instr;
    bit write;
    bit dev;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    int accept_edge;
    int check_edge;
    int release_edge;
    bit at_system;
    bit dropped;
    bit bad;
  } req_t;

  // a read or write response the system owes
  typedef struct {
    int due;
    logic [31:0] data;
    bit error;
  } due_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic stop_i;
  logic m_req_valid_i;
  logic m_req_write_i;
  logic [31:0] m_req_addr_i;
  logic [31:0] m_req_wdata_i;
  logic [3:0] m_req_strb_i;
  logic m_req_ready_o;
  logic m_fire_o;
  logic m_rsp_valid_o;
  logic [31:0] m_rsp_data_o;
  logic m_rsp_error_o;
  logic commit_i;
  logic chk_req_fire_i;
  logic chk_req_write_i;
  logic chk_ret_valid_i;
  logic chk_ret_bus_i;
  logic [31:0] dev0_base_i;
  logic [31:0] dev0_mask_i;
  logic [31:0] dev1_base_i;
  logic [31:0] dev1_mask_i;
  logic sys_req_valid_o;
  logic sys_req_ready_i;
  logic sys_req_write_o;
  logic [31:0] sys_req_addr_o;
  logic [31:0] sys_req_wdata_o;
  logic [3:0] sys_req_strb_o;
  logic sys_rsp_valid_i;
  logic [31:0] sys_rsp_data_i;
  logic sys_rsp_error_i;
  logic sys_wrsp_valid_i;
  logic sys_wrsp_error_i;
  logic in_hold_o;
  logic drained_o;
  logic queue_parity_err_o;
  logic queue_control_err_o;
  logic request_err_o;
  logic port_err_o;
  logic read_err_o;
  logic replay_fatal_o;
  logic replay_held_o;
  logic bus_error_o;

  jf_lsc_bus #(
      .STORE_DEPTH(STORE_DEPTH),
      .MAX_READS  (MAX_READS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop_i            (stop_i),
      .m_req_valid_i     (m_req_valid_i),
      .m_req_write_i     (m_req_write_i),
      .m_req_addr_i      (m_req_addr_i),
      .m_req_wdata_i     (m_req_wdata_i),
      .m_req_strb_i      (m_req_strb_i),
      .m_req_ready_o     (m_req_ready_o),
      .m_fire_o          (m_fire_o),
      .m_rsp_valid_o     (m_rsp_valid_o),
      .m_rsp_data_o      (m_rsp_data_o),
      .m_rsp_error_o     (m_rsp_error_o),
      .commit_i          (commit_i),
      .chk_req_fire_i    (chk_req_fire_i),
      .chk_req_write_i   (chk_req_write_i),
      .chk_ret_valid_i   (chk_ret_valid_i),
      .chk_ret_bus_i     (chk_ret_bus_i),
      .dev0_base_i       (dev0_base_i),
      .dev0_mask_i       (dev0_mask_i),
      .dev1_base_i       (dev1_base_i),
      .dev1_mask_i       (dev1_mask_i),
      .sys_req_valid_o   (sys_req_valid_o),
      .sys_req_ready_i   (sys_req_ready_i),
      .sys_req_write_o   (sys_req_write_o),
      .sys_req_addr_o    (sys_req_addr_o),
      .sys_req_wdata_o   (sys_req_wdata_o),
      .sys_req_strb_o    (sys_req_strb_o),
      .sys_rsp_valid_i   (sys_rsp_valid_i),
      .sys_rsp_data_i    (sys_rsp_data_i),
      .sys_rsp_error_i   (sys_rsp_error_i),
      .sys_wrsp_valid_i  (sys_wrsp_valid_i),
      .sys_wrsp_error_i  (sys_wrsp_error_i),
      .in_hold_o         (in_hold_o),
      .drained_o         (drained_o),
      .queue_parity_err_o(queue_parity_err_o),
      .queue_control_err_o(queue_control_err_o),
      .request_err_o     (request_err_o),
      .port_err_o        (port_err_o),
      .read_err_o        (read_err_o),
      .replay_fatal_o    (replay_fatal_o),
      .replay_held_o     (replay_held_o),
      .bus_error_o       (bus_error_o)
  );

  always #5 clk = ~clk;

  // stimulus knobs, set by each test
  int p_gap;  // percent of cycles M holds back a new request
  int p_slow;  // percent of cycles M holds back a retire
  int p_busy;  // percent of cycles the system is not ready
  int lat_min;  // read and write response latency in edges
  int lat_max;
  int p_stop;  // stops per 1000 cycles in RUN
  int p_spurious;  // percent of idle cycles with a stray read response
  int p_rsp_error;
  int restore_min;
  int restore_max;

  int unsigned seed;
  int unsigned run_seed;
  int passed;
  int failed;
  int errors;
  int edge_now;

  // program and accepted requests
  instr_t prog[$];
  req_t reqs[int];
  int next_seq;

  // model of the unit, the state after the current edge
  int md_buf[$];
  int md_store[$];
  int md_flight[$];
  int md_port;
  bit md_ready;
  bit md_drained;
  bit md_parity_err;
  bit md_fatal;
  bit md_bus_error;
  bit md_hold;
  bit md_write_first;
  bit md_replay_rsp;
  bit rp_valid;
  int rp_instr;
  logic [31:0] rp_addr;
  logic [31:0] rp_data;
  bit rp_error;

  // properties across stops
  int committed_writes[$];
  int issued_writes;
  bit dev_seen[int];
  int write_loads[int];
  int write_seq[int];
  int sys_outstanding;
  int sys_outstanding_was;
  bit port_was_valid;
  bit port_was_taken;

  // M
  bit running;
  int issue_ptr;
  int retire_ptr;
  int committed_ptr;
  bit pres_valid;
  int pres_instr;
  bit fault_dev_addr;
  int core_seq[int];
  int core_acc[int];
  int core_rsp[int];
  int core_reads[$];
  int last_commit_edge;

  // recovery control as the unit sees it
  bit state_run;
  bit stop_request;
  int stop_edge;
  int restart_wait;
  bit stopped;
  int stops;
  bit h_cmp[HIST];
  bit h_fire[HIST];
  bit h_write[HIST];
  int h_seq[HIST];
  bit h_ret[HIST];
  bit h_bus[HIST];
  int h_rinstr[HIST];
  int chk_seq;
  int chk_rinstr;

  // system side
  due_t sys_reads[$];
  due_t sys_writes[$];
  int dev_pops;
  bit rsp_is_real;

  // driven this cycle
  bit ret_valid;
  bit ret_bus;
  int ret_instr;

  // statistics of the current test
  int accept_edges[$];
  int ready_edges[$];
  int load_edges[$];
  int replay_answers;
  int kept_writes;

  function automatic int unsigned below(int unsigned limit);
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return (limit == 0) ? 0 : seed % limit;
  endfunction

  function automatic int between(int low, int high);
    return low + int'(below(high - low + 1));
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("  edge %0d: %s", edge_now, text);
  endfunction

  // programs

  // every device read and device write has an address of its own
  function automatic logic [31:0] dev_addr(int index);
    return DEV0_BASE | (32'(index) << 2);
  endfunction

  function automatic int dev_index(logic [31:0] addr);
    return int'((addr & ~DEV1_MASK) >> 2);
  endfunction

  function automatic bit in_dev(logic [31:0] addr);
    return (((addr ^ dev0_base_i) & dev0_mask_i) == 0 && dev0_mask_i != 0) ||
        (((addr ^ dev1_base_i) & dev1_mask_i) == 0 && dev1_mask_i != 0);
  endfunction

  function automatic instr_t make(kind_t kind, int index, int word);
    instr_t instr;
    instr.kind  = kind;
    instr.strb  = 4'hF;
    instr.wdata = {16'(index), 16'(below(65536))};
    case (kind)
      K_DEV:
      instr.addr = (below(4) == 0 && dev1_mask_i != 0) ? (DEV1_BASE | 32'(index) << 2) :
          dev_addr(index);
      K_STORE: begin
        instr.addr = (below(10) == 0) ? dev_addr(index) : MEM_BASE + 32'(word) * 4;
        instr.strb = 4'(between(1, 15));
      end
      default: instr.addr = MEM_BASE + 32'(word) * 4 + 32'(below(4));
    endcase
    return instr;
  endfunction

  function automatic void random_program(int length, int pct_alu, int pct_load, int pct_store,
                                         int words);
    prog.delete();
    for (int index = 0; index < length; index++) begin
      int pick;
      kind_t kind;
      pick = int'(below(100));
      if (pick < pct_alu) kind = K_ALU;
      else if (pick < pct_alu + pct_load) kind = K_LOAD;
      else if (pick < pct_alu + pct_load + pct_store) kind = K_STORE;
      else kind = K_DEV;
      prog.push_back(make(kind, index, int'(below(words))));
    end
  endfunction

  function automatic void add(kind_t kind, int word);
    prog.push_back(make(kind, prog.size(), word));
  endfunction

  // model queries

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (md_flight[i]) if (reqs[md_flight[i]].at_system) count++;
    return count;
  endfunction

  function automatic bit reserved();
    bit dev_flight;
    dev_flight = 1'b0;
    foreach (md_flight[i]) if (reqs[md_flight[i]].dev) dev_flight = 1'b1;
    return rp_valid || dev_flight;
  endfunction

  function automatic bit same_word_queued(int seq);
    foreach (md_store[i]) begin
      if (reqs[md_store[i]].addr[31:2] == reqs[seq].addr[31:2]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit cleared(int seq);
    return reqs[seq].check_edge >= 0 && reqs[seq].release_edge >= 0;
  endfunction

  function automatic bit model_idle();
    return md_buf.size() == 0 && md_store.size() == 0 && md_flight.size() == 0 && md_port < 0;
  endfunction

  // comparisons against the model

  task automatic check_registered();
    if (m_req_ready_o !== md_ready)
      error($sformatf("m_req_ready_o %b, expected %b", m_req_ready_o, md_ready));
    if (sys_req_valid_o !== (md_port >= 0)) begin
      error($sformatf("sys_req_valid_o %b, expected %b", sys_req_valid_o, md_port >= 0));
    end else if (md_port >= 0) begin
      req_t req;
      req = reqs[md_port];
      if (sys_req_write_o !== req.write || sys_req_addr_o !== req.addr ||
          (req.write && (sys_req_wdata_o !== req.wdata || sys_req_strb_o !== req.strb))) begin
        error($sformatf(
              "system request %b %h %h %h, expected %b %h %h %h (instruction %0d)",
              sys_req_write_o,
              sys_req_addr_o,
              sys_req_wdata_o,
              sys_req_strb_o,
              req.write,
              req.addr,
              req.wdata,
              req.strb,
              req.instr
              ));
      end
    end
    if (drained_o !== md_drained)
      error($sformatf("drained_o %b, expected %b", drained_o, md_drained));
    // no upset is injected into these groups, so their checks stay quiet
    if ({queue_control_err_o, request_err_o, port_err_o, read_err_o} !== 4'b0000) begin
      error($sformatf("check errors %b (queue control, request, port, read) with no upset",
                      {queue_control_err_o, request_err_o, port_err_o, read_err_o}));
    end
    if (queue_parity_err_o !== md_parity_err) begin
      error($sformatf("queue_parity_err_o %b, expected %b", queue_parity_err_o, md_parity_err));
    end
    if (replay_fatal_o !== md_fatal) begin
      error($sformatf("replay_fatal_o %b, expected %b", replay_fatal_o, md_fatal));
    end
    if (bus_error_o !== md_bus_error) begin
      error($sformatf("bus_error_o %b, expected %b", bus_error_o, md_bus_error));
    end
    if (replay_held_o !== reserved()) begin
      error($sformatf("replay_held_o %b, expected %b", replay_held_o, reserved()));
    end
  endtask

  task automatic check_comb();
    bit take;
    bit valid;
    logic [31:0] data;
    bit rsp_error;
    take = sys_rsp_valid_i && outstanding() > 0;
    valid = 1'b0;
    data = 'x;
    rsp_error = 1'b0;
    if (take && !reqs[md_flight[0]].dropped) begin
      valid = 1'b1;
      data = sys_rsp_data_i;
      rsp_error = sys_rsp_error_i;
    end else if (md_replay_rsp) begin
      valid = 1'b1;
      data = rp_data;
      rsp_error = rp_error;
    end
    if (m_fire_o !== (m_req_valid_i && md_ready)) error("m_fire_o is not M's handshake");
    if (m_rsp_valid_o !== valid) begin
      error($sformatf("m_rsp_valid_o %b, expected %b", m_rsp_valid_o, valid));
    end else if (valid && (m_rsp_data_o !== data || m_rsp_error_o !== rsp_error)) begin
      error($sformatf(
            "M response %h %b, expected %h %b", m_rsp_data_o, m_rsp_error_o, data, rsp_error));
    end
    if (in_hold_o !== (md_hold || (stop_i && reserved()))) begin
      error($sformatf("in_hold_o %b, expected %b", in_hold_o, md_hold || (stop_i && reserved())));
    end
  endtask

  // M: requests in program order, retires in order

  function automatic bit can_retire(int index);
    if (index >= issue_ptr) return 1'b0;
    case (prog[index].kind)
      K_ALU:   return 1'b1;
      K_STORE: return core_acc.exists(index) && edge_now + 1 >= core_acc[index] + RETIRE_DIST;
      default: return core_rsp.exists(index);
    endcase
  endfunction

  task automatic plan_core();
    ret_valid = 1'b0;
    ret_bus = 1'b0;
    ret_instr = -1;
    m_req_valid_i = 1'b0;
    m_req_write_i = 1'b0;
    m_req_addr_i = '0;
    m_req_wdata_i = '0;
    m_req_strb_i = '0;
    if (!running) return;

    // ALUs pass the request stage at once
    while (issue_ptr < prog.size() && prog[issue_ptr].kind == K_ALU &&
           issue_ptr - retire_ptr < WINDOW) begin
      issue_ptr++;
    end

    if (retire_ptr < prog.size() && retire_ptr < issue_ptr && can_retire(
            retire_ptr
        ) && below(
            100
        ) >= p_slow) begin
      ret_valid = 1'b1;
      ret_bus   = prog[retire_ptr].kind == K_STORE || prog[retire_ptr].kind == K_DEV;
      ret_instr = retire_ptr;
    end

    // every older instruction retires no later than a device read's request
    if (!pres_valid && issue_ptr < prog.size() && issue_ptr - retire_ptr < WINDOW && below(
            100
        ) >= p_gap) begin
      if (prog[issue_ptr].kind != K_DEV || retire_ptr + int'(ret_valid) == issue_ptr) begin
        pres_valid = 1'b1;
        pres_instr = issue_ptr;
      end
    end

    if (pres_valid) begin
      instr_t instr;
      instr = prog[pres_instr];
      m_req_valid_i = 1'b1;
      m_req_write_i = instr.kind == K_STORE;
      m_req_addr_i = instr.addr;
      if (instr.kind == K_DEV && fault_dev_addr) m_req_addr_i = instr.addr ^ 32'h0000_0040;
      m_req_wdata_i = instr.kind == K_STORE ? instr.wdata : 32'h0BAD_F00D;
      m_req_strb_i  = instr.kind == K_STORE ? instr.strb : 4'h5;
    end
  endtask

  // recovery control: commits LAG + 2 edges after M's cycle, stops, restarts

  task automatic plan_ctrl();
    int t;
    int slot;
    commit_i = 1'b0;
    chk_req_fire_i = 1'b0;
    chk_req_write_i = 1'b0;
    chk_ret_valid_i = 1'b0;
    chk_ret_bus_i = 1'b0;
    chk_seq = -1;
    chk_rinstr = -1;
    stop_i = 1'b0;

    if (state_run && (stop_request || below(1000) < p_stop)) begin
      // the state leaves RUN on this edge, the stop edge is the next
      state_run = 1'b0;
      stop_request = 1'b0;
      stop_i = 1'b1;
    end

    t = edge_now - LAG - 2;
    slot = ((t % HIST) + HIST) % HIST;
    if (state_run && t >= 0 && h_cmp[slot]) begin
      commit_i = 1'b1;
      chk_req_fire_i = h_fire[slot];
      chk_req_write_i = h_write[slot];
      chk_ret_valid_i = h_ret[slot];
      chk_ret_bus_i = h_bus[slot];
      chk_seq = h_seq[slot];
      chk_rinstr = h_rinstr[slot];
      // fields are compared whatever the valid bits say, so they may carry anything
      if (!h_fire[slot]) chk_req_write_i = below(2) == 0;
      if (!h_ret[slot]) chk_ret_bus_i = below(2) == 0;
    end
  endtask

  // system: random backpressure and latency, responses in order

  task automatic plan_system();
    sys_req_ready_i = below(100) >= p_busy;
    sys_rsp_valid_i = 1'b0;
    sys_rsp_data_i = 32'(below(32'hFFFF_FFFF));
    sys_rsp_error_i = below(2) == 0;
    rsp_is_real = 1'b0;
    if (sys_reads.size() > 0 && sys_reads[0].due <= edge_now) begin
      sys_rsp_valid_i = 1'b1;
      sys_rsp_data_i = sys_reads[0].data;
      sys_rsp_error_i = sys_reads[0].error;
      rsp_is_real = 1'b1;
    end else if (sys_reads.size() == 0 && below(100) < p_spurious) begin
      sys_rsp_valid_i = 1'b1;
    end
    sys_wrsp_valid_i = 1'b0;
    sys_wrsp_error_i = below(2) == 0;
    if (sys_writes.size() > 0 && sys_writes[0].due <= edge_now) begin
      sys_wrsp_valid_i = 1'b1;
      sys_wrsp_error_i = sys_writes[0].error;
    end
  endtask

  // the model's step for the next edge, from the state and inputs of this cycle
  task automatic model_edge(bit fire, int fire_seq);
    int e;
    bit stop;
    bit commit;
    bit was_reserved;
    bit take;
    bit room;
    bit port_free;
    bit head_cleared;
    bit head_bad;
    bit write_go;
    bit enq;
    bit read_go;
    bit dev_go;
    bit replay_go;
    bit replay_bad;
    bit release_replay;
    int head;

    e = edge_now + 1;
    stop = stop_i;
    commit = commit_i && !stop;
    was_reserved = reserved();
    release_replay = 1'b0;

    // checks and releases
    if (commit && chk_req_fire_i) reqs[chk_seq].check_edge = e;
    if (commit && chk_ret_valid_i && chk_ret_bus_i) begin
      if (rp_valid) begin
        if (prog[chk_rinstr].kind != K_DEV || chk_rinstr != rp_instr) begin
          error($sformatf("retire of instruction %0d met the replay of %0d", chk_rinstr, rp_instr));
        end
        rp_valid = 1'b0;
        release_replay = 1'b1;
      end else begin
        int found;
        found = -1;
        foreach (md_store[i]) begin
          if (found < 0 && reqs[md_store[i]].release_edge < 0) found = md_store[i];
        end
        foreach (md_buf[i]) begin
          if (found < 0 && reqs[md_buf[i]].write && reqs[md_buf[i]].release_edge < 0) begin
            found = md_buf[i];
          end
        end
        if (found < 0 || reqs[found].instr != chk_rinstr) begin
          error($sformatf("retire of instruction %0d found no matching write", chk_rinstr));
        end else begin
          reqs[found].release_edge = e;
        end
      end
    end

    // decisions
    take = sys_rsp_valid_i && outstanding() > 0;
    room = md_flight.size() < MAX_READS || take;
    port_free = md_port < 0 || sys_req_ready_i;
    head_cleared = md_store.size() > 0 && cleared(md_store[0]);
    head_bad = head_cleared && reqs[md_store[0]].bad;
    enq = 1'b0;
    read_go = 1'b0;
    dev_go = 1'b0;
    replay_go = 1'b0;
    replay_bad = 1'b0;
    if (md_buf.size() > 0 && !stop) begin
      head = md_buf[0];
      if (reqs[head].write) begin
        enq = md_store.size() < STORE_DEPTH;
      end else if (!reqs[head].dev) begin
        read_go = !same_word_queued(head) && room && port_free && !md_write_first;
      end else if (reqs[head].check_edge >= 0 && reqs[head].check_edge < e && md_port < 0 &&
                   md_store.size() == 0 && md_flight.size() == 0) begin
        if (!rp_valid) dev_go = 1'b1;
        else if (reqs[head].addr == rp_addr) replay_go = 1'b1;
        else replay_bad = 1'b1;
      end
    end

    // A read leaving the buffer takes the port before a cleared write, unless
    // that write was passed over at an earlier free edge.
    write_go = head_cleared && !head_bad && port_free && !read_go;
    md_write_first = (md_write_first || (head_cleared && !head_bad && port_free && read_go)) &&
        !write_go;

    // system port register
    if (md_port >= 0 && sys_req_ready_i) begin
      if (!reqs[md_port].write) reqs[md_port].at_system = 1'b1;
      md_port = -1;
    end
    if (take) begin
      int taken;
      taken = md_flight.pop_front();
      if (!reqs[taken].at_system) error("model: response taken by a read not at the system");
      if (reqs[taken].dev) begin
        rp_valid = 1'b1;
        rp_instr = reqs[taken].instr;
        rp_addr  = reqs[taken].addr;
        rp_data  = sys_rsp_data_i;
        rp_error = sys_rsp_error_i;
      end
    end
    if (write_go) begin
      md_port = md_store.pop_front();
    end else if (read_go || dev_go) begin
      md_port = md_buf.pop_front();
      md_flight.push_back(md_port);
    end
    if (enq) md_store.push_back(md_buf.pop_front());
    if (replay_go) void'(md_buf.pop_front());

    md_replay_rsp = replay_go;
    md_fatal = replay_bad;
    md_parity_err = head_cleared && head_bad;
    md_bus_error = sys_wrsp_valid_i && sys_wrsp_error_i;

    // the stop edge keeps only writes both checked and released
    if (stop) begin
      int kept[$];
      bit gap;
      gap = 1'b0;
      foreach (md_store[i]) begin
        if (cleared(md_store[i]) && !gap) kept.push_back(md_store[i]);
        else gap = 1'b1;
      end
      md_store = kept;
      kept.delete();
      gap = 1'b0;
      foreach (md_buf[i]) begin
        if (reqs[md_buf[i]].write && cleared(md_buf[i]) && !gap) kept.push_back(md_buf[i]);
        else gap = 1'b1;
      end
      kept_writes += kept.size();
      md_buf = kept;
      foreach (md_flight[i]) reqs[md_flight[i]].dropped = 1'b1;
      if (was_reserved) md_hold = 1'b1;
    end
    if (release_replay) md_hold = 1'b0;

    if (fire && !stop) md_buf.push_back(fire_seq);
    md_ready   = md_buf.size() < 2;
    md_drained = md_port < 0 && outstanding() == 0 && md_store.size() == 0 && md_buf.size() == 0;
  endtask

  // properties seen at the port, independent of the model's timing
  task automatic watch_port();
    bit fresh;
    int index;
    fresh = sys_req_valid_o && (!port_was_valid || port_was_taken);
    if (fresh && sys_req_write_o) begin
      index = int'(sys_req_wdata_o[31:16]);
      if (index >= prog.size()) begin
        error($sformatf("write with unknown data %h issued", sys_req_wdata_o));
      end else if (issued_writes >= committed_writes.size()) begin
        error($sformatf("write of instruction %0d issued before its retire committed", index));
      end else if (committed_writes[issued_writes] != index ||
                   sys_req_addr_o !== prog[index].addr || sys_req_strb_o !== prog[index].strb ||
                   sys_req_wdata_o !== prog[index].wdata) begin
        error($sformatf(
              "write issued out of order: instruction %0d, expected %0d",
              index,
              committed_writes[issued_writes]
              ));
      end
      if (!write_seq.exists(
              index
          ) || !cleared(
              write_seq[index]
          ) || reqs[write_seq[index]].check_edge > edge_now ||
              reqs[write_seq[index]].release_edge > edge_now) begin
        error($sformatf("write of instruction %0d issued before its check and release", index));
      end
      issued_writes++;
      load_edges.push_back(edge_now);
      if (!write_loads.exists(index)) write_loads[index] = edge_now;
    end else if (fresh && in_dev(sys_req_addr_o)) begin
      index = dev_index(sys_req_addr_o);
      if (dev_seen.exists(index))
        error($sformatf("device read %0d reached the system twice", index));
      dev_seen[index] = 1'b1;
      if (index >= prog.size() || prog[index].kind != K_DEV || !core_seq.exists(index)) begin
        error($sformatf("device read %h matches no request of this run", sys_req_addr_o));
      end else if (reqs[core_seq[index]].check_edge < 0 ||
                   reqs[core_seq[index]].check_edge > edge_now) begin
        error($sformatf("device read %0d issued before its check", index));
      end
      if (port_was_valid || sys_outstanding_was != 0) begin
        error($sformatf("device read %0d issued with the port busy", index));
      end
      if (committed_ptr < index) begin
        error($sformatf(
              "device read %0d issued before instruction %0d committed", index, committed_ptr));
      end
      for (int i = issued_writes; i < committed_writes.size(); i++) begin
        if (committed_writes[i] < index) begin
          error($sformatf(
                "device read %0d issued before older write %0d", index, committed_writes[i]));
        end
      end
    end else if (fresh) begin
      load_edges.push_back(edge_now);
    end
  endtask

  // one cycle: check the registered outputs, drive, check the combinational
  // outputs, then step everything to the next edge
  task automatic cycle();
    bit fire;
    int fire_seq;
    int slot;

    check_registered();
    watch_port();
    plan_core();
    plan_ctrl();
    plan_system();
    #1;
    check_comb();

    // M's handshake and response
    fire = m_req_valid_i && m_req_ready_o;
    fire_seq = -1;
    if (fire) begin
      req_t   req;
      instr_t instr;
      instr = prog[pres_instr];
      req.instr = pres_instr;
      req.write = m_req_write_i;
      req.dev = instr.kind == K_DEV;
      req.addr = m_req_addr_i;
      req.wdata = m_req_wdata_i;
      req.strb = m_req_strb_i;
      req.accept_edge = edge_now + 1;
      req.check_edge = -1;
      req.release_edge = -1;
      req.at_system = 1'b0;
      req.dropped = 1'b0;
      req.bad = 1'b0;
      fire_seq = next_seq++;
      reqs[fire_seq] = req;
      core_seq[pres_instr] = fire_seq;
      core_acc[pres_instr] = edge_now + 1;
      if (req.write) write_seq[pres_instr] = fire_seq;
      else core_reads.push_back(pres_instr);
      accept_edges.push_back(edge_now + 1);
      issue_ptr  = pres_instr + 1;
      pres_valid = 1'b0;
    end
    if (m_rsp_valid_o) begin
      if (!running || core_reads.size() == 0) begin
        error("M received a response it did not ask for");
      end else begin
        int index;
        index = core_reads.pop_front();
        core_rsp[index] = edge_now + 1;
        if (md_replay_rsp) begin
          replay_answers++;
          if (index != rp_instr) error($sformatf("replay of %0d answered %0d", rp_instr, index));
        end else if (md_flight.size() > 0 && reqs[md_flight[0]].instr != index) begin
          error($sformatf("response of instruction %0d went to %0d", reqs[md_flight[0]].instr, index
                ));
        end
      end
    end
    if (ret_valid) retire_ptr++;

    // history for the commit LAG + 2 edges later
    slot = (edge_now + 1) % HIST;
    h_cmp[slot] = running;
    h_fire[slot] = fire;
    h_write[slot] = m_req_write_i;
    h_seq[slot] = fire_seq;
    h_ret[slot] = ret_valid;
    h_bus[slot] = ret_bus;
    h_rinstr[slot] = ret_instr;

    // commits as M's safe state sees them
    if (commit_i && chk_ret_valid_i) begin
      committed_ptr = chk_rinstr + 1;
      last_commit_edge = edge_now + 1;
      if (prog[chk_rinstr].kind == K_STORE) committed_writes.push_back(chk_rinstr);
    end

    model_edge(fire, fire_seq);

    // system acceptance and responses
    if (sys_req_ready_i) ready_edges.push_back(edge_now + 1);
    port_was_valid = sys_req_valid_o;
    port_was_taken = sys_req_valid_o && sys_req_ready_i;
    sys_outstanding_was = sys_outstanding;
    if (sys_req_valid_o && sys_req_ready_i) begin
      due_t item;
      item.due   = edge_now + between(lat_min, lat_max);
      item.error = below(100) < p_rsp_error;
      if (sys_req_write_o) begin
        sys_writes.push_back(item);
      end else begin
        if (in_dev(sys_req_addr_o)) begin
          item.data = 32'hD000_0000 + 32'(dev_pops++);
        end else begin
          item.data = sys_req_addr_o ^ 32'(below(32'hFFFF_FFFF));
        end
        sys_reads.push_back(item);
        sys_outstanding++;
      end
    end
    if (rsp_is_real) begin
      void'(sys_reads.pop_front());
      sys_outstanding--;
    end
    if (sys_wrsp_valid_i) void'(sys_writes.pop_front());

    // stop edge and restart
    if (stop_i) begin
      running = 1'b0;
      stopped = 1'b1;
      stops++;
      stop_edge = edge_now + 1;
      restart_wait = between(restore_min, restore_max);
      pres_valid = 1'b0;
      core_reads.delete();
      core_seq.delete();
      core_acc.delete();
      core_rsp.delete();
      for (int i = 0; i < HIST; i++) h_cmp[i] = 1'b0;
    end else if (stopped && edge_now + 1 > stop_edge + 1 && drained_o) begin
      if (restart_wait > 0) begin
        restart_wait--;
      end else begin
        // RUN and M's run rise on this edge
        stopped = 1'b0;
        running = 1'b1;
        state_run = 1'b1;
        issue_ptr = committed_ptr;
        retire_ptr = committed_ptr;
        if (rp_valid && prog[committed_ptr].kind != K_DEV) begin
          error("replay held, but the safe point is not a device read");
        end
      end
    end

    @(negedge clk);
    edge_now++;
  endtask

  // tests

  task automatic quiet_knobs();
    p_gap = 0;
    p_slow = 0;
    p_busy = 0;
    lat_min = 1;
    lat_max = 1;
    p_stop = 0;
    p_spurious = 0;
    p_rsp_error = 0;
    restore_min = 3;
    restore_max = 3;
  endtask

  task automatic start(int unsigned test_seed, int idle = 3);
    seed = test_seed ^ 32'h5bd1_e995 ^ (STORE_DEPTH << 8) ^ (MAX_READS << 16) ^ (LAG << 24) ^
        (run_seed * 32'h9e37_79b9);
    if (seed == 0) seed = 1;
    errors = 0;
    rst_n = 1'b0;
    stop_i = 1'b0;
    m_req_valid_i = 1'b0;
    m_req_write_i = 1'b0;
    m_req_addr_i = '0;
    m_req_wdata_i = '0;
    m_req_strb_i = '0;
    commit_i = 1'b0;
    chk_req_fire_i = 1'b0;
    chk_req_write_i = 1'b0;
    chk_ret_valid_i = 1'b0;
    chk_ret_bus_i = 1'b0;
    sys_req_ready_i = 1'b0;
    sys_rsp_valid_i = 1'b0;
    sys_rsp_data_i = '0;
    sys_rsp_error_i = 1'b0;
    sys_wrsp_valid_i = 1'b0;
    sys_wrsp_error_i = 1'b0;
    dev0_base_i = DEV0_BASE;
    dev0_mask_i = DEV0_MASK;
    dev1_base_i = DEV1_BASE;
    dev1_mask_i = DEV1_MASK;

    reqs.delete();
    next_seq = 0;
    md_buf.delete();
    md_store.delete();
    md_flight.delete();
    md_port = -1;
    md_ready = 1'b0;
    md_drained = 1'b0;
    md_parity_err = 1'b0;
    md_fatal = 1'b0;
    md_bus_error = 1'b0;
    md_hold = 1'b0;
    md_write_first = 1'b0;
    md_replay_rsp = 1'b0;
    rp_valid = 1'b0;
    rp_instr = -1;
    rp_addr = '0;
    rp_data = '0;
    rp_error = 1'b0;
    committed_writes.delete();
    issued_writes = 0;
    dev_seen.delete();
    write_loads.delete();
    write_seq.delete();
    sys_outstanding = 0;
    port_was_valid = 1'b0;
    port_was_taken = 1'b0;
    running = 1'b0;
    issue_ptr = 0;
    retire_ptr = 0;
    committed_ptr = 0;
    pres_valid = 1'b0;
    pres_instr = 0;
    fault_dev_addr = 1'b0;
    core_seq.delete();
    core_acc.delete();
    core_rsp.delete();
    core_reads.delete();
    last_commit_edge = 0;
    state_run = 1'b0;
    stop_request = 1'b0;
    stop_edge = 0;
    restart_wait = 0;
    stopped = 1'b0;
    stops = 0;
    for (int i = 0; i < HIST; i++) h_cmp[i] = 1'b0;
    sys_reads.delete();
    sys_writes.delete();
    dev_pops = 0;
    accept_edges.delete();
    ready_edges.delete();
    load_edges.delete();
    replay_answers = 0;
    kept_writes = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    edge_now = -1;
    // RUN and M's run rise together after a few idle edges
    if (idle > 0) repeat (idle) cycle();
    state_run = 1'b1;
    running   = 1'b1;
  endtask

  // run until every instruction has committed and the bus is idle
  task automatic run_program(int limit);
    int cycles;
    cycles = 0;
    while (!(committed_ptr == prog.size() && model_idle() && !stopped) && cycles < limit &&
           errors < REPORT_LIMIT) begin
      cycle();
      cycles++;
      if (edge_now - last_commit_edge > STALL_LIMIT && !stopped) begin
        error($sformatf(
              "no commit for %0d edges, %0d of %0d instructions committed",
              STALL_LIMIT,
              committed_ptr,
              prog.size()
              ));
        break;
      end
    end
    if (cycles >= limit) error($sformatf("program not finished in %0d cycles", limit));
    repeat (4) cycle();
  endtask

  task automatic finish_test(string name, bit all_writes = 1'b1);
    if (all_writes && issued_writes != committed_writes.size()) begin
      error($sformatf("%0d writes committed, %0d issued", committed_writes.size(), issued_writes));
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d requests, %0d writes issued, %0d stops, %0d replays, %0d kept)", name,
               next_seq, issued_writes, stops, replay_answers, kept_writes);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors);
    end
  endtask

  task automatic test_basic();
    start(1);
    quiet_knobs();
    prog.delete();
    add(K_STORE, 1);
    add(K_LOAD, 2);
    add(K_LOAD, 1);
    add(K_ALU, 0);
    add(K_DEV, 0);
    add(K_STORE, 3);
    add(K_LOAD, 3);
    add(K_STORE, 3);
    add(K_DEV, 0);
    add(K_LOAD, 4);
    add(K_ALU, 0);
    add(K_STORE, 5);
    run_program(2000);
    if (dev_seen.size() != 2)
      error($sformatf("%0d device reads seen, expected 2", dev_seen.size()));
    finish_test("directed requests");
  endtask

  task automatic test_random(string name, int unsigned test_seed, int length, int busy, int lat,
                             int stop_rate, int gap, int words);
    start(test_seed);
    quiet_knobs();
    p_busy = busy;
    lat_min = 1;
    lat_max = lat;
    p_stop = stop_rate;
    p_gap = gap;
    p_slow = gap;
    p_spurious = 5;
    p_rsp_error = 5;
    restore_min = 1;
    restore_max = 20;
    if (test_seed % 3 == 0) dev1_mask_i = '0;
    random_program(length, 20, 30, 38, words);
    run_program(length * 80 + 2000);
    finish_test(name);
  endtask

  // a burst of writes with the system always ready
  task automatic test_write_rate();
    int  half;
    int  count;
    real rate;
    real target;
    start(7);
    quiet_knobs();
    prog.delete();
    for (int index = 0; index < 240; index++) add(K_STORE, index % 64);
    run_program(4000);
    // the first write issues exactly RETIRE_DIST + LAG + 3 edges after acceptance
    if (!write_loads.exists(0) || write_loads[0] != reqs[0].accept_edge + WRITE_PERIOD) begin
      error($sformatf(
            "first write accepted at %0d issued at %0d, expected %0d",
            reqs[0].accept_edge,
            write_loads.exists(
                0
            ) ? write_loads[0] : -1,
            reqs[0].accept_edge + WRITE_PERIOD
            ));
    end
    half   = accept_edges.size() / 2;
    count  = accept_edges.size() - 1 - half;
    rate   = real'(count) / real'(accept_edges[accept_edges.size()-1] - accept_edges[half]);
    target = (STORE_DEPTH >= WRITE_PERIOD) ? 1.0 : real'(STORE_DEPTH) / real'(WRITE_PERIOD);
    $display("  write burst: %0.3f per cycle accepted, target %0.3f", rate, target);
    if (rate < target - 0.01) error($sformatf("write rate %0.3f below %0.3f", rate, target));
    count = load_edges.size() - 1 - half;
    rate  = real'(count) / real'(load_edges[load_edges.size()-1] - load_edges[half]);
    $display("  write burst: %0.3f per cycle issued", rate);
    if (rate < target - 0.01) error($sformatf("issue rate %0.3f below %0.3f", rate, target));
    finish_test("write burst rate");
  endtask

  // reads to distinct words, answered on the edge after acceptance
  task automatic test_read_rate();
    int  half;
    real rate;
    real target;
    start(8);
    quiet_knobs();
    prog.delete();
    for (int index = 0; index < 240; index++) add(K_LOAD, index % 64);
    run_program(4000);
    half = accept_edges.size() / 2;
    rate = real'(accept_edges.size() - 1 - half) /
        real'(accept_edges[accept_edges.size()-1] - accept_edges[half]);
    // one read holds its place from its load to its response, two edges
    target = (MAX_READS >= 2) ? 1.0 : 0.5;
    $display("  read burst: %0.3f per cycle accepted, target %0.3f", rate, target);
    if (rate < target - 0.01) error($sformatf("read rate %0.3f below %0.3f", rate, target));
    finish_test("read burst rate");
  endtask

  // Alternating writes and reads to distinct words at read latencies 1 to 4,
  // without and with backpressure. The target is one request per cycle unless
  // the read limit or the queue bounds it. A read is in flight for lat + 1
  // edges. A write retires after the read before it, which this core retires
  // lat + 3 edges after accepting it, so the write holds its queue slot for
  // max(RETIRE_DIST, lat + 3) + LAG + 3 edges, and one more when it yields
  // the port to a read.
  task automatic test_mixed_rate();
    int  first;
    int  last;
    int  span;
    int  ready;
    real rate;
    real target;
    real read_bound;
    real queue_bound;
    for (int lat = 1; lat <= 4; lat++) begin
      for (int busy = 0; busy <= 30; busy += 30) begin
        start(9 + lat + busy);
        quiet_knobs();
        lat_min = lat;
        lat_max = lat;
        p_busy  = busy;
        prog.delete();
        for (int index = 0; index < 400; index++) add(index % 2 == 0 ? K_STORE : K_LOAD, index);
        run_program(8000);

        // steady state, the middle half of the accepted requests
        first = accept_edges.size() / 4;
        last = accept_edges.size() - 1 - first;
        span = accept_edges[last] - accept_edges[first];
        rate = real'(last - first) / real'(span);
        read_bound = 2.0 * real'(MAX_READS) / real'(lat + 1);
        queue_bound = 2.0 * real'(STORE_DEPTH) /
            real'(((RETIRE_DIST > lat + 3) ? RETIRE_DIST : lat + 3) + LAG + 3 + 1);
        target = 1.0;
        if (read_bound < target) target = read_bound;
        if (queue_bound < target) target = queue_bound;

        if (busy == 0) begin
          $display("  alternating, latency %0d: %0.3f per cycle accepted, target %0.3f", lat, rate,
                   target);
          // at one per cycle not a single edge may go without a request
          if ((target >= 1.0 && span != last - first) || rate < target - 0.01) begin
            error($sformatf("alternating rate %0.3f below %0.3f at latency %0d", rate, target, lat
                  ));
          end
        end else begin
          // the system takes at most one request per ready cycle
          ready = 0;
          foreach (ready_edges[i]) begin
            if (ready_edges[i] > accept_edges[first] && ready_edges[i] <= accept_edges[last])
              ready++;
          end
          target = target * real'(ready) / real'(span);
          $display("  alternating, latency %0d, system ready %0.2f: %0.3f per cycle accepted", lat,
                   real'(ready) / real'(span), rate);
          if (rate < 0.95 * target) begin
            error($sformatf(
                  "alternating rate %0.3f under backpressure, below 0.95 of %0.3f at latency %0d",
                  rate,
                  target,
                  lat
                  ));
          end
        end
        finish_test($sformatf("alternating burst, latency %0d, %0d%% busy", lat, busy));
      end
    end
  endtask

  // a full queue with a same-word read waiting, then a long system stall
  task automatic test_same_word();
    start(10);
    quiet_knobs();
    prog.delete();
    for (int index = 0; index < STORE_DEPTH + 4; index++) add(K_STORE, index);
    add(K_LOAD, 2);
    add(K_LOAD, STORE_DEPTH + 3);
    add(K_LOAD, 200);
    for (int index = 0; index < 8; index++) add(K_STORE, 1);
    add(K_LOAD, 1);
    p_busy = 100;
    for (int i = 0; i < 60; i++) cycle();
    p_busy = 0;
    run_program(3000);
    finish_test("same-word hold with a full queue");
  endtask

  // Cleared writes can back up into the request buffer while the system
  // stalls. A stop then keeps them and they still issue.
  task automatic test_stop_stalled();
    start(11);
    quiet_knobs();
    prog.delete();
    for (int index = 0; index < STORE_DEPTH + 6; index++) add(K_STORE, index);
    add(K_LOAD, 100);
    for (int index = 0; index < 6; index++) add(K_STORE, index);
    p_busy = 100;
    for (int i = 0; i < STORE_DEPTH + 40; i++) cycle();
    stop_request = 1'b1;
    cycle();
    for (int i = 0; i < 10; i++) cycle();
    p_busy = 30;
    run_program(3000);
    if (kept_writes == 0) error("no cleared write was waiting in the request buffer at the stop");
    finish_test("stop with cleared writes in the request buffer");
  endtask

  // A stop at every offset from a device read's issue to its response. The
  // response fills the replay, and after the restart M is answered from it.
  task automatic test_replay(int offset);
    int guard;
    start(20 + offset);
    quiet_knobs();
    lat_min = 5;
    lat_max = 5;
    prog.delete();
    add(K_STORE, 1);
    add(K_LOAD, 2);
    add(K_DEV, 0);
    add(K_LOAD, 3);
    add(K_STORE, 4);
    add(K_ALU, 0);
    add(K_DEV, 0);
    add(K_STORE, 5);
    guard = 0;
    while (!(dev_seen.exists(
        2
    )) && guard < 500) begin
      cycle();
      guard++;
    end
    for (int i = 0; i < offset; i++) cycle();
    stop_request = 1'b1;
    run_program(3000);
    if (!dev_seen.exists(2) || replay_answers != 1) begin
      error($sformatf("expected one replay answer, saw %0d", replay_answers));
    end
    finish_test($sformatf("stop %0d edges after a device read issued", offset));
  endtask

  // Two reads wait behind a read held at the buffer head for a few cycles, so
  // the second enters the tail. Their checks come after both have left, and a
  // device read follows as soon as they retire. A check that went astray would
  // let the device read issue before its own check.
  task automatic test_tail_checks(int stall);
    start(70 + stall);
    quiet_knobs();
    prog.delete();
    add(K_LOAD, 1);
    add(K_LOAD, 2);
    add(K_LOAD, 3);
    add(K_DEV, 0);
    add(K_LOAD, 4);
    while (reqs.size() < 1) cycle();
    p_busy = 100;
    for (int i = 0; i < stall; i++) cycle();
    p_busy = 0;
    run_program(2000);
    if (!dev_seen.exists(3)) error("the device read never reached the system");
    finish_test($sformatf("reads in the tail behind a head held %0d cycles", stall));
  endtask

  // a device read still waiting for its check at the stop is dropped
  task automatic test_device_waiting();
    int guard;
    start(30);
    quiet_knobs();
    prog.delete();
    add(K_STORE, 1);
    add(K_DEV, 0);
    add(K_LOAD, 3);
    guard = 0;
    while (reqs.size() < 2 && guard < 200) begin
      cycle();
      guard++;
    end
    stop_request = 1'b1;
    run_program(2000);
    if (replay_answers != 0) error("a device read that never issued was answered from a replay");
    finish_test("stop with a device read waiting for its check");
  endtask

  // after a restart the first device read has another address
  task automatic test_replay_mismatch();
    int guard;
    start(40);
    quiet_knobs();
    lat_min = 6;
    lat_max = 6;
    prog.delete();
    add(K_STORE, 1);
    add(K_DEV, 0);
    add(K_LOAD, 2);
    guard = 0;
    while (!dev_seen.exists(
        1
    ) && guard < 300) begin
      cycle();
      guard++;
    end
    stop_request = 1'b1;
    cycle();
    fault_dev_addr = 1'b1;
    guard = 0;
    while (!md_fatal && guard < 300) begin
      cycle();
      guard++;
    end
    if (!md_fatal) error("the model never expected the replay fault");
    for (int i = 0; i < 10; i++) cycle();
    if (!replay_fatal_o) error("replay_fatal_o is not held");
    if (replay_answers != 0) error("a device read with another address was answered");
    stop_request = 1'b1;
    cycle();
    cycle();
    finish_test("replay address mismatch");
  endtask

  // a flipped parity bit stops the write at the head from issuing
  task automatic test_parity();
    int guard;
    start(50);
    quiet_knobs();
    prog.delete();
    add(K_STORE, 1);
    add(K_STORE, 2);
    add(K_LOAD, 3);
    guard = 0;
    while (md_store.size() == 0 && guard < 100) begin
      cycle();
      guard++;
    end
    if (md_store.size() != 1) error("expected exactly one write in the queue");
    dut.store_parity_q = ~dut.store_parity_q;
    reqs[md_store[0]].bad = 1'b1;
    guard = 0;
    while (!md_parity_err && guard < 100) begin
      cycle();
      guard++;
    end
    if (!md_parity_err) error("the write never reached the point of issue");
    for (int i = 0; i < 10; i++) cycle();
    if (issued_writes != 0) error("a write with a parity error issued");
    stop_request = 1'b1;
    cycle();
    cycle();
    // the write at the head is committed and must never issue
    finish_test("store queue parity error", 1'b0);
  endtask

  // reset in the middle of traffic, then a program whose first request
  // meets the first edge after reset
  task automatic test_reset_midway();
    start(60);
    quiet_knobs();
    p_busy  = 40;
    lat_max = 4;
    random_program(120, 10, 40, 40, 8);
    for (int i = 0; i < 150; i++) cycle();
    finish_test("traffic cut by a reset", 1'b0);
    start(61, 0);
    quiet_knobs();
    p_busy  = 30;
    lat_max = 4;
    p_stop  = 3;
    random_program(150, 10, 40, 40, 8);
    run_program(150 * 80);
    finish_test("traffic from the first edge after reset");
  endtask

  initial begin
    passed   = 0;
    failed   = 0;
    edge_now = -1;
    // +SEED=1, the default of make, gives the same stimulus as no argument
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    run_seed = run_seed - 1;
    $display("jf_lsc_bus_tb: STORE_DEPTH %0d, MAX_READS %0d, LAG %0d, RETIRE_DIST %0d",
             STORE_DEPTH, MAX_READS, LAG, RETIRE_DIST);
    test_basic();
    test_write_rate();
    test_read_rate();
    test_mixed_rate();
    test_same_word();
    test_stop_stalled();
    for (int offset = 0; offset <= 7; offset++) test_replay(offset);
    test_device_waiting();
    for (int stall = 1; stall <= 3; stall++) test_tail_checks(stall);
    test_replay_mismatch();
    test_parity();
    test_random("random, light backpressure", 101, 3000, 10, 3, 0, 10, 16);
    test_random("random, heavy backpressure", 102, 3000, 60, 8, 0, 20, 16);
    test_random("random with stops", 103, 4000, 30, 6, 8, 20, 8);
    test_random("random with frequent stops", 104, 4000, 40, 10, 25, 30, 4);
    test_random("random, few words", 105, 4000, 20, 4, 5, 5, 2);
    test_random("random, busy and slow", 106, 3000, 80, 12, 4, 40, 8);
    test_random("random, fast system", 107, 4000, 0, 1, 6, 0, 32);
    test_random("random, one word", 108, 3000, 25, 5, 10, 15, 1);
    test_reset_midway();
    $display("jf_lsc_bus_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "jf_lsc_bus_tb failed");
    $finish;
  end

endmodule
