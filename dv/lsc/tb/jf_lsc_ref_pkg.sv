package jf_lsc_ref_pkg;

  import jf_lsc_tb_pkg::*;

  // every port value of one cycle, sampled at the edge that ends it
  typedef struct {
    bit rst_n;
    logic [MAX_CMP_W-1:0] m_vec;
    logic [MAX_CMP_W-1:0] c_vec;
    int unsigned m_seq;
    bit m_req_ready;
    bit m_rsp_valid;
    logic [31:0] m_rsp_data;
    bit m_rsp_error;
    logic [31:0] m_in;
    bit m_run;
    bit c_req_ready;
    bit c_rsp_valid;
    logic [31:0] c_rsp_data;
    bit c_rsp_error;
    logic [31:0] c_in;
    bit c_run;
    bit m_restore_valid;
    bit m_restore_pc;
    logic [5:0] m_restore_idx;
    logic [31:0] m_restore_data;
    bit c_restore_valid;
    bit c_restore_pc;
    logic [5:0] c_restore_idx;
    logic [31:0] c_restore_data;
    bit sys_req_valid;
    bit sys_req_ready;
    bit sys_req_write;
    logic [31:0] sys_req_addr;
    logic [31:0] sys_req_wdata;
    logic [3:0] sys_req_strb;
    bit sys_rsp_valid;
    logic [31:0] sys_rsp_data;
    bit sys_rsp_error;
    bit sys_wrsp_valid;
    bit sys_wrsp_error;
    logic [31:0] in;
    bit psel;
    bit penable;
    bit pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
    bit pready;
    logic [31:0] prdata;
    bit pslverr;
    bit irq;
    bit mismatch;
    bit fatal;
    bit rb_req;
    bit rb_ack;
    bit isolate;
  } sample_t;

  // the program run alone on the instruction set, with its own memory and devices
  class jf_lsc_iss;
    int words;
    logic [31:0] regs[MAX_WORDS];
    logic [31:0] pc;
    logic [31:0] mem[bit [29:0]];
    dev_write_t dev_writes[$];
    int unsigned pops;
    int unsigned counter_reads;
    bit read_errors;
    longint unsigned steps;
    bit halted;

    function new(int words, logic [31:0] boot_pc, bit read_errors);
      this.words = words;
      foreach (regs[k]) regs[k] = 0;
      pc = boot_pc;
      this.read_errors = read_errors;
      pops = 0;
      counter_reads = 0;
      steps = 0;
      halted = 0;
    endfunction

    // start from what the system holds now
    function void take_system();
      foreach (sys_mem[a]) mem[a] = sys_mem[a];
      pops = dev0_pops;
      counter_reads = dev1_reads;
    endfunction

    function logic [31:0] read_word(logic [31:0] addr);
      if (mem.exists(addr[31:2])) return mem[addr[31:2]];
      return initial_word(addr[31:2]);
    endfunction

    function void run(longint unsigned limit);
      exec_t x;
      logic [31:0] word;
      while (!halted && steps < limit) begin
        x = execute(fetch(pc), pc, regs, words);
        if (x.halt) begin
          halted = 1;
          break;
        end
        if (x.kind == KIND_READ) begin
          if (in_region(x.addr, DEV0_BASE, DEV_MASK)) begin
            x.value = fifo_value(pops);
            pops++;
          end else if (in_region(x.addr, DEV1_BASE, DEV_MASK)) begin
            x.value = counter_value(counter_reads);
            counter_reads++;
          end else if (read_errors && in_region(x.addr, ERR_BASE, DEV_MASK))
            x.value = READ_ERROR_VALUE;
          else x.value = read_word(x.addr);
        end else if (x.kind == KIND_WRITE) begin
          if (in_region(x.addr, DEV0_BASE, DEV_MASK) || in_region(x.addr, DEV1_BASE, DEV_MASK))
            dev_writes.push_back('{addr: x.addr, data: x.wdata, strb: x.strb});
          else begin
            word = read_word(x.addr);
            for (int b = 0; b < 4; b++) if (x.strb[b]) word[8*b+:8] = x.wdata[8*b+:8];
            mem[x.addr[31:2]] = word;
          end
        end
        if (x.wr_en) regs[x.idx] = x.value;
        pc = x.next_pc;
        steps++;
      end
    endfunction
  endclass

  // drop rule of a read accepted by the system
  localparam int DROP_NO = 0;
  localparam int DROP_YES = 1;
  localparam int DROP_EITHER = 2;

  // one request of M accepted by jf_lsc
  typedef struct {
    longint t;
    bit write;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    bit device;
    longint unsigned inst;
    longint checked_edge;
    longint released_edge;
    longint issue_edge;
    longint accept_edge;
    bit dropped;
    bit responded;
    bit bad_parity;
  } request_t;

  // M's outputs of one cycle and what became of them
  typedef struct {
    logic [MAX_CMP_W-1:0] vec;
    bit valid;
    longint request;
  } cycle_t;

  // what M received in one cycle, the delay line's input
  typedef struct {
    bit ready;
    bit rsp_valid;
    logic [31:0] rsp_data;
    bit rsp_error;
    logic [31:0] in;
    bit run;
  } received_t;

  typedef struct {
    longint t;
    bit mismatch;
    logic [31:0] flags;
  } check_t;

  typedef struct {
    longint request;
    int drop;
  } sys_read_t;

  // flops of the protected state that a test flips, as it reports them to the model
  localparam int UPSET_WORD = 0;
  localparam int UPSET_PC = 1;
  localparam int UPSET_STATE_PARITY = 2;
  localparam int UPSET_QUEUE = 3;
  localparam int UPSET_GROUP = 4;
  localparam int UPSET_REQUEST = 5;

  // what a deposit into a checked group may do before FAILED, by the specification's table of
  // upsets before FAILED
  localparam int EFFECT_NONE = 0;
  localparam int EFFECT_BEATS = 1;
  localparam int EFFECT_PORT = 2;
  localparam int EFFECT_RESPONSE = 3;
  localparam int EFFECT_PREADY = 4;
  localparam int EFFECT_READ_ERROR = 5;
  localparam int EFFECT_NO_WRITE = 6;
  localparam int EFFECT_FREEZE = 7;
  localparam int EFFECT_OWED = 8;
  localparam int EFFECT_SELFTEST = 9;
  localparam int EFFECT_BEAT_NOW = 10;
  localparam int EFFECT_XFER = 11;
  localparam int EFFECT_MISMATCH_OUT = 12;
  localparam int EFFECT_RB_ACK_OUT = 13;
  localparam int EFFECT_FATAL_OUT = 14;
  localparam int EFFECT_CAUSE = 15;
  localparam int EFFECT_WORD_SELECT = 16;

  typedef struct {
    int kind;
    int index;
    logic [CODE_W-1:0] mask;
    longint after;
    int effect;
  } upset_t;

  // flops of one bit of the rollback synchronizer, bit 0 rb_req_i and bit 1 pair_isolate_i
  localparam int SYNC_A1 = 0;
  localparam int SYNC_A2 = 1;
  localparam int SYNC_B1 = 2;
  localparam int SYNC_B2 = 3;
  localparam int SYNC_HELD_A = 4;
  localparam int SYNC_HELD_B = 5;
  localparam int SYNC_BITS = 2;

  typedef struct {
    bit a1a;
    bit a2a;
    bit a1b;
    bit a2b;
    bit differ;
    bit last_a;
    bit held_a;
    bit held_b;
    bit level;
  } ack_sync_t;

  // a synchronizer flop that reads value in cycle [cycle]
  typedef struct {
    longint cycle;
    int index;
    int flop;
    bit value;
  } sync_force_t;

  class jf_lsc_ref_model;

    bit verbose = 0;

    // +BREAK=<kind> makes one prediction wrong on purpose, to show that the tests fail on it
    string break_kind = "";

    // build
    int LAG;
    int SW;
    int MISC_W;
    int IN_W;
    int STORE_DEPTH;
    int RETIRE_DIST;
    int MAX_READS;
    int CMP_W;
    int NUM_GROUPS;

    // the edge last taken, as numbered by the testbench
    longint e = -3;

    // recovery
    bit [2:0] state = ST_STOPPED;
    bit [2:0] state_prev = ST_STOPPED;
    bit startup = 0;
    longint start_edge = -1;
    longint freeze_edge = -1000;
    bit freeze_mismatch = 0;
    longint drain_edge = -1000;
    longint restore_edge = -1000;
    longint run_edge = -1000;
    longint last_stop = -1000;
    longint drop_due = -1000;
    bit [FATAL_W-1:0] cause = 0;
    bit initialized = 0;
    ack_sync_t sync[SYNC_BITS];
    bit sync_error_late = 0;
    sync_force_t sync_forces[$];
    longint sync_error_edges[$];

    // predicted outputs at [e]
    bit m_run = 0;
    bit mismatch = 0;
    bit fatal = 0;
    bit rb_ack = 0;
    bit irq = 0;
    bit irq_unsure = 0;
    bit restore_valid = 0;
    bit restore_pc = 0;
    int restore_idx = 0;
    logic [31:0] restore_data = 0;
    logic [31:0] m_in = 0;
    bit m_in_unsure = 0;

    // compare pipeline
    cycle_t cycles[longint];
    received_t received[longint];
    check_t checks[longint];
    check_t check_now;
    bit check_now_valid = 0;
    check_t check_last;
    bit check_last_valid = 0;

    // safe state
    logic [31:0] safe[MAX_WORDS];
    logic [31:0] safe_pc = 0;
    longint unsigned commits = 0;
    longint unsigned commit_base = 0;

    // bus
    request_t requests[longint];
    longint next_request = 0;
    longint writes_pending[$];
    longint reads_pending[$];
    sys_read_t sys_reads[$];
    int unsigned write_responses_due = 0;
    bit port_held = 0;
    logic [31:0] port_addr;
    logic [31:0] port_wdata;
    logic [3:0] port_strb;
    bit port_write;
    bit issued_writes[longint unsigned];
    bit popped_devices[longint unsigned];

    // replay and zero hold
    bit replay_held = 0;
    longint replay_request = -1;
    logic [31:0] replay_addr;
    logic [31:0] replay_data;
    bit replay_error;
    bit replay_answered = 0;
    longint replay_fill_edge = -1000;
    longint replay_release_edge = -1000;
    bit hold = 0;
    bit hold_unsure = 0;

    // safe-state code bits flipped and not yet rewritten, per word and in the PC
    logic [CODE_W-1:0] word_upset[MAX_WORDS];
    logic [CODE_W-1:0] pc_upset = 0;
    upset_t upsets[$];
    int scrub_ptr = 0;
    bit scrub_read = 0;
    int scrub_word = 0;
    logic [CODE_W-1:0] scrub_code = 0;
    bit restore_read = 0;
    int restore_word = 0;
    logic [CODE_W-1:0] restore_code = 0;
    longint word_commit_edge[MAX_WORDS];
    longint state_parity_edge = -1000;
    logic [31:0] ecc_count = 0;
    bit ecc_unsure = 0;
    int ecc_backlog = 0;
    bit restore_data_unsure = 0;
    longint failed_edge = -1000;

    // what the protection did, for the tests
    longint last_correction_edge = -1000;
    longint unsigned scrub_reads = 0;
    longint unsigned scrub_writebacks = 0;
    longint unsigned scrub_cancels = 0;
    longint last_scrub_cancel_edge = -1000;
    longint first_ecc_fatal_edge = -1000;
    longint last_queue_fatal_edge = -1000;
    longint last_replay_fatal_edge = -1000;

    // bus fatal causes, found on one edge and recorded on the next
    longint queue_fatal_due = -1000;
    longint replay_fatal_due = -1000;
    longint replay_answer_due = -1000;
    longint reads_outstanding_before = 0;

    // registers
    bit scrub_en = 0;
    logic [31:0] boot_pc = 0;
    logic [31:0] dev_base_q[2];
    logic [31:0] dev_mask_q[2];
    logic [31:0] syndrome = 0;
    bit syndrome_unsure = 0;
    longint unsigned mismatch_cycle = 0;
    logic [31:0] mismatch_count = 0;
    bit count_unsure = 0;
    bit bus_error_write = 0;
    longint bus_error_edge = -1000;
    bit selftest_busy = 0;
    bit selftest_done = 0;
    bit selftest_pass = 0;
    longint selftest_start = -1000;
    bit selftest_expect_pass = 1;
    logic [6:0] irq_enable = 0;
    logic [6:0] irq_status = 0;
    logic [31:0] cycle_hi_latch = 0;

    // apb transfer in progress
    bit apb_busy = 0;
    longint apb_start;
    bit apb_write;
    logic [11:0] apb_addr;
    logic [31:0] apb_wdata;
    bit apb_err;
    logic [31:0] apb_rdata;
    logic [31:0] apb_rmask;
    bit pready = 0;
    bit pslverr = 0;
    logic [31:0] prdata = 0;
    logic [31:0] prdata_mask = 0;

    // statistics for the tests
    longint unsigned checks_made = 0;
    longint unsigned mismatches_checked = 0;
    longint unsigned freezes = 0;
    longint last_freeze_edge = -1000;
    longint last_check_t = -1000;
    longint last_mismatch_rise = -1000;
    longint unsigned writes_released = 0;
    longint unsigned writes_issued = 0;
    longint unsigned device_reads_issued = 0;
    longint unsigned replays_answered = 0;
    longint unsigned restores = 0;
    longint last_drain_cycles = 0;
    longint last_rb_seen = -1000;
    longint last_ack_rise = -1000;
    longint last_isolate_edge = -1000;
    longint unsigned holds_checked = 0;
    longint unsigned requests_taken = 0;
    longint unsigned reads_sent = 0;

    function new(int lag, int state_words, int misc_w, int in_w, int store_depth, int retire_dist,
                 int max_reads);
      LAG = lag;
      SW = state_words;
      MISC_W = misc_w;
      IN_W = in_w;
      STORE_DEPTH = store_depth;
      RETIRE_DIST = retire_dist;
      MAX_READS = max_reads;
      CMP_W = CMP_MISC_LSB + misc_w;
      NUM_GROUPS = (CMP_W + GROUP_W - 1) / GROUP_W;
      verbose = $test$plusargs("VERBOSE");
      if (!$value$plusargs("BREAK=%s", break_kind)) break_kind = "";
      async_reset();
    endfunction

    function void async_reset();
      e = -3;
      state = ST_STOPPED;
      state_prev = ST_STOPPED;
      startup = 0;
      start_edge = -1;
      freeze_edge = -1000;
      freeze_mismatch = 0;
      drain_edge = -1000;
      restore_edge = -1000;
      run_edge = -1000;
      last_stop = -1000;
      drop_due = -1000;
      cause = 0;
      initialized = 0;
      foreach (sync[k]) sync[k] = '{default: 0};
      sync_forces.delete();
      sync_error_late = 0;
      m_run = 0;
      mismatch = 0;
      fatal = 0;
      rb_ack = 0;
      irq = 0;
      irq_unsure = 0;
      restore_valid = 0;
      restore_pc = 0;
      restore_idx = 0;
      restore_data = 0;
      m_in = 0;
      m_in_unsure = 0;
      cycles.delete();
      received.delete();
      checks.delete();
      check_now_valid  = 0;
      check_last_valid = 0;
      foreach (safe[k]) safe[k] = 0;
      safe_pc = 0;
      commits = 0;
      commit_base = 0;
      requests.delete();
      writes_pending.delete();
      reads_pending.delete();
      sys_reads.delete();
      write_responses_due = 0;
      port_held = 0;
      issued_writes.delete();
      popped_devices.delete();
      replay_held = 0;
      replay_request = -1;
      replay_answered = 0;
      hold = 0;
      hold_unsure = 0;
      foreach (word_upset[k]) word_upset[k] = 0;
      pc_upset = 0;
      upsets.delete();
      scrub_ptr = 0;
      scrub_read = 0;
      restore_read = 0;
      foreach (word_commit_edge[k]) word_commit_edge[k] = -1000;
      state_parity_edge = -1000;
      ecc_count = 0;
      ecc_unsure = 0;
      ecc_backlog = 0;
      restore_data_unsure = 0;
      failed_edge = -1000;
      queue_fatal_due = -1000;
      replay_fatal_due = -1000;
      replay_answer_due = -1000;
      first_ecc_fatal_edge = -1000;
      last_queue_fatal_edge = -1000;
      last_replay_fatal_edge = -1000;
      scrub_en = 0;
      boot_pc = LSC_RST_BOOT_PC;
      dev_base_q = '{0, 0};
      dev_mask_q = '{0, 0};
      syndrome = 0;
      syndrome_unsure = 0;
      mismatch_cycle = 0;
      mismatch_count = 0;
      count_unsure = 0;
      bus_error_write = 0;
      bus_error_edge = -1000;
      selftest_busy = 0;
      selftest_done = 0;
      selftest_pass = 0;
      selftest_start = -1000;
      irq_enable = 0;
      irq_status = 0;
      cycle_hi_latch = 0;
      capture_pending = 0;
      capture_edge = -1000;
      apb_busy = 0;
      pready = 0;
      pslverr = 0;
      prdata = 0;
      prdata_mask = 0;
      bus_path_reset();
      forced_mismatch_edge = -1000;
      forced_no_commit_edge = -1000;
      apb_write_lost = 0;
      response_bad_edge = -1000;
      pready_flip_edge = -1000;
      beats_unsure_from = -1000;
      beats_unsure_until = -1000;
      mismatch_unsure_edge = -1000;
      port_gated = 0;
      port_lost = -1;
      selftest_open_edge = -1000;
      mismatch_flip_edge = -1000;
      rb_ack_flip_edge = -1000;
      rb_ack_unsure_edge = -1000;
      fatal_forced = 0;
      cycle_hi_unsure = 0;
      owed_due = -1000;
      apb_late = 0;
      apb_late_seen = -1;
    endfunction

    function bit is_dev(logic [31:0] addr);
      return in_region(addr, dev_base_q[0], dev_mask_q[0]) ||
          in_region(addr, dev_base_q[1], dev_mask_q[1]);
    endfunction

    // compare helpers
    function void expect_bit(string what, bit expected, bit seen);
      if (expected !== seen) tb_error($sformatf("%s expected %0d seen %0d", what, expected, seen));
    endfunction

    function void expect_word(string what, logic [31:0] expected, logic [31:0] seen,
                              logic [31:0] mask = 32'hFFFF_FFFF);
      if (((expected ^ seen) & mask) !== 32'h0)
        tb_error($sformatf(
                 "%s expected 0x%08h seen 0x%08h (mask 0x%08h)", what, expected, seen, mask));
    endfunction

    // outputs of the cycle that ends at the coming edge, against the prediction for [e]
    function void compare(sample_t s);
      bit in_reset;
      longint k;
      received_t r;
      bit cleared;
      string beat;
      in_reset = e < 0;
      compares++;
      // an upset output flop is inverted in the cycle after the upset and reloaded on the next edge
      if (e != mismatch_unsure_edge)
        expect_bit("mismatch_o", mismatch ^ (e == mismatch_flip_edge), s.mismatch);
      expect_bit("fatal_o", fatal | fatal_forced, s.fatal);
      if (e != rb_ack_unsure_edge) expect_bit("rb_ack_o", rb_ack ^ (e == rb_ack_flip_edge), s.rb_ack);
      if (!irq_unsure) expect_bit("irq_o", irq, s.irq);
      expect_bit("m_run_o", m_run, s.m_run);
      if (!m_in_unsure) expect_word("m_in_o", m_in, s.m_in);
      if (e >= beats_unsure_from && e <= beats_unsure_until) begin
        // a beat built from an upset safe-state control is not predicted
      end else begin
        expect_bit("m_restore_valid_o", restore_valid, s.m_restore_valid);
        expect_bit("c_restore_valid_o", restore_valid, s.c_restore_valid);
      end
      if (restore_valid && !(e >= beats_unsure_from && e <= beats_unsure_until)) begin
        expect_bit("m_restore_pc_o", restore_pc, s.m_restore_pc);
        expect_bit("c_restore_pc_o", restore_pc, s.c_restore_pc);
        if (!restore_pc) begin
          check_eq("m_restore_idx_o", restore_idx, s.m_restore_idx);
          check_eq("c_restore_idx_o", restore_idx, s.c_restore_idx);
        end
        beat = $sformatf("%s %0d", restore_pc ? "pc" : "word", restore_idx);
        if (!restore_data_unsure) begin
          expect_word($sformatf("m_restore_data_o (%s)", beat), restore_data, s.m_restore_data);
          expect_word($sformatf("c_restore_data_o (%s)", beat), restore_data, s.c_restore_data);
        end
      end
      if (apb_late) begin
        // a read whose transfer state was upset ends one or two cycles late, with its data
        if (e == apb_start + 1) expect_bit("pready one cycle after the upset of the transfer state", 0,
                                           s.pready);
        else if (s.pready && apb_late_seen < 0) begin
          apb_late_seen = e;
          expect_bit($sformatf("pslverr (paddr 0x%03h) of the late read", apb_addr), 0, s.pslverr);
          expect_word($sformatf("prdata (paddr 0x%03h) of the late read", apb_addr), apb_rdata,
                      s.prdata, apb_rmask);
        end else if (apb_late_seen < 0 && e >= apb_start + 3)
          tb_error($sformatf("read of 0x%03h with its transfer state upset did not end by [%0d]",
                             apb_addr, apb_start + 3));
      end else expect_bit("pready", pready ^ (e == pready_flip_edge), s.pready);
      if (apb_late) begin
      end else if (e == response_bad_edge && s.pready) begin
        // response flops that fail their parity answer with an error and no data
        expect_bit("pslverr with the response flops upset", 1, s.pslverr);
        expect_word("prdata with the response flops upset", 0, s.prdata);
      end else if (pready && s.pready) begin
        expect_bit($sformatf("pslverr (paddr 0x%03h)", apb_addr), pslverr, s.pslverr);
        if (!apb_write)
          expect_word($sformatf("prdata (paddr 0x%03h)", apb_addr), prdata, s.prdata, prdata_mask);
      end
      if (!in_reset) begin
        if (bus_follow) begin
          expect_bit("m_req_ready_o", bus_ready, s.m_req_ready);
          ready_checked++;
        end
      end
      if (in_reset) begin
        expect_bit("m_req_ready_o in reset", 0, s.m_req_ready);
        expect_bit("sys_req_valid_o in reset", 0, s.sys_req_valid);
        expect_bit("m_rsp_valid_o in reset", 0, s.m_rsp_valid);
      end

      // delay line: C gets at [k] what M got at [k - LAG], or 0 after a stop
      k = e;
      cleared = last_stop <= k && last_stop > k - LAG;
      if (!cleared && received.exists(k - LAG + 1)) r = received[k-LAG+1];
      else r = '{0, 0, 0, 0, 0, 0};
      if (in_reset) r = '{0, 0, 0, 0, 0, 0};
      expect_bit("c_run_o", r.run, s.c_run);
      expect_bit("c_req_ready_o", r.ready, s.c_req_ready);
      expect_bit("c_rsp_valid_o", r.rsp_valid, s.c_rsp_valid);
      if (r.rsp_valid || s.c_rsp_valid) begin
        expect_word("c_rsp_data_o", r.rsp_data, s.c_rsp_data);
        expect_bit("c_rsp_error_o", r.rsp_error, s.c_rsp_error);
      end
      expect_word("c_in_o", r.in, s.c_in);
    endfunction

    // the group flags of one M cycle against one C cycle
    function logic [31:0] group_flags(logic [MAX_CMP_W-1:0] a, logic [MAX_CMP_W-1:0] b);
      logic [31:0] flags;
      logic [MAX_CMP_W-1:0] diff;
      diff  = a ^ b;
      flags = 0;
      for (int bit_index = 0; bit_index < CMP_W; bit_index++)
      if (diff[bit_index]) flags[bit_index/GROUP_W] = 1;
      return flags;
    endfunction

    function bit idle_now(sample_t s);
      int unreleased;
      if (s.sys_req_valid || sys_reads.size() != 0) return 0;
      foreach (writes_pending[i]) if (!requests[writes_pending[i]].dropped) return 0;
      return 1;
    endfunction

    // a request appears on the system port at [k]
    function void appear(sample_t s, longint k);
      longint   id;
      request_t q;
      if (s.sys_req_write) begin
        while (writes_pending.size() > 0 && requests[writes_pending[0]].dropped)
        void'(writes_pending.pop_front());
        if (writes_pending.size() == 0) begin
          tb_error($sformatf(
                   "system write 0x%08h data 0x%08h strb %b that M did not request or that already issued",
                   s.sys_req_addr,
                   s.sys_req_wdata,
                   s.sys_req_strb
                   ));
          return;
        end
        id = writes_pending.pop_front();
        q  = requests[id];
        if (q.released_edge < 0 || q.released_edge > k)
          tb_error($sformatf(
                   "system write 0x%08h issued at %0d before its retire committed (%s)",
                   s.sys_req_addr,
                   k,
                   q.released_edge < 0 ? "not released" : $sformatf(
                       "released at %0d", q.released_edge
                   )
                   ));
        if (q.checked_edge < 0 || q.checked_edge > k)
          tb_error(
              $sformatf(
              "system write 0x%08h issued at %0d before its request was checked", s.sys_req_addr, k
              ));
        if (q.addr !== s.sys_req_addr || q.wdata !== s.sys_req_wdata || q.strb !== s.sys_req_strb)
          tb_error($sformatf(
                   "system write 0x%08h/0x%08h/%b, oldest released write is 0x%08h/0x%08h/%b",
                   s.sys_req_addr,
                   s.sys_req_wdata,
                   s.sys_req_strb,
                   q.addr,
                   q.wdata,
                   q.strb
                   ));
        if (issued_writes.exists(q.inst))
          tb_error($sformatf(
                   "write of instruction %0d to 0x%08h reached the system twice", q.inst, q.addr));
        issued_writes[q.inst]   = 1;
        requests[id].issue_edge = k;
        writes_issued++;
        return;
      end

      while (reads_pending.size() > 0 && requests[reads_pending[0]].dropped)
      void'(reads_pending.pop_front());
      if (reads_pending.size() == 0) begin
        tb_error($sformatf("system read 0x%08h that M did not request", s.sys_req_addr));
        return;
      end
      id = reads_pending.pop_front();
      q  = requests[id];
      reads_sent++;
      if (q.addr !== s.sys_req_addr)
        tb_error($sformatf("system read 0x%08h, next read of M is 0x%08h", s.sys_req_addr, q.addr));
      requests[id].issue_edge = k;

      // a device read that left the buffer on the stop edge is learnt one edge late
      if (q.device && k == last_stop && !replay_held) begin
        hold = 0;
        hold_unsure = 1;
      end
      if (reads_in_flight() > MAX_READS)
        tb_error($sformatf(
                 "read 0x%08h left the request buffer at %0d with %0d reads in flight",
                 q.addr,
                 k,
                 reads_in_flight() - 1
                 ));

      // older writes to the same word have left
      foreach (requests[w]) begin
        if (w >= id) break;
        if (requests[w].write && !requests[w].dropped &&
            (requests[w].accept_edge < 0 || requests[w].accept_edge > k)) begin
          if (requests[w].addr[31:2] == q.addr[31:2])
            tb_error(
                $sformatf(
                "read 0x%08h issued at %0d while an older write to the same word waits", q.addr, k
                ));
          else if (q.device)
            tb_error($sformatf(
                     "device read 0x%08h issued at %0d while an older write 0x%08h waits",
                     q.addr,
                     k,
                     requests[w].addr
                     ));
        end
      end
      if (!q.device) return;

      device_reads_issued++;
      if (q.checked_edge < 0 || q.checked_edge >= k)
        tb_error(
            $sformatf(
            "device read 0x%08h issued at %0d, its request not marked checked before", q.addr, k));
      foreach (sys_reads[i])
      if (requests.exists(
              sys_reads[i].request
          ) && requests[sys_reads[i].request].accept_edge <= k - 1)
        tb_error($sformatf("device read 0x%08h issued at %0d while a read is outstanding", q.addr, k
                 ));
      if (replay_held && replay_request != id && replay_addr == q.addr)
        tb_error($sformatf("device read 0x%08h went to the system with a replay held", q.addr));
      if (popped_devices.exists(q.inst))
        tb_error($sformatf(
                 "device read of instruction %0d at 0x%08h reached the system twice", q.inst, q.addr
                 ));
      popped_devices[q.inst] = 1;
    endfunction

    // a request on the system port at [e - 1], new or held from the cycle before
    function void port_edge(sample_t s);
      bit appeared;
      if (port_gated) begin
        if (s.sys_req_valid)
          tb_error($sformatf("system request 0x%08h on the port after its register was upset",
                             s.sys_req_addr));
        port_held = 0;
        if (s.sys_req_ready) port_gated = 0;
        return;
      end
      appeared = s.sys_req_valid && !port_held;
      if (s.sys_req_valid) begin
        if (port_held) begin
          if (s.sys_req_write !== port_write || s.sys_req_addr !== port_addr ||
              (port_write && (s.sys_req_wdata !== port_wdata || s.sys_req_strb !== port_strb)))
            tb_error($sformatf(
                     "system request 0x%08h changed to 0x%08h before it was accepted",
                     port_addr,
                     s.sys_req_addr
                     ));
        end else appear(s, e - 1);
        port_write = s.sys_req_write;
        port_addr  = s.sys_req_addr;
        port_wdata = s.sys_req_wdata;
        port_strb  = s.sys_req_strb;
      end else if (port_held)
        tb_error($sformatf("system request 0x%08h withdrawn before it was accepted", port_addr));
      port_held = s.sys_req_valid && !s.sys_req_ready;
      bus_port_check(s, e - 1, appeared);
    endfunction

    // M's request, the system's acceptance and the read responses of edge e
    function void bus_edge(sample_t s);
      request_t  q;
      sys_read_t r;

      if (s.m_vec[CMP_REQ_VALID] && s.m_req_ready) begin
        q.t = e;
        q.write = s.m_vec[CMP_REQ_WRITE];
        q.addr = s.m_vec[CMP_REQ_ADDR_LSB+:32];
        q.wdata = s.m_vec[CMP_REQ_WDATA_LSB+:32];
        q.strb = s.m_vec[CMP_REQ_STRB_LSB+:4];
        q.device = !q.write && is_dev(q.addr);
        q.inst = commit_base + s.m_seq;
        q.checked_edge = -1;
        q.released_edge = -1;
        q.issue_edge = -1;
        q.accept_edge = -1;
        q.dropped = 0;
        q.responded = 0;
        q.bad_parity = 0;
        requests[next_request] = q;
        if (q.write) writes_pending.push_back(next_request);
        else reads_pending.push_back(next_request);
        cycles[e].request = next_request;
        bus_accepted = next_request;
        next_request++;
        requests_taken++;
      end

      if (s.sys_req_valid && s.sys_req_ready) begin
        if (s.sys_req_write) begin
          foreach (requests[id]) begin
            if (requests[id].write && requests[id].issue_edge >= 0 && requests[id].accept_edge < 0) begin
              requests[id].accept_edge = e;
              break;
            end
          end
          write_responses_due++;
        end else begin
          r.request = -1;
          foreach (requests[id]) begin
            if (!requests[id].write && requests[id].issue_edge >= 0 && requests[id].accept_edge < 0) begin
              requests[id].accept_edge = e;
              r.request = id;
              break;
            end
          end
          // a read taken by the system while the pair is stopped may or may not reach M
          r.drop = m_run ? DROP_NO : DROP_EITHER;
          sys_reads.push_back(r);
        end
      end

      // read responses, to M unless dropped
      if (s.sys_rsp_valid) begin
        if (sys_reads.size() == 0) begin
          expect_bit("m_rsp_valid_o for a system response with no read outstanding", 0,
                     s.m_rsp_valid);
        end else begin
          r = sys_reads.pop_front();
          if (r.request >= 0) requests[r.request].responded = 1;
          if (r.drop == DROP_NO) begin
            expect_bit("m_rsp_valid_o", 1, s.m_rsp_valid);
            expect_word("m_rsp_data_o", s.sys_rsp_data, s.m_rsp_data);
            expect_bit("m_rsp_error_o", s.sys_rsp_error, s.m_rsp_error);
          end else if (r.drop == DROP_YES) begin
            expect_bit("m_rsp_valid_o for a dropped read", 0, s.m_rsp_valid);
          end
          if (r.request >= 0 && requests[r.request].device) begin
            replay_held = 1;
            replay_request = r.request;
            replay_addr = requests[r.request].addr;
            replay_data = s.sys_rsp_data;
            replay_error = s.sys_rsp_error;
            replay_answered = r.drop == DROP_NO;
            replay_fill_edge = e;
            if (hold_unsure) begin
              hold = 1;
              hold_unsure = 0;
            end
          end
        end
      end else if (s.m_rsp_valid) begin
        // only a replay answers M without the system
        longint id;
        while (reads_pending.size() > 0 && requests[reads_pending[0]].dropped)
        void'(reads_pending.pop_front());
        if (!replay_held || reads_pending.size() == 0) begin
          tb_error("m_rsp_valid_o with no system response and no replay to give");
        end else begin
          id = reads_pending[0];
          if (!requests[id].device || requests[id].addr != replay_addr)
            tb_error(
                $sformatf(
                "replay answer to read 0x%08h, replay holds 0x%08h", requests[id].addr, replay_addr
                ));
          else if (e != replay_answer_due)
            tb_error($sformatf(
                     "replay answer to device read 0x%08h at %0d, expected at %0d",
                     requests[id].addr,
                     e,
                     replay_answer_due
                     ));
          expect_word("m_rsp_data_o from the replay", replay_data, s.m_rsp_data);
          expect_bit("m_rsp_error_o from the replay", replay_error, s.m_rsp_error);
          void'(reads_pending.pop_front());
          replay_answered = 1;
          replay_request  = id;
          replays_answered++;
        end
      end else if (e == replay_answer_due) begin
        tb_error($sformatf("no replay answer at %0d, m_rsp_valid_o low", e));
        replay_answered = 1;
      end

      if (s.sys_wrsp_valid) begin
        if (write_responses_due > 0) write_responses_due--;
        if (s.sys_wrsp_error) bus_error_edge = e;
      end
    endfunction

    // the stop edge
    function void stop_pair();
      last_stop = e;
      foreach (checks[x]) if (x > e) checks.delete(x);
      for (longint t = e - LAG - 2; t <= e; t++) if (cycles.exists(t)) cycles[t].valid = 0;
      foreach (sys_reads[i]) begin
        if (sys_reads[i].drop == DROP_NO) sys_reads[i].drop = DROP_YES;
        if (sys_reads[i].request >= 0 && requests[sys_reads[i].request].accept_edge == e)
          sys_reads[i].drop = DROP_EITHER;
      end
      drop_due = e + 1;

      // zero hold for a replay held, or one still to come
      replay_answered = 0;
      if (replay_held) begin
        hold = 1;
        hold_unsure = 0;
      end else begin
        foreach (sys_reads[i]) begin
          if (sys_reads[i].request >= 0 && requests[sys_reads[i].request].device) begin
            hold = 0;
            hold_unsure = 1;
          end
        end

        // a device read still on the port register fills the replay as well
        foreach (requests[id]) begin
          if (requests[id].device && !requests[id].write && requests[id].issue_edge >= 0 &&
              requests[id].accept_edge < 0) begin
            hold = 0;
            hold_unsure = 1;
          end
        end
      end
    endfunction

    // requests still in the buffer or unreleased in the queue, one edge after the stop
    function void drop_requests();
      longint keep[$];
      foreach (requests[id]) begin
        if (requests[id].dropped || requests[id].issue_edge >= 0) continue;
        if (requests[id].write && requests[id].released_edge >= 0) continue;
        requests[id].dropped = 1;
      end
      keep = writes_pending.find(id) with (!requests[id].dropped);
      writes_pending = keep;
      keep = reads_pending.find(id) with (!requests[id].dropped);
      reads_pending = keep;
    endfunction

    function void commit(check_t c);
      cycle_t m;
      logic [MAX_CMP_W-1:0] v;
      longint id;
      bit found;
      m = cycles[c.t];
      v = m.vec;
      if (v[CMP_RET_VALID]) begin
        if (v[CMP_RET_WR_EN]) begin
          if (v[CMP_RET_IDX_LSB+:6] >= SW)
            tb_error($sformatf("model: core retired a write to word %0d", v[CMP_RET_IDX_LSB+:6]));
          else begin
            safe[v[CMP_RET_IDX_LSB+:6]] = v[CMP_RET_DATA_LSB+:32] ^ 32'(break_kind == "commit");
            word_upset[v[CMP_RET_IDX_LSB+:6]] = 0;
            word_commit_edge[v[CMP_RET_IDX_LSB+:6]] = e;
            word_committed = 1;
          end
        end
        safe_pc  = v[CMP_RET_PC_LSB+:32];
        pc_upset = 0;
        commits++;
      end
      if (m.request >= 0) requests[m.request].checked_edge = e;
      if (v[CMP_RET_VALID] && v[CMP_RET_BUS]) begin
        if (replay_held && replay_answered) begin
          replay_held = 0;
          replay_release_edge = e;
        end else begin
          found = 0;
          foreach (writes_pending[i]) begin
            id = writes_pending[i];
            if (!requests[id].dropped && requests[id].released_edge < 0) begin
              requests[id].released_edge = e;
              writes_released++;
              found = 1;
              break;
            end
          end
          if (!found) begin
            tb_error($sformatf("model: retire of cycle %0d releases a write, none is waiting", c.t
                     ));
          end
        end
      end
    endfunction

    function logic [31:0] params_word();
      logic [31:0] w;
      w = 0;
      w[LSC_PARAMS_LAG_LSB+:4] = 4'(LAG);
      w[LSC_PARAMS_MAX_READS_LSB+:4] = 4'(MAX_READS);
      w[LSC_PARAMS_STORE_DEPTH_LSB+:5] = 5'(STORE_DEPTH);
      w[LSC_PARAMS_RETIRE_DIST_LSB+:3] = 3'(RETIRE_DIST);
      w[LSC_PARAMS_STATE_WORDS_LSB+:7] = 7'(SW);
      return w;
    endfunction

    function bit mapped(logic [11:0] addr);
      return addr[1:0] == 0 && addr <= LSC_REG_CYCLE_HI;
    endfunction

    function bit read_only(logic [11:0] addr);
      case (addr)
        LSC_REG_ID, LSC_REG_PARAMS, LSC_REG_STATUS, LSC_REG_MISMATCH_CYCLE_LO,
        LSC_REG_MISMATCH_CYCLE_HI, LSC_REG_CYCLE_LO, LSC_REG_CYCLE_HI:
        return 1;
        default: return 0;
      endcase
    endfunction

    // register value at [e], with the bits the model cannot fix to the edge masked
    function void read_value(logic [11:0] addr, output logic [31:0] value,
                             output logic [31:0] mask);
      mask  = 32'hFFFF_FFFF;
      value = 0;
      case (addr)
        LSC_REG_ID: value = LSC_ID_VALUE;
        LSC_REG_PARAMS: value = params_word();
        LSC_REG_CTRL: value = {30'h0, scrub_en, state != ST_STOPPED};
        LSC_REG_STATUS: begin
          value[LSC_STATUS_STATE_LSB+:3] = state;
          value[LSC_STATUS_CAUSE_LSB+:CAUSE_W] = cause[CAUSE_W-1:0];
          value[LSC_STATUS_CAUSE_HI_LSB+:CAUSE_HI_W] = cause[FATAL_W-1:CAUSE_W];
          value[LSC_STATUS_REPLAY_BIT] = replay_held;
          value[LSC_STATUS_HOLD_BIT] = hold && !(e == replay_release_edge && !replay_held);
          // a device read on its way to the system counts as well
          foreach (requests[i]) begin
            if (requests[i].device && !requests[i].dropped && requests[i].issue_edge >= 0 &&
                !requests[i].responded) begin
              value[LSC_STATUS_REPLAY_BIT] = 1;
              if (e - requests[i].issue_edge <= 1) mask[LSC_STATUS_REPLAY_BIT] = 0;
            end
          end
          if (e - replay_fill_edge <= 1 || e - replay_release_edge <= 1)
            mask[LSC_STATUS_REPLAY_BIT] = 0;
          if (hold_unsure) mask[LSC_STATUS_HOLD_BIT] = 0;
        end
        LSC_REG_BOOT_PC: value = boot_pc;
        LSC_REG_DEV0_BASE: value = dev_base_q[0];
        LSC_REG_DEV0_MASK: value = dev_mask_q[0];
        LSC_REG_DEV1_BASE: value = dev_base_q[1];
        LSC_REG_DEV1_MASK: value = dev_mask_q[1];
        LSC_REG_SYNDROME: begin
          value = syndrome;
          if (syndrome_unsure) mask = 0;
        end
        LSC_REG_MISMATCH_CYCLE_LO: begin
          value = mismatch_cycle[31:0];
          if (syndrome_unsure) mask = 0;
        end
        LSC_REG_MISMATCH_CYCLE_HI: begin
          value = mismatch_cycle[63:32];
          if (syndrome_unsure) mask = 0;
        end
        LSC_REG_MISMATCH_COUNT: begin
          value = mismatch_count;
          if (count_unsure) mask = 0;
        end
        LSC_REG_ECC_CORRECTED: begin
          value = ecc_count;
          if (ecc_unsure) mask = 0;
        end
        LSC_REG_BUS_ERROR: begin
          value = {31'h0, bus_error_write};
          if (e - bus_error_edge <= 1) mask[0] = 0;
        end
        LSC_REG_SELFTEST: begin
          value[LSC_SELFTEST_BUSY_BIT] = selftest_busy;
          value[LSC_SELFTEST_DONE_BIT] = selftest_done;
          value[LSC_SELFTEST_PASS_BIT] = selftest_pass;
          if (selftest_busy) begin
            mask[LSC_SELFTEST_DONE_BIT] = 0;
            mask[LSC_SELFTEST_PASS_BIT] = 0;
          end
          if (selftest_open_edge >= 0) mask[LSC_SELFTEST_BUSY_BIT] = 0;
          if (selftest_open_edge >= 0 && e >= selftest_open_edge + 2) begin
            mask[LSC_SELFTEST_DONE_BIT] = 0;
            mask[LSC_SELFTEST_PASS_BIT] = 0;
          end
        end
        LSC_REG_IRQ_ENABLE: value = {25'h0, irq_enable};
        LSC_REG_IRQ_STATUS: begin
          value = {25'h0, irq_status};
          if (e - bus_error_edge <= 1) mask[EV_BUS_ERROR] = 0;
          if (selftest_open_edge >= 0 && e >= selftest_open_edge + 2) mask[EV_SELFTEST_DONE] = 0;
        end
        LSC_REG_CYCLE_LO: value = 32'(e + 1);
        LSC_REG_CYCLE_HI: begin
          value = cycle_hi_latch;
          if (cycle_hi_unsure) mask = 0;
        end
        default: value = 0;
      endcase
    endfunction

    // write rules judged from the state at [S-1]
    function bit write_refused(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                               logic [2:0] prot, bit [2:0] prior_state, bit prior_busy);
      if (!mapped(addr) || read_only(addr) || strb != 4'hF || !prot[0]) return 1;
      case (addr)
        LSC_REG_DEV0_BASE, LSC_REG_DEV0_MASK, LSC_REG_DEV1_BASE, LSC_REG_DEV1_MASK:
        return !(prior_state inside {ST_STOPPED, ST_FROZEN, ST_ISOLATED});
        LSC_REG_SELFTEST:
        return data[LSC_SELFTEST_START_BIT] && (prior_state != ST_STOPPED || prior_busy);
        LSC_REG_CTRL: return data[LSC_CTRL_RUN_BIT] && prior_busy;
        default: return 0;
      endcase
    endfunction

    // the effect of an accepted write at W
    function void write_effect(logic [11:0] addr, logic [31:0] data, ref logic [6:0] clear_events);
      case (addr)
        LSC_REG_CTRL: begin
          scrub_en = data[LSC_CTRL_SCRUB_EN_BIT];
          if (data[LSC_CTRL_RUN_BIT] && state == ST_STOPPED) start_edge = e + 1;
        end
        LSC_REG_BOOT_PC: boot_pc = data;
        LSC_REG_DEV0_BASE: dev_base_q[0] = data;
        LSC_REG_DEV0_MASK: dev_mask_q[0] = data;
        LSC_REG_DEV1_BASE: dev_base_q[1] = data;
        LSC_REG_DEV1_MASK: dev_mask_q[1] = data;
        LSC_REG_SYNDROME: if (data[LSC_SYNDROME_VALID_BIT]) syndrome = 0;
        LSC_REG_MISMATCH_COUNT: mismatch_count = 0;
        LSC_REG_ECC_CORRECTED: begin
          ecc_count   = 0;
          ecc_unsure  = 0;
          ecc_cleared = e;
        end
        LSC_REG_BUS_ERROR: if (data[LSC_BUS_ERROR_WRITE_BIT]) bus_error_write = 0;
        LSC_REG_SELFTEST: begin
          if (data[LSC_SELFTEST_START_BIT]) begin
            selftest_busy  = 1;
            selftest_done  = 0;
            selftest_pass  = 0;
            selftest_start = e;
          end
        end
        LSC_REG_IRQ_ENABLE: irq_enable = data[6:0];
        LSC_REG_IRQ_STATUS: clear_events = data[6:0];
        default: ;
      endcase
    endfunction

    // one edge: the outputs of the cycle before it are compared, then the model takes the edge
    function void step(sample_t s);
      bit rb_seen, iso_seen, idle, check_valid, mismatch_check, completing;
      logic [6:0] set_events, clear_events, status_before, enable_before;
      bit [2:0] next, prior, prior2;
      logic [31:0] value, mask;
      longint t;
      bit ecc_fatal, restore_bad, pc_bad;
      int corrections, writeback, flips;
      bit [FATAL_W-1:0] fatal_causes;
      upset_t later[$];

      if (!s.rst_n) begin
        async_reset();
        return;
      end
      compare(s);
      e++;
      if (e < 0) return;

      set_events = 0;
      clear_events = 0;
      status_before = irq_status;
      enable_before = irq_enable;
      prior = state;
      prior2 = state_prev;

      // synchronizers: the levels at [e - 1], then the flops take edge e
      rb_seen = sync[0].level;
      iso_seen = sync[1].level;
      set_events[EV_SYNC_ERROR] = sync_edge(s.rb_req, s.isolate);

      // the system port at [e - 1], the requests dropped by a stop at e - 1, then the bus at e
      port_edge(s);
      if (e == drop_due) drop_requests();
      idle = idle_now(s);
      received[e] = '{s.m_req_ready, s.m_rsp_valid, s.m_rsp_data, s.m_rsp_error, s.m_in, s.m_run};
      reads_outstanding_before = sys_reads.size();
      cycles[e] = '{vec: s.m_vec, valid: m_run, request: -1};
      bus_edge(s);

      // compare of M's cycle e - LAG with C's cycle e, registered as a check at e + 2
      t = e - LAG;
      if (cycles.exists(t) && cycles[t].valid && t > last_stop) begin
        check_t c;
        c.t = t;
        c.flags = group_flags(cycles[t].vec, s.c_vec);
        c.mismatch = c.flags != 0;
        checks[e+2+(break_kind=="check")] = c;
        if (c.mismatch && verbose)
          tb_note($sformatf(
                  "model: M cycle %0d differs from C cycle %0d, groups %b\n  M %h\n  C %h",
                  t,
                  e,
                  c.flags,
                  cycles[t].vec,
                  s.c_vec
                  ));
      end

      // check registered at e
      check_last = check_now;
      check_last_valid = check_now_valid;
      check_now_valid = checks.exists(e);
      if (check_now_valid) begin
        check_now = checks[e];
        checks.delete(e);
      end
      if (e == forced_mismatch_edge) begin
        if (!check_now_valid) check_now.t = -1;
        check_now_valid = 1;
        check_now.mismatch = 1;
        check_now.flags = 0;
      end
      check_valid = check_now_valid && prior == ST_RUN;
      mismatch_check = check_valid && check_now.mismatch;
      if (check_valid) begin
        checks_made++;
        last_check_t = check_now.t;
      end

      // decodes of cycle e - 1: the scrub or restore read of edge e - 1, and the PC
      ecc_fatal = 0;
      restore_bad = 0;
      pc_bad = 0;
      corrections = 0;
      writeback = -1;
      flips = scrub_read ? decode_outcome(scrub_code, $sformatf("word %0d", scrub_word)) : 0;
      if (flips == 1) begin
        corrections++;
        writeback = scrub_word;
      end
      ecc_fatal |= flips == 2;
      flips = restore_read ? decode_outcome(restore_code, $sformatf("word %0d", restore_word)) : 0;
      if (flips == 1) corrections++;
      restore_bad = flips == 2;
      flips = decode_outcome(pc_upset, "the PC");
      if (flips == 1) begin
        corrections++;
        pc_upset = 0;
      end
      pc_bad = flips == 2;
      ecc_fatal |= restore_bad | pc_bad;
      if (ecc_fatal && first_ecc_fatal_edge < 0) first_ecc_fatal_edge = e;

      // reads of edge e see the safe state before the writes of e
      scrub_read = scrub_en && initialized && prior != ST_RESTORE;
      if (scrub_read) begin
        scrub_word = scrub_ptr;
        scrub_code = word_upset[scrub_ptr];
        scrub_ptr  = (scrub_ptr + 1) % SW;
        scrub_reads++;
      end
      restore_read = prior == ST_RESTORE && !startup && e > restore_edge && e <= restore_edge + SW;
      if (restore_read) begin
        restore_word = int'(e - restore_edge - 1);
        restore_code = word_upset[restore_word];
      end

      // apb: a completion, or the start of the next transfer
      pready = 0;
      pslverr = 0;
      completing = 0;
      if (apb_late) begin
        if (apb_late_seen >= 0 && e == apb_late_seen + 1) begin
          apb_busy   = 0;
          apb_late   = 0;
          completing = 1;
        end
      end else if (apb_busy && apb_write && e == apb_start + 1) begin
        if (!apb_err && !apb_write_lost) write_effect(apb_addr, apb_wdata, clear_events);
        apb_write_lost = 0;
        apb_busy   = 0;
        completing = 1;
      end else if (apb_busy && !apb_write && e == apb_start + 1) begin
        pready = 1;
        pslverr = apb_err;
        prdata = apb_rdata;
        prdata_mask = apb_rmask;

        // a device read that left the buffer on S shows on the port only at [S]
        if (apb_addr == LSC_REG_STATUS && !apb_err)
          foreach (requests[i])
          if (requests[i].device && !requests[i].write && requests[i].issue_edge == e - 1)
            prdata[LSC_STATUS_REPLAY_BIT] = 1;
      end else if (apb_busy && !apb_write && e == apb_start + 2) begin
        apb_busy   = 0;
        completing = 1;
      end
      if (!apb_busy && !completing && s.psel) begin
        apb_busy  = 1;
        apb_start = e;
        apb_write = s.pwrite;
        apb_addr  = s.paddr;
        apb_wdata = s.pwdata;
        if (s.pwrite) begin
          apb_err = write_refused(s.paddr, s.pwdata, s.pstrb, s.pprot, prior, selftest_busy);
          pready  = 1;
          pslverr = apb_err;
        end else apb_err = !mapped(s.paddr);
      end

      // commit of the check registered at e - 1
      word_committed = 0;
      if (check_last_valid && !check_last.mismatch && prior == ST_RUN && e != forced_no_commit_edge)
        commit(check_last);

      // scrub write-back, dropped for a commit of its word at e - 1 or of any word at e
      if (writeback >= 0) begin
        if (word_committed || word_commit_edge[writeback] == e - 1) begin
          scrub_cancels++;
          last_scrub_cancel_edge = e;
        end else begin
          word_upset[writeback] = 0;
          scrub_writebacks++;
        end
      end

      // corrections, one count per edge
      if (corrections > 0) begin
        set_events[EV_ECC_CORRECTED] = 1;
        last_correction_edge = e;
      end
      ecc_backlog += corrections;
      if (e == owed_due) begin
        ecc_backlog++;
        set_events[EV_ECC_CORRECTED] = 1;
      end
      if (ecc_backlog > 0 && !(break_kind == "ecc" && corrections > 0)) begin
        if (ecc_count != 32'hFFFF_FFFF) ecc_count++;
        ecc_backlog--;
        if (ecc_cleared == e) ecc_unsure = 1;
      end

      // fatal causes of edge e
      fatal_causes = 0;
      fatal_causes[CAUSE_ECC] = break_kind == "fatal" ? ecc_fatal_late : ecc_fatal;
      fatal_causes[CAUSE_STATE_PARITY] = e == state_parity_edge + 1 + (break_kind == "fatal");
      fatal_causes[CAUSE_QUEUE_PARITY] = e == queue_fatal_due;
      fatal_causes[CAUSE_REPLAY] = e == replay_fatal_due;
      for (int c = CAUSE_RESET_SYNC; c < FATAL_W; c++)
      fatal_causes[c] = group_fatal_due[c] == e + longint'(break_kind == "fatal");
      fatal_causes[CAUSE_REQUEST_PARITY] |= e == request_fatal_due + longint'(break_kind == "fatal");
      if (fatal_causes[CAUSE_QUEUE_PARITY]) last_queue_fatal_edge = e;
      if (fatal_causes[CAUSE_REPLAY]) last_replay_fatal_edge = e;
      ecc_fatal_late = ecc_fatal;
      bus_faults(s, prior, prior2);
      bus_path_edge(s, prior2 == ST_RUN && prior != ST_RUN);

      // recovery state
      next = prior;
      case (prior)
        ST_STOPPED:
        if (e == start_edge) begin
          next = ST_DRAIN;
          startup = 1;
          drain_edge = e;
        end
        ST_RUN:
        if (mismatch_check || rb_seen) begin
          next = ST_FROZEN;
          freeze_edge = e;
          freeze_mismatch = mismatch_check && !rb_seen;
          freezes++;
          last_freeze_edge = e;
          if (rb_seen) last_rb_seen = e;
        end
        ST_FROZEN:
        if (rb_seen) begin
          next = ST_DRAIN;
          startup = 0;
          drain_edge = e;
          if (freeze_mismatch || freeze_edge != e - 1) last_rb_seen = e;
        end
        ST_DRAIN:
        if (e > drain_edge && idle) begin
          next = ST_RESTORE;
          restore_edge = e;
          last_drain_cycles = e - drain_edge;
        end
        ST_RESTORE:
        if (e == restore_edge + SW + 3) begin
          next = startup ? ST_RUN : ST_ACKED;
          restores++;
          if (startup) initialized = 1;
        end
        ST_ACKED: if (!rb_seen) next = ST_RUN;
        default:  ;
      endcase
      if (prior != ST_ISOLATED && prior != ST_FAILED && iso_seen) next = ST_ISOLATED;
      if (fatal_causes != 0) begin
        cause |= fatal_causes;
        if (fatal_causes[CAUSE_STATE_PARITY] || !(prior inside {ST_ISOLATED, ST_FAILED}))
          next = ST_FAILED;
      end
      if (next == ST_ISOLATED && prior != ST_ISOLATED) last_isolate_edge = e;
      if (next == ST_FAILED && prior != ST_FAILED) failed_edge = e;
      if (prior == ST_ISOLATED && prior2 != ST_ISOLATED) set_events[EV_ISOLATED] = 1;
      if (prior == ST_FAILED && prior2 != ST_FAILED) set_events[EV_FATAL] = 1;
      if (next == ST_RUN && prior != ST_RUN) begin
        run_edge = e;
        commit_base = commits;
      end
      if (next == ST_ACKED && prior != ST_ACKED) last_ack_rise = e;

      state_prev = prior;
      state = next;

      // stop edge: the edge after the state left RUN
      if (prior2 == ST_RUN && prior != ST_RUN) stop_pair();

      // replay release ends the hold one edge later
      if (hold && !replay_held && e == replay_release_edge + 1) hold = 0;

      // restore beats
      restore_valid = 0;
      restore_pc = 0;
      restore_idx = 0;
      restore_data = 0;
      restore_data_unsure = 0;
      t = restore_edge + (break_kind == "restore");
      // a restore cut short on edge I still shows its beat at [I]
      if ((state == ST_RESTORE || (prior == ST_RESTORE && state inside {ST_ISOLATED, ST_FAILED})) &&
          e >= t + 2 && e <= t + SW + 2) begin
        restore_valid = 1;
        if (e == t + SW + 2) begin
          restore_pc = 1;
          if (startup) begin
            safe_pc  = boot_pc;
            pc_upset = 0;
          end
          restore_data = safe_pc;
          restore_data_unsure = pc_bad;
        end else begin
          restore_idx = int'(e - t - 2);
          if (startup) begin
            safe[restore_idx] = 0;
            word_upset[restore_idx] = 0;
          end
          restore_data = safe[restore_idx];
          restore_data_unsure = restore_bad;
        end
      end

      // registers updated by the hardware
      if (selftest_busy && e == selftest_start + SELFTEST_CYCLES) begin
        selftest_busy = 0;
        selftest_done = 1;
        selftest_pass = selftest_expect_pass ^ (break_kind == "selftest");
        set_events[EV_SELFTEST_DONE] = 1;
      end
      if (capture_pending && e == capture_edge + 1) begin
        if (mismatch_count != 32'hFFFF_FFFF) mismatch_count++;
        if (!syndrome[LSC_SYNDROME_VALID_BIT]) begin
          syndrome = capture_flags & ((32'h1 << NUM_GROUPS) - 1);
          syndrome[LSC_SYNDROME_VALID_BIT] = 1;
          mismatch_cycle = capture_edge;
        end
        set_events[EV_MISMATCH] = 1;
        capture_pending = 0;
      end
      if (mismatch_check) begin
        mismatches_checked++;
        capture_pending = 1;
        capture_flags = check_now.flags;
        capture_edge = e;
      end
      if (bus_error_edge == e - 1) begin
        bus_error_write = 1;
        set_events[EV_BUS_ERROR] = 1;
      end

      // events: a set wins over a clear of the same edge
      irq_status = (irq_status & ~clear_events) | set_events;

      // outputs at [e]
      m_run = state == ST_RUN || state_prev == ST_RUN;
      mismatch = state == ST_FROZEN && freeze_mismatch && e >= freeze_edge + 1;
      if (mismatch && last_mismatch_rise < freeze_edge) last_mismatch_rise = e;
      rb_ack = state == ST_ACKED;
      fatal = state == ST_FAILED;
      irq = |(status_before & enable_before);
      irq_unsure = e - bus_error_edge <= 2;
      if (selftest_open_edge >= 0 && e >= selftest_open_edge + 3 &&
          (status_before & enable_before & ~(7'h1 << EV_SELFTEST_DONE)) == 0)
        irq_unsure = 1;
      m_in_unsure = hold_unsure || e == replay_release_edge + 1;
      m_in = hold ? 32'h0 : s.in & ((IN_W >= 32) ? 32'hFFFF_FFFF : ((32'h1 << IN_W) - 1));

      // a read is answered with the register state at [S]
      if (apb_busy && !apb_write && e == apb_start) begin
        read_value(apb_addr, value, mask);
        if (apb_err) begin
          value = 0;
          mask  = 32'hFFFF_FFFF;
        end
        if (apb_addr == LSC_REG_CYCLE_LO && !apb_err) cycle_hi_latch = 32'((e + 1) >> 32);
        apb_rdata = value ^ 32'(break_kind == "apb");
        apb_rmask = mask;
      end

      // flips made between this edge and the next
      foreach (upsets[i]) if (upsets[i].after == e) apply_upset(upsets[i]);
      later  = upsets.find(u) with (u.after > e);
      upsets = later;

      // keep the histories short
      if (cycles.exists(e - 64)) cycles.delete(e - 64);
      if (received.exists(e - 64)) received.delete(e - 64);
      if (requests.exists(next_request - 300)) prune(next_request - 300);
    endfunction

    `include "jf_lsc_ref_bus.svh"

    bit capture_pending = 0;
    logic [31:0] capture_flags = 0;
    longint capture_edge = -1000;
    bit word_committed = 0;
    bit ecc_fatal_late = 0;

    // Both chains and held copies of each synchronizer bit. A swap is a late chain catching up
    // while the early one moves again, so the copies take the late chain's sample. The same
    // difference on two cycles, or copies that differ, is the error.
    function bit sync_edge(bit rb_req, bit isolate);
      bit port[SYNC_BITS];
      bit differ, swap, again, error, late;
      sync_force_t later[$];
      port[0] = rb_req;
      port[1] = isolate;
      error   = 0;
      foreach (sync[k]) begin
        differ = sync[k].a2a ^ sync[k].a2b;
        swap   = differ && sync[k].differ && (sync[k].a2a ^ sync[k].last_a);
        again  = differ && sync[k].differ && !(sync[k].a2a ^ sync[k].last_a);
        error |= again || (sync[k].held_a ^ sync[k].held_b);

        // the older rule: copies move only while the chains agree, and any two cycles apart fail
        if (break_kind == "sync") begin
          error |= differ && sync[k].differ;
          swap = 0;
        end
        sync[k].held_a = differ ? sync[k].held_a ^ swap : sync[k].a2a;
        sync[k].held_b = differ ? sync[k].held_b ^ swap : sync[k].a2b;
        sync[k].differ = differ;
        sync[k].last_a = sync[k].a2a;
        sync[k].a2a = sync[k].a1a;
        sync[k].a2b = sync[k].a1b;
        sync[k].a1a = port[k];
        sync[k].a1b = port[k];
      end

      // forced flops read their value in this cycle, and the level sees them
      foreach (sync_forces[i]) begin
        if (sync_forces[i].cycle != e) continue;
        case (sync_forces[i].flop)
          SYNC_A1: sync[sync_forces[i].index].a1a = sync_forces[i].value;
          SYNC_A2: sync[sync_forces[i].index].a2a = sync_forces[i].value;
          SYNC_B1: sync[sync_forces[i].index].a1b = sync_forces[i].value;
          SYNC_B2: sync[sync_forces[i].index].a2b = sync_forces[i].value;
          SYNC_HELD_A: sync[sync_forces[i].index].held_a = sync_forces[i].value;
          default: sync[sync_forces[i].index].held_b = sync_forces[i].value;
        endcase
      end
      later = sync_forces.find(f) with (f.cycle > e);
      sync_forces = later;
      foreach (sync[k]) if (sync[k].held_a == sync[k].held_b) sync[k].level = sync[k].held_a;

      if (break_kind == "sync_error") begin
        late = sync_error_late;
        sync_error_late = error;
        error = late;
      end
      if (error) sync_error_edges.push_back(e);
      return error;
    endfunction

    // a test forces a synchronizer flop to value in cycle [cycle]
    function void sync_force(int index, int flop, bit value, longint cycle);
      if (cycle <= e)
        tb_error($sformatf("model: synchronizer force of cycle %0d reported at %0d", cycle, e));
      else sync_forces.push_back('{cycle: cycle, index: index, flop: flop, value: value});
    endfunction

    // a flop covered by the compare, flipped by a test, makes the check of this edge a mismatch
    longint forced_mismatch_edge = -1000;
    longint forced_no_commit_edge = -1000;
    longint ecc_cleared = -1000;

    // a flip the test makes between edge after and the next, applied once the model took that edge
    function void upset(int kind, int index, logic [CODE_W-1:0] mask, longint after,
                        int effect = EFFECT_NONE);
      upset_t u;
      u = '{kind: kind, index: index, mask: mask, after: after, effect: effect};
      if (after < e) tb_error($sformatf("model: upset after edge %0d reported late", after));
      else if (after == e) apply_upset(u);
      else upsets.push_back(u);
    endfunction

    function void apply_upset(upset_t u);
      int marked;
      case (u.kind)
        UPSET_WORD: word_upset[u.index] ^= u.mask;
        UPSET_PC: pc_upset ^= u.mask;
        UPSET_STATE_PARITY: state_parity_edge = e;
        UPSET_GROUP: begin
          // a group checked every edge, the restore beat on the next edge
          // the beat register fails the pair on the edge of its check, the rest one edge later
          if (group_fatal_due[u.index] < 0)
            group_fatal_due[u.index] = e + (u.index == CAUSE_RESTORE_PARITY &&
                                            u.effect inside {EFFECT_NONE, EFFECT_BEAT_NOW} ? 1 : 2);
          upset_effect(u.effect);
          if (u.effect == EFFECT_CAUSE) cause ^= u.mask[FATAL_W-1:0];
        end
        UPSET_REQUEST: begin
          if (bus_buffer.size() == 0) tb_error("model: request buffer upset with the buffer empty");
          else request_bad = bus_buffer[0];
        end
        default: begin
          // every write that has left the request buffer and not issued
          marked = 0;
          foreach (writes_pending[i]) begin
            if (requests[writes_pending[i]].dropped || requests[writes_pending[i]].t >= e) continue;
            requests[writes_pending[i]].bad_parity = 1;
            marked++;
          end
          if (marked == 0) tb_error("model: store queue upset with no write queued");
        end
      endcase
    endfunction

    // what the upset can do before FAILED, for the flops the tests deposit into
    bit apb_write_lost = 0;
    longint response_bad_edge = -1000;
    longint pready_flip_edge = -1000;
    longint beats_unsure_from = -1000;
    longint beats_unsure_until = -1000;
    longint mismatch_unsure_edge = -1000;
    bit port_gated = 0;
    longint port_lost = -1;
    longint selftest_open_edge = -1000;
    longint mismatch_flip_edge = -1000;
    longint rb_ack_flip_edge = -1000;
    longint rb_ack_unsure_edge = -1000;
    bit fatal_forced = 0;
    bit cycle_hi_unsure = 0;
    longint owed_due = -1000;
    bit apb_late = 0;
    longint apb_late_seen = -1;

    function void upset_effect(int effect);
      case (effect)
        EFFECT_BEAT_NOW: begin
          beats_unsure_from  = e;
          beats_unsure_until = e;
        end
        EFFECT_BEATS: begin
          // beats loaded on e + 1 and e + 2 come from the upset control
          beats_unsure_from  = e + 1;
          beats_unsure_until = e + 2;
        end
        EFFECT_PORT: begin
          // the request in the register never reaches the system and counts as taken once the
          // system is ready
          bus_follow = 0;
          if (bus_port >= 0) begin
            port_gated = 1;
            port_lost  = bus_port;
            lose_request(bus_port);
          end
        end
        EFFECT_RESPONSE: response_bad_edge = e;
        EFFECT_PREADY: begin
          response_bad_edge = e;
          pready_flip_edge  = e;
        end
        EFFECT_READ_ERROR, EFFECT_WORD_SELECT: begin
          // a word select turned into CYCLE_LO latches the upper half as that read would
          if (effect == EFFECT_WORD_SELECT) cycle_hi_unsure = 1;
          if (apb_busy && !apb_write && apb_start == e) begin
            apb_err   = 1;
            apb_rdata = 0;
            apb_rmask = 32'hFFFF_FFFF;
          end
        end
        EFFECT_NO_WRITE: if (apb_busy && apb_write && apb_start == e) apb_write_lost = 1;
        EFFECT_FREEZE: begin
          if (capture_pending && capture_edge == e) capture_pending = 0;
        end
        EFFECT_SELFTEST: if (selftest_open_edge < 0) selftest_open_edge = e;
        EFFECT_MISMATCH_OUT: begin
          mismatch_flip_edge   = e;
          mismatch_unsure_edge = e + 1;
        end
        EFFECT_RB_ACK_OUT: begin
          rb_ack_flip_edge   = e;
          rb_ack_unsure_edge = e + 1;
        end
        EFFECT_FATAL_OUT: fatal_forced = 1;
        EFFECT_OWED: begin
          if (ecc_backlog != 0)
            tb_error("model: an upset of the owed count with corrections owed is not predicted");
          owed_due = e + 2;
        end
        EFFECT_XFER: begin
          if (apb_busy && !apb_write && apb_start == e) begin
            apb_late = 1;
            apb_late_seen = -1;
          end
        end
        default: ;
      endcase
    endfunction

    // A lost write is gone. A lost read stays in flight for the block, which counted it as
    // taken, though no response will come.
    function void lose_request(longint id);
      longint keep[$];
      sys_read_t r;
      keep = writes_pending.find(x) with (x != id);
      writes_pending = keep;
      keep = reads_pending.find(x) with (x != id);
      reads_pending = keep;
      if (requests[id].write) requests[id].dropped = 1;
      else begin
        r.request = id;
        r.drop = DROP_YES;
        sys_reads.push_back(r);
      end
    endfunction

    // SECDED outcome of a code word with these bits flipped
    function int decode_outcome(logic [CODE_W-1:0] flipped, string what);
      int n;
      n = $countones(flipped);
      if (n > 2) tb_error($sformatf("model: %0d flipped bits in %s are not predicted", n, what));
      return n;
    endfunction

    // A device read leaves the buffer on the first edge E after the one its request was marked
    // checked on, with the queue, the port register and the outstanding reads empty at [E - 1].
    // With a replay held it is answered at [E] instead, or fails the pair on E + 1.
    function void bus_faults(sample_t s, bit [2:0] prior, bit [2:0] prior2);
      longint id;
      if (queue_parity_error()) begin
        queue_fatal_due = e + 1 + (break_kind == "fatal");
        block_queue();
      end

      // the stop edge drops it with the buffer
      if (prior2 == ST_RUN && prior != ST_RUN) return;
      id = replay_read_leaving(s);
      if (id < 0) return;
      if (requests[id].addr == replay_addr) replay_answer_due = e + 1;
      else begin
        replay_fatal_due = e + 1 + (break_kind == "fatal");
        requests[id].dropped = 1;
      end
    endfunction

    // the head write is checked and released at e and its parity is bad
    function bit queue_parity_error();
      longint id;
      foreach (writes_pending[i]) begin
        id = writes_pending[i];
        if (requests[id].dropped) continue;
        return requests[id].bad_parity && requests[id].released_edge >= 0 &&
            requests[id].released_edge <= e && requests[id].checked_edge >= 0 &&
            requests[id].checked_edge <= e;
      end
      return 0;
    endfunction

    // the first device read after a restart, when it leaves the request buffer at e
    function longint replay_read_leaving(sample_t s);
      longint id;
      if (!replay_held || replay_answered) return -1;
      if (s.sys_req_valid || reads_outstanding_before != 0) return -1;
      foreach (reads_pending[i]) begin
        id = reads_pending[i];
        if (requests[id].dropped) continue;
        if (!requests[id].device) return -1;
        if (requests[id].checked_edge < 0 || requests[id].checked_edge >= e) return -1;
        foreach (writes_pending[w])
        if (!requests[writes_pending[w]].dropped && writes_pending[w] < id) return -1;
        return id;
      end
      return -1;
    endfunction

    // nothing issues from the store queue after a parity error at its head
    function void block_queue();
      foreach (writes_pending[i]) requests[writes_pending[i]].dropped = 1;
      writes_pending.delete();
    endfunction

    // requests that can no longer be matched
    function void prune(longint id);
      request_t q;
      q = requests[id];
      if (q.dropped && q.issue_edge < 0) requests.delete(id);
      else if (q.write && q.accept_edge >= 0) requests.delete(id);
      else if (!q.write && (q.responded || (q.issue_edge < 0 && !q.device && q.dropped)))
        requests.delete(id);
    endfunction

    // a write released by edge k that has not reached the system port
    function bit released_waiting(longint k);
      foreach (writes_pending[i]) begin
        if (requests[writes_pending[i]].dropped) continue;
        return requests[writes_pending[i]].released_edge >= 0 &&
            requests[writes_pending[i]].released_edge <= k;
      end
      return 0;
    endfunction

    // a normal read taken from M by edge k that has not reached the system port, with room for it
    function bit read_waiting(longint k);
      if (sys_reads.size() + 1 >= MAX_READS) return 0;
      foreach (reads_pending[i]) begin
        if (requests[reads_pending[i]].dropped) continue;
        return requests[reads_pending[i]].t <= k && !requests[reads_pending[i]].device;
      end
      return 0;
    endfunction

    // reads on the port register or outstanding, responses up to the last edge taken counted
    function int reads_in_flight();
      int n;
      n = 0;
      foreach (requests[id])
      if (!requests[id].write && requests[id].issue_edge >= 0 && !requests[id].responded) n++;
      return n;
    endfunction

    // writes released but not yet taken by the system
    function int writes_in_flight();
      int n;
      n = 0;
      foreach (requests[id])
      if (requests[id].write && !requests[id].dropped && requests[id].released_edge >= 0 &&
          requests[id].accept_edge < 0)
        n++;
      return n;
    endfunction

    // what must hold once the bus is quiet
    function void final_check();
      foreach (requests[id]) begin
        if (requests[id].write && !requests[id].dropped && requests[id].released_edge >= 0 &&
            requests[id].issue_edge < 0)
          tb_error($sformatf(
                   "released write 0x%08h data 0x%08h never reached the system",
                   requests[id].addr,
                   requests[id].wdata
                   ));
      end
    endfunction

  endclass

endpackage
