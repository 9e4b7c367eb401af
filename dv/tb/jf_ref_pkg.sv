package jf_ref_pkg;

  // constants below are shared with the testbench, so some stay unused here
  /* verilator lint_off UNUSEDPARAM */

  // size limits
  localparam int MAX_FAULTS = 512;
  localparam int MAX_PAIRS = 8;
  localparam int NUM_INTERNAL = 10;
  localparam int MAX_ACKS = MAX_PAIRS + 2;
  localparam int NUM_PROFILES = 4;
  localparam int QUEUE_DEPTH = 2;

  // severities
  localparam bit [1:0] SEV_IGNORE = 2'd0;
  localparam bit [1:0] SEV_INTERRUPT = 2'd1;
  localparam bit [1:0] SEV_RECOVERABLE = 2'd2;
  localparam bit [1:0] SEV_FATAL = 2'd3;

  // pair sequencer states
  localparam bit [2:0] PAIR_ACTIVE = 3'd0;
  localparam bit [2:0] PAIR_RB_WAIT = 3'd1;
  localparam bit [2:0] PAIR_RB_REQ = 3'd2;
  localparam bit [2:0] PAIR_RB_DROP = 3'd3;
  localparam bit [2:0] PAIR_OBSERVE = 3'd4;
  localparam bit [2:0] PAIR_ISOLATED = 3'd5;
  localparam bit [2:0] PAIR_FAILED = 3'd6;

  // global rollback states
  localparam bit [2:0] GLOBAL_NORMAL = 3'd0;
  localparam bit [2:0] GLOBAL_ROLLBACK = 3'd1;
  localparam bit [2:0] GLOBAL_DEGRADED = 3'd2;
  localparam bit [2:0] GLOBAL_DEGRADED_ROLLBACK = 3'd3;
  localparam bit [2:0] GLOBAL_SAFE_FAILURE = 3'd4;

  // reset handshake states
  localparam bit [2:0] RST_IDLE = 3'd0;
  localparam bit [2:0] RST_WAIT_LOW = 3'd1;
  localparam bit [2:0] RST_REQ = 3'd2;
  localparam bit [2:0] RST_DROP = 3'd3;
  localparam bit [2:0] RST_DONE = 3'd4;

  // internal fault bits
  localparam int INT_MISMATCH = 0;
  localparam int INT_CFG_PARITY = 1;
  localparam int INT_INPUT_PARITY = 2;
  localparam int INT_POLICY_PARITY = 3;
  localparam int INT_PAIR_PARITY = 4;
  localparam int INT_LOG_PARITY = 5;
  localparam int INT_VOTE = 6;
  localparam int INT_FAULT_SYNC = 7;
  localparam int INT_ACK_SYNC = 8;
  localparam int INT_RST_SYNC = 9;

  // read selects of the register file
  localparam int READ_MISC = 0;
  localparam int READ_STATUS = 1;
  localparam int READ_INJECT = 2;
  localparam int READ_LEVEL = 3;
  localparam int READ_POLICY = 4;
  localparam int READ_SELECTS = 5;

  // event bits
  localparam int EV_INTERRUPT = 0;
  localparam int EV_RB_DONE = 1;
  localparam int EV_PAIR_ISOLATED = 2;
  localparam int EV_LOG_NOT_EMPTY = 3;
  localparam int EV_LOG_OVERFLOW = 4;
  localparam int EV_LOCK_VIOLATION = 5;
  localparam int EV_RST_DONE = 6;
  localparam int EV_RST_TIMEOUT = 7;
  localparam int EV_INTERNAL = 8;

  // register offsets
  localparam bit [11:0] ADDR_ID = 12'h000;
  localparam bit [11:0] ADDR_PARAMS = 12'h004;
  localparam bit [11:0] ADDR_CTRL = 12'h008;
  localparam bit [11:0] ADDR_ALARM_TIMEOUT = 12'h00C;
  localparam bit [11:0] ADDR_ALARM_ACK = 12'h010;
  localparam bit [11:0] ADDR_ERR_CFG = 12'h014;
  localparam bit [11:0] ADDR_ERR_PERIOD = 12'h018;
  localparam bit [11:0] ADDR_ERR_MIN = 12'h01C;
  localparam bit [11:0] ADDR_ERR_RELEASE = 12'h020;
  localparam bit [11:0] ADDR_RST_TIMEOUT = 12'h024;
  localparam bit [11:0] ADDR_RB_CFG = 12'h028;
  localparam bit [11:0] ADDR_RB_WINDOW = 12'h02C;
  localparam bit [11:0] ADDR_RB_TIMEOUT = 12'h030;
  localparam bit [11:0] ADDR_TEST = 12'h034;
  localparam bit [11:0] ADDR_LOCK = 12'h038;
  localparam bit [11:0] ADDR_KEY = 12'h03C;
  localparam bit [11:0] ADDR_ESC_PROF0 = 12'h040;
  localparam bit [11:0] ADDR_EVENTS = 12'h050;
  localparam bit [11:0] ADDR_EVENT_EN = 12'h054;
  localparam bit [11:0] ADDR_INTFAULT = 12'h058;
  localparam bit [11:0] ADDR_STATE = 12'h05C;
  localparam bit [11:0] ADDR_PAIR_STATE = 12'h060;
  localparam bit [11:0] ADDR_PAIR_ATTEMPT = 12'h064;
  localparam bit [11:0] ADDR_LOG_STATUS = 12'h068;
  localparam bit [11:0] ADDR_LOG_OVERFLOW = 12'h06C;
  localparam bit [11:0] ADDR_LOG_HEAD = 12'h070;
  localparam bit [11:0] ADDR_LOG_HEAD_TS_LO = 12'h074;
  localparam bit [11:0] ADDR_LOG_HEAD_TS_HI = 12'h078;
  localparam bit [11:0] ADDR_LOG_POP = 12'h07C;
  localparam bit [11:0] ADDR_FF_INFO = 12'h080;
  localparam bit [11:0] ADDR_FF_TS_LO = 12'h084;
  localparam bit [11:0] ADDR_FF_TS_HI = 12'h088;
  localparam bit [11:0] ADDR_STATUS0 = 12'h100;
  localparam bit [11:0] ADDR_INJECT0 = 12'h140;
  localparam bit [11:0] ADDR_LEVEL0 = 12'h180;
  localparam bit [11:0] ADDR_POLICY0 = 12'h800;

  // constants
  localparam bit [31:0] ID_VALUE = 32'h4A46_4355;
  localparam bit [31:0] KEY_FIRST = 32'h4B45_5931;
  localparam bit [31:0] KEY_SECOND = 32'h4B45_5932;
  localparam bit [16:0] POLICY_RESET = 17'h1_0003;
  localparam bit [23:0] COUNT_MAX = 24'hFF_FFFF;
  localparam bit [23:0] MIN_RB_WINDOW = 24'd32;
  /* verilator lint_on UNUSEDPARAM */

  // one copy of the reaction and error-out controllers
  typedef struct packed {
    bit        fatal;
    bit        armed;
    bit        pending;
    bit [23:0] alarm_count;
    bit [2:0]  rst_state;
    bit [23:0] rst_count;
    bit        rst_req;
    bit        rst_done;
    bit        rst_timeout;
    bit        asserted;
    bit        release_pending;
    bit [23:0] min_count;
    bit [23:0] toggle_count;
    bit        phase;
    bit        pin;
  } copy_t;

  // flops of one copy, for upsets forced by the testbench
  typedef enum int {
    FLOP_FATAL,
    FLOP_ARMED,
    FLOP_PENDING,
    FLOP_ALARM_COUNT,
    FLOP_RST_STATE,
    FLOP_RST_REQ,
    FLOP_RST_COUNT,
    FLOP_RST_DONE,
    FLOP_RST_TIMEOUT,
    FLOP_ASSERTED,
    FLOP_RELEASE_PENDING,
    FLOP_MIN_COUNT,
    FLOP_TOGGLE_COUNT,
    FLOP_PHASE,
    FLOP_PIN,
    FLOP_KINDS
  } core_flop_e;

  function automatic int core_flop_width(core_flop_e flop);
    case (flop)
      FLOP_ALARM_COUNT, FLOP_RST_COUNT, FLOP_MIN_COUNT, FLOP_TOGGLE_COUNT: return 24;
      FLOP_RST_STATE: return 3;
      default: return 1;
    endcase
  endfunction

  // synchronizer flops a test may force, fault lines then acknowledges
  typedef enum int {
    SYNC_LINE_A1,
    SYNC_LINE_A2,
    SYNC_LINE_B1,
    SYNC_LINE_B2,
    SYNC_ACK_A1,
    SYNC_ACK_A2,
    SYNC_ACK_B1,
    SYNC_ACK_B2,
    SYNC_ACK_HELD_A,
    SYNC_ACK_HELD_B,
    SYNC_RST_A1,
    SYNC_RST_A2,
    SYNC_RST_B1,
    SYNC_RST_B2,
    SYNC_LINE_LAST_A,
    SYNC_ACK_LAST_A,
    SYNC_FLOPS
  } sync_flop_e;

  typedef struct {
    sync_flop_e flop;
    int index;
    bit value;
    int unsigned cycles;
  } sync_force_t;

  // one pair sequencer
  typedef struct packed {
    bit [2:0]  state;
    bit [2:0]  attempt;
    bit        recur;
    bit [23:0] handshake_count;
    bit [23:0] window_count;
    bit        req;
    bit        isolate;
  } pair_t;

  // one log entry
  typedef struct packed {
    bit [9:0]  index;
    bit [1:0]  sev;
    bit        esc;
    bit [63:0] ts;
  } entry_t;

  // the model classes are declared inside their package
  /* verilator lint_off DECLFILENAME */

  // occurrence vector of one cycle, kept sparse in rising fault index
  class jf_ref_vector;
    int unsigned index[$];
    bit [2:0] code[$];
    /* verilator lint_off UNUSEDSIGNAL */
    // read by the model through the handle, which lint does not see
    bit [63:0] ts;
    // parity errors while queued, the timestamp one goes into every log entry written from it
    bit held_error;
    bit stamp_error;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(bit [63:0] stamp);
      ts = stamp;
    endfunction

    function void add(int unsigned fault_index, bit [2:0] fault_code);
      int position = index.size();
      while (position > 0 && index[position-1] > fault_index) position--;
      index.insert(position, fault_index);
      code.insert(position, fault_code);
    endfunction

    function int size();
      return index.size();
    endfunction
  endclass

  class jf_ref_model;

    // members read only by the testbench through the handle look unused to lint
    /* verilator lint_off UNUSEDSIGNAL */

    // predicted outputs in the cycle after the last step
    bit err_out_n;
    bit irq;
    bit [7:0] rb_req;
    bit [7:0] pair_isolate;
    bit rst_req;
    bit pready;
    bit [31:0] prdata;
    bit pslverr;

    // set with pready when prdata and pslverr carry a read response
    bit read_response;

    // edge number of the last active edge, all ones before edge 0
    longint unsigned edge_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // counters since the last reset
    int unsigned occurrences_total;
    int unsigned entries_written;
    longint unsigned overflow_total;

    // setup phases that saw penable high, or access phases that saw psel or penable low
    int unsigned apb_protocol_errors;

    // sizes
    int fault_count;
    int pair_count;
    int depth;
    int fault_words;
    bit [MAX_FAULTS-1:0] fault_mask;

    // reset synchronizer chains and edge number
    bit rst_a1;
    bit rst_a2;
    bit rst_b1;
    bit rst_b2;
    bit rst_differed;
    longint now;

    // configuration
    bit [1:0] ctrl;
    bit [23:0] alarm_timeout;
    bit err_mode;
    bit [23:0] err_period;
    bit [23:0] err_min;
    bit [23:0] rst_timeout;
    bit [2:0] rb_limit;
    bit [2:0] rb_spares;
    bit [23:0] rb_window;
    bit [23:0] rb_timeout;
    bit lock;
    bit key_armed;
    bit [3:0] threshold[NUM_PROFILES];
    bit [23:0] leak_period[NUM_PROFILES];
    bit [8:0] event_enable;
    bit [MAX_FAULTS-1:0] inject;
    bit [1:0] sev[MAX_FAULTS];
    bit [2:0] pair[MAX_FAULTS];
    bit [1:0] profile[MAX_FAULTS];
    bit [3:0] filter_length[MAX_FAULTS];
    bit [MAX_FAULTS-1:0] level_mode;
    bit [MAX_FAULTS-1:0] enabled;

    // input stage
    bit [MAX_FAULTS-1:0] sync1_a;
    bit [MAX_FAULTS-1:0] sync2_a;
    bit [MAX_FAULTS-1:0] sync1_b;
    bit [MAX_FAULTS-1:0] sync2_b;
    bit [MAX_FAULTS-1:0] sync_differed;
    bit [MAX_FAULTS-1:0] sync_last_a;
    bit [MAX_FAULTS-1:0] level;
    bit [3:0] filter_count[MAX_FAULTS];
    bit [MAX_FAULTS-1:0] gated;
    bit [MAX_FAULTS-1:0] occ;
    bit [MAX_FAULTS-1:0] status;

    // classification and escalation
    bit [MAX_FAULTS-1:0] esc;
    bit [3:0] bucket[MAX_FAULTS];
    bit [23:0] leak_count[NUM_PROFILES];
    bit [NUM_PROFILES-1:0] tick;
    bit fatal_req;
    bit int_occ;
    bit [MAX_PAIRS-1:0] rec_occ;
    bit [MAX_PAIRS-1:0] rec_level;

    // acknowledge synchronizers, bit k below pair_count is rb_ack_i[k], then rst_ack_i, err_ack_i
    bit [MAX_ACKS-1:0] ack_mask;
    bit [MAX_ACKS-1:0] ack1_a;
    bit [MAX_ACKS-1:0] ack2_a;
    bit [MAX_ACKS-1:0] ack1_b;
    bit [MAX_ACKS-1:0] ack2_b;
    bit [MAX_ACKS-1:0] ack_differed;
    bit [MAX_ACKS-1:0] ack_last_a;
    bit [MAX_ACKS-1:0] ack_held_a;
    bit [MAX_ACKS-1:0] ack_held_b;
    bit [MAX_ACKS-1:0] ack_level;
    bit [MAX_ACKS-1:0] ack_level_before;
    bit [MAX_PAIRS-1:0] rb_ack_s;
    bit rst_ack_s;
    bit err_ack_s;

    // synchronizer flops held at a forced value
    sync_force_t forces[$];

    // self-checking core
    copy_t copies[2];
    bit seen;
    bit ack_previous;
    bit asserted_previous;
    bit mismatch;

    // rollback sequencers
    pair_t pairs[MAX_PAIRS];
    bit rb_done_pulse;
    bit isolated_pulse;

    // internal faults
    bit [NUM_INTERNAL-1:0] detect;
    bit [NUM_INTERNAL-1:0] detect_before;
    bit [NUM_INTERNAL-1:0] intfault;
    bit ctrl_parity_flipped;

    // register file command flops set by an upset, acting on the next edge
    bit upset_write;
    bit [11:0] upset_write_addr;
    bit [31:0] upset_write_data;
    bit upset_violation;
    bit upset_unlock;
    bit [NUM_PROFILES-1:0] upset_restart;

    int unsigned forced_cycles[NUM_INTERNAL];
    int forced_word_bit[$];
    bit [11:0] forced_word_addr[$];

    // events and interrupt
    bit [8:0] events;

    // event log
    jf_ref_vector vector;
    jf_ref_vector queue[$];
    entry_t fifo[$];
    bit fifo_stamp_error[$];
    int unsigned fifo_serial[$];
    longint fifo_written_edge[$];
    int fifo_store_flip[$];
    longint fifo_store_flip_edge[$];
    int store_read_flip;
    bit store_read_bypass;
    bit [31:0] overflow_count;
    int unsigned overflow_pipe[3];
    bit overflow_added;
    bit first_valid;
    entry_t first_entry;

    // apb slave
    bit write_pending;
    bit write_ok;
    bit write_violation;
    bit [11:0] transfer_addr;
    bit [31:0] transfer_data;
    int read_stage;
    bit read_error;
    bit [31:0] read_value;

    // read selects of the register file and the word index they read, sampled on every edge
    bit [READ_SELECTS-1:0] read_selects;
    bit [8:0] select_index;
    bit [31:0] stray_rdata;

    function new(int num_faults, int num_pairs, int log_depth);
      fault_count = num_faults;
      pair_count = num_pairs;
      depth = log_depth;
      fault_words = (fault_count + 31) / 32;
      fault_mask = '0;
      for (int i = 0; i < fault_count; i++) fault_mask[i] = 1'b1;
      ack_mask = '0;
      for (int k = 0; k < pair_count + 2; k++) ack_mask[k] = 1'b1;
      async_reset();
    endfunction

    // flops in reset, called on every edge while rst_n is low and once when it falls
    function void async_reset();
      rst_a1 = 1'b0;
      rst_a2 = 1'b0;
      rst_b1 = 1'b0;
      rst_b2 = 1'b0;
      rst_differed = 1'b0;
      now = -1;
      edge_count = '1;
      occurrences_total = 0;
      entries_written = 0;
      overflow_total = 0;

      ctrl = '0;
      alarm_timeout = 24'h400;
      err_mode = 1'b0;
      err_period = 24'h10;
      err_min = '0;
      rst_timeout = 24'h400;
      rb_limit = 3'd3;
      rb_spares = 3'd0;
      rb_window = 24'h100;
      rb_timeout = 24'h400;
      lock = 1'b0;
      key_armed = 1'b0;
      for (int k = 0; k < NUM_PROFILES; k++) begin
        threshold[k]   = '0;
        leak_period[k] = '0;
        leak_count[k]  = '0;
      end
      tick = '0;
      event_enable = '0;
      inject = '0;
      for (int i = 0; i < MAX_FAULTS; i++) begin
        sev[i] = POLICY_RESET[1:0];
        pair[i] = POLICY_RESET[6:4];
        profile[i] = POLICY_RESET[9:8];
        filter_length[i] = POLICY_RESET[15:12];
        filter_count[i] = '0;
        bucket[i] = '0;
      end
      level_mode = fault_mask;
      enabled = fault_mask;

      sync1_a = '0;
      sync2_a = '0;
      sync1_b = '0;
      sync2_b = '0;
      sync_differed = '0;
      sync_last_a = '0;
      level = '0;
      gated = '0;
      occ = '0;
      status = '0;
      esc = '0;
      fatal_req = 1'b0;
      int_occ = 1'b0;
      rec_occ = '0;
      rec_level = '0;

      ack1_a = '0;
      ack2_a = '0;
      ack1_b = '0;
      ack2_b = '0;
      ack_differed = '0;
      ack_last_a = '0;
      ack_held_a = '0;
      ack_held_b = '0;
      ack_level = '0;
      ack_level_before = '0;
      split_ack_level();
      forces.delete();

      for (int c = 0; c < 2; c++) begin
        copies[c] = '0;
        copies[c].asserted = 1'b1;
        copies[c].phase = 1'b1;
        copies[c].rst_state = RST_IDLE;
      end
      seen = 1'b0;
      ack_previous = 1'b1;
      asserted_previous = 1'b1;
      mismatch = 1'b0;

      for (int p = 0; p < MAX_PAIRS; p++) pairs[p] = '0;
      rb_done_pulse = 1'b0;
      isolated_pulse = 1'b0;

      detect = '0;
      detect_before = '0;
      intfault = '0;
      ctrl_parity_flipped = 1'b0;
      for (int b = 0; b < NUM_INTERNAL; b++) forced_cycles[b] = 0;
      forced_word_bit.delete();
      forced_word_addr.delete();
      upset_write = 1'b0;
      upset_write_addr = '0;
      upset_write_data = '0;
      upset_violation = 1'b0;
      upset_unlock = 1'b0;
      upset_restart = '0;

      events = '0;
      irq = 1'b0;

      vector = null;
      queue.delete();
      fifo.delete();
      fifo_stamp_error.delete();
      fifo_serial.delete();
      fifo_written_edge.delete();
      fifo_store_flip.delete();
      fifo_store_flip_edge.delete();
      store_read_flip = -1;
      store_read_bypass = 1'b0;
      overflow_count = '0;
      for (int s = 0; s < 3; s++) overflow_pipe[s] = 0;
      overflow_added = 1'b0;
      first_valid = 1'b0;
      first_entry = '0;

      write_pending = 1'b0;
      write_ok = 1'b0;
      write_violation = 1'b0;
      transfer_addr = '0;
      transfer_data = '0;
      read_stage = 0;
      read_error = 1'b0;
      read_value = '0;
      read_selects = '0;
      select_index = '0;
      stray_rdata = '0;

      drive_outputs(1'b0, '0, 1'b0, 1'b0);
    endfunction

    // helpers
    static function bit [23:0] increment(bit [23:0] value);
      return (value == COUNT_MAX) ? value : value + 24'd1;
    endfunction

    // an internal fault in the first cycles would stamp an edge before 0, so it reads 0
    // timestamps are t - 3 modulo 2^64, so edges 0 to 2 stamp just below the wrap
    static function bit [63:0] stamp(longint edge_number);
      return 64'(edge_number);
    endfunction

    static function bit [1:0] raise(bit [1:0] severity, bit escalate);
      if (!escalate) return severity;
      if (severity == SEV_INTERRUPT) return SEV_RECOVERABLE;
      if (severity == SEV_RECOVERABLE) return SEV_FATAL;
      return severity;
    endfunction

    // code 7 is no state and counts as FAILED
    function bit pair_failed(int p);
      return pairs[p].state == PAIR_FAILED || pairs[p].state == 3'd7;
    endfunction

    function bit nospare();
      for (int p = 0; p < pair_count; p++) if (pair_failed(p)) return 1'b1;
      return 1'b0;
    endfunction

    function bit [2:0] global_state();
      bit failed = 1'b0;
      bit isolated = 1'b0;
      bit episode = 1'b0;
      for (int p = 0; p < pair_count; p++) begin
        if (pair_failed(p)) failed = 1'b1;
        if (pairs[p].isolate) isolated = 1'b1;
        if (pairs[p].state >= PAIR_RB_WAIT && pairs[p].state <= PAIR_OBSERVE) episode = 1'b1;
      end
      if (failed) return GLOBAL_SAFE_FAILURE;
      if (isolated && episode) return GLOBAL_DEGRADED_ROLLBACK;
      if (isolated) return GLOBAL_DEGRADED;
      if (episode) return GLOBAL_ROLLBACK;
      return GLOBAL_NORMAL;
    endfunction

    // register decode
    function bit in_array(bit [11:0] addr, bit [11:0] base, int count);
      return (int'(addr) >= int'(base)) && (int'(addr) < int'(base) + 4 * count);
    endfunction

    function bit is_mapped(bit [11:0] addr);
      if (addr[1:0] != 2'b00) return 1'b0;
      if (addr <= ADDR_FF_TS_HI) return 1'b1;
      if (in_array(addr, ADDR_STATUS0, fault_words)) return 1'b1;
      if (in_array(addr, ADDR_INJECT0, fault_words)) return 1'b1;
      if (in_array(addr, ADDR_LEVEL0, fault_words)) return 1'b1;
      return in_array(addr, ADDR_POLICY0, fault_count);
    endfunction

    function bit is_read_only(bit [11:0] addr);
      case (addr)
        ADDR_ID, ADDR_PARAMS, ADDR_STATE, ADDR_PAIR_STATE, ADDR_PAIR_ATTEMPT, ADDR_LOG_STATUS,
            ADDR_LOG_HEAD, ADDR_LOG_HEAD_TS_LO, ADDR_LOG_HEAD_TS_HI, ADDR_FF_TS_LO, ADDR_FF_TS_HI:
        return 1'b1;
        default: return in_array(addr, ADDR_LEVEL0, fault_words);
      endcase
    endfunction

    function bit is_lock_covered(bit [11:0] addr);
      case (addr)
        ADDR_CTRL, ADDR_ALARM_TIMEOUT, ADDR_ERR_CFG, ADDR_ERR_PERIOD, ADDR_ERR_MIN, ADDR_RST_TIMEOUT,
            ADDR_RB_CFG, ADDR_RB_WINDOW, ADDR_RB_TIMEOUT, ADDR_TEST, ADDR_EVENT_EN:
        return 1'b1;
        default: begin
          if (in_array(addr, ADDR_ESC_PROF0, NUM_PROFILES)) return 1'b1;
          if (in_array(addr, ADDR_INJECT0, fault_words)) return 1'b1;
          return in_array(addr, ADDR_POLICY0, fault_count);
        end
      endcase
    endfunction

    function bit field_out_of_range(bit [11:0] addr, bit [23:0] data);
      case (addr)
        ADDR_ALARM_TIMEOUT, ADDR_RST_TIMEOUT, ADDR_RB_TIMEOUT: return data[23:0] == 24'd0;
        ADDR_ERR_PERIOD: return data[23:0] == 24'd0 || data[0];
        ADDR_RB_CFG: return data[2:0] == 3'd0 || int'(data[6:4]) > pair_count - 1;
        ADDR_RB_WINDOW: return data[23:0] < MIN_RB_WINDOW;
        default: begin
          if (in_array(addr, ADDR_POLICY0, fault_count)) return int'(data[6:4]) >= pair_count;
          return 1'b0;
        end
      endcase
    endfunction

    // error response from the inputs at S and the state at [S-1]
    function void check_write(bit [11:0] addr, bit [23:0] data, bit [3:0] strb, bit privileged,
                              output bit ok, output bit violation);
      bit mapped = is_mapped(addr);
      bit covered = mapped && is_lock_covered(addr);
      bit released_pin = (addr == ADDR_ERR_CFG || addr == ADDR_ERR_PERIOD) && !copies[0].asserted;
      violation = covered && lock;
      ok = mapped && !is_read_only(addr) && strb == 4'hF && privileged &&
          !field_out_of_range(addr, data) && !violation && !released_pin;
    endfunction

    function bit [31:0] entry_word(bit valid, bit [9:0] index, bit [1:0] severity, bit escalated);
      bit [31:0] word = '0;
      if (!valid) return word;
      word[9:0] = index;
      word[17:16] = severity;
      word[20] = escalated;
      word[31] = 1'b1;
      return word;
    endfunction

    // register value in the current cycle, no side effect
    function bit [31:0] peek(bit [11:0] addr);
      bit [31:0] word = '0;
      int k;
      if (!is_mapped(addr)) return word;
      case (addr)
        ADDR_ID: word = ID_VALUE;
        ADDR_PARAMS: begin
          word[9:0]   = 10'(fault_count);
          word[19:16] = 4'(pair_count);
          word[30:24] = 7'(depth);
        end
        ADDR_CTRL: word[1:0] = ctrl;
        ADDR_ALARM_TIMEOUT: word[23:0] = alarm_timeout;
        ADDR_ERR_CFG: word[0] = err_mode;
        ADDR_ERR_PERIOD: word[23:0] = err_period;
        ADDR_ERR_MIN: word[23:0] = err_min;
        ADDR_RST_TIMEOUT: word[23:0] = rst_timeout;
        ADDR_RB_CFG: begin
          word[2:0] = rb_limit;
          word[6:4] = rb_spares;
        end
        ADDR_RB_WINDOW: word[23:0] = rb_window;
        ADDR_RB_TIMEOUT: word[23:0] = rb_timeout;
        ADDR_LOCK: word[0] = lock;
        ADDR_EVENTS: word[8:0] = events;
        ADDR_EVENT_EN: word[8:0] = event_enable;
        ADDR_INTFAULT: word[NUM_INTERNAL-1:0] = intfault;
        ADDR_STATE: begin
          word[0] = copies[0].fatal;
          word[1] = copies[0].asserted;
          word[2] = copies[0].pin & copies[1].pin;
          word[3] = copies[0].release_pending;
          word[4] = seen;
          word[5] = copies[0].armed;
          word[6] = copies[0].pending;
          word[10:8] = copies[0].rst_state;
          word[14:12] = global_state();
          word[23:16] = isolate_vector();
        end
        ADDR_PAIR_STATE: for (int p = 0; p < pair_count; p++) word[4*p+:3] = pairs[p].state;
        ADDR_PAIR_ATTEMPT: for (int p = 0; p < pair_count; p++) word[4*p+:3] = pairs[p].attempt;
        ADDR_LOG_STATUS: word[6:0] = 7'(log_total());
        ADDR_LOG_OVERFLOW: word = overflow_count;
        ADDR_LOG_HEAD:
        if (fifo.size() > 0) word = entry_word(1'b1, fifo[0].index, fifo[0].sev, fifo[0].esc);
        ADDR_LOG_HEAD_TS_LO: if (fifo.size() > 0) word = fifo[0].ts[31:0];
        ADDR_LOG_HEAD_TS_HI: if (fifo.size() > 0) word = fifo[0].ts[63:32];
        ADDR_FF_INFO:
        word = entry_word(first_valid, first_entry.index, first_entry.sev, first_entry.esc);
        ADDR_FF_TS_LO: if (first_valid) word = first_entry.ts[31:0];
        ADDR_FF_TS_HI: if (first_valid) word = first_entry.ts[63:32];
        default: begin
          if (in_array(addr, ADDR_ESC_PROF0, NUM_PROFILES)) begin
            k = (int'(addr) - int'(ADDR_ESC_PROF0)) / 4;
            word[3:0] = threshold[k];
            word[31:8] = leak_period[k];
          end else if (in_array(addr, ADDR_STATUS0, fault_words)) begin
            k = (int'(addr) - int'(ADDR_STATUS0)) / 4;
            word = status[32*k+:32];
          end else if (in_array(addr, ADDR_INJECT0, fault_words)) begin
            k = (int'(addr) - int'(ADDR_INJECT0)) / 4;
            word = inject[32*k+:32];
          end else if (in_array(addr, ADDR_LEVEL0, fault_words)) begin
            k = (int'(addr) - int'(ADDR_LEVEL0)) / 4;
            word = level[32*k+:32];
          end else if (in_array(addr, ADDR_POLICY0, fault_count)) begin
            k = (int'(addr) - int'(ADDR_POLICY0)) / 4;
            word[1:0] = sev[k];
            word[6:4] = pair[k];
            word[9:8] = profile[k];
            word[15:12] = filter_length[k];
            word[16] = level_mode[k];
          end
        end
      endcase
      return word;
    endfunction

    function bit [7:0] isolate_vector();
      bit [7:0] vector_bits = '0;
      for (int p = 0; p < pair_count; p++) vector_bits[p] = pairs[p].isolate;
      return vector_bits;
    endfunction

    // register contents from an accepted write completing at this edge
    function void apply_write(bit [11:0] addr, bit [31:0] data);
      int k;
      case (addr)
        ADDR_CTRL: begin
          ctrl = data[1:0];
          ctrl_parity_flipped = 1'b0;
        end
        ADDR_ALARM_TIMEOUT: alarm_timeout = data[23:0];
        ADDR_ERR_CFG: err_mode = data[0];
        ADDR_ERR_PERIOD: err_period = data[23:0];
        ADDR_ERR_MIN: err_min = data[23:0];
        ADDR_RST_TIMEOUT: rst_timeout = data[23:0];
        ADDR_RB_CFG: begin
          rb_limit  = data[2:0];
          rb_spares = data[6:4];
        end
        ADDR_RB_WINDOW: rb_window = data[23:0];
        ADDR_RB_TIMEOUT: rb_timeout = data[23:0];
        // a second flip repairs the parity
        ADDR_TEST: if (data[1]) ctrl_parity_flipped = !ctrl_parity_flipped;
        ADDR_LOCK: lock = 1'b1;
        ADDR_EVENT_EN: event_enable = data[8:0];
        default: begin
          if (in_array(addr, ADDR_ESC_PROF0, NUM_PROFILES)) begin
            k = (int'(addr) - int'(ADDR_ESC_PROF0)) / 4;
            threshold[k] = data[3:0];
            leak_period[k] = data[31:8];
          end else if (in_array(addr, ADDR_INJECT0, fault_words)) begin
            k = (int'(addr) - int'(ADDR_INJECT0)) / 4;
            inject[32*k+:32] = data;
            inject &= fault_mask;
          end else if (in_array(addr, ADDR_POLICY0, fault_count)) begin
            k = (int'(addr) - int'(ADDR_POLICY0)) / 4;
            sev[k] = data[1:0];
            pair[k] = data[6:4];
            profile[k] = data[9:8];
            filter_length[k] = data[15:12];
            level_mode[k] = data[16];
            enabled[k] = data[1:0] != SEV_IGNORE;
          end
        end
      endcase

      // a rewrite recomputes the parity of a forced word
      for (int w = forced_word_addr.size() - 1; w >= 0; w--) begin
        if (forced_word_addr[w] == addr) begin
          forced_word_addr.delete(w);
          forced_word_bit.delete(w);
        end
      end
    endfunction

    // one copy of the reaction and error-out controllers at one edge
    function copy_t update_copy(copy_t current, bit spare_out, bit internal, bit ack,
                                bit release_cmd);
      copy_t next = current;
      bit start;
      bit release_now;
      bit expire = current.armed && current.alarm_count >= alarm_timeout;
      bit fatal_set = fatal_req || expire || spare_out || internal;
      bit [23:0] half = {1'b0, err_period[23:1]};

      release_now = current.asserted && current.release_pending && current.min_count >= err_min &&
          seen && !fatal_set;
      next.fatal = fatal_set || (current.fatal && !release_now);

      // alarm
      if (!ctrl[0] || expire) begin
        next.armed = 1'b0;
        next.pending = 1'b0;
        next.alarm_count = '0;
      end else if (current.armed && ack) begin
        if (current.pending || int_occ) begin
          next.alarm_count = 24'd1;
          next.pending = 1'b0;
        end else begin
          next.armed = 1'b0;
          next.alarm_count = '0;
        end
      end else if (current.armed && int_occ) begin
        next.pending = 1'b1;
        next.alarm_count = increment(current.alarm_count);
      end else if (current.armed) begin
        next.alarm_count = increment(current.alarm_count);
      end else if (int_occ) begin
        next.armed = 1'b1;
        next.alarm_count = 24'd1;
      end

      // reset request handshake
      next.rst_done = 1'b0;
      next.rst_timeout = 1'b0;
      case (current.rst_state)
        RST_IDLE:
        if (current.fatal) begin
          if (ctrl[1]) begin
            next.rst_count = 24'd1;
            if (!rst_ack_s) begin
              next.rst_state = RST_REQ;
              next.rst_req   = 1'b1;
            end else begin
              next.rst_state = RST_WAIT_LOW;
            end
          end else begin
            next.rst_state = RST_DONE;
          end
        end
        RST_WAIT_LOW, RST_REQ, RST_DROP:
        if (current.rst_state == RST_DROP && !rst_ack_s) begin
          next.rst_state = RST_DONE;
          next.rst_done  = 1'b1;
        end else if (current.rst_count >= rst_timeout) begin
          next.rst_req = 1'b0;
          next.rst_state = RST_DONE;
          next.rst_timeout = 1'b1;
        end else begin
          if (current.rst_state == RST_WAIT_LOW && !rst_ack_s) begin
            next.rst_state = RST_REQ;
            next.rst_req   = 1'b1;
          end else if (current.rst_state == RST_REQ && rst_ack_s) begin
            next.rst_state = RST_DROP;
            next.rst_req   = 1'b0;
          end
          next.rst_count = increment(current.rst_count);
        end
        RST_DONE: if (!current.fatal) next.rst_state = RST_IDLE;
        default:  ;
      endcase
      if (next.rst_state != RST_REQ) next.rst_req = 1'b0;

      // error-out
      next.asserted = (current.asserted || current.fatal) && !release_now;
      start = next.asserted && !current.asserted;
      next.min_count = start ? 24'd1 : increment(current.min_count);
      next.release_pending = !release_now && !fatal_set &&
          (current.release_pending || (release_cmd && current.asserted));
      next.pin = !current.asserted && (!err_mode || current.phase);
      if (release_now || current.asserted) begin
        next.toggle_count = '0;
        next.phase = 1'b1;
      end else if (current.toggle_count >= half - 24'd1) begin
        next.toggle_count = '0;
        next.phase = !current.phase;
      end else begin
        next.toggle_count = current.toggle_count + 24'd1;
      end
      return next;
    endfunction

    // Both copies load this instead of updating, so the reset handshake keeps the first
    // copy's state for one edge and its done and timeout pulses stay low.
    function copy_t reload_copy(bit [2:0] state, bit [23:0] count, bit request);
      copy_t next = '0;
      next.rst_state = state;
      next.rst_count = count;
      next.rst_req = request;
      next.fatal = 1'b1;
      next.asserted = 1'b1;
      next.min_count = 24'd1;
      next.phase = 1'b1;
      return next;
    endfunction

    // one flop of one copy flipped between two edges, so the comparator sees it at the next edge
    function void upset_copy(int copy, core_flop_e flop, int index);
      copy_t flipped = copies[copy];
      case (flop)
        FLOP_FATAL: flipped.fatal = !flipped.fatal;
        FLOP_ARMED: flipped.armed = !flipped.armed;
        FLOP_PENDING: flipped.pending = !flipped.pending;
        FLOP_ALARM_COUNT: flipped.alarm_count[index] = !flipped.alarm_count[index];
        FLOP_RST_STATE: flipped.rst_state[index] = !flipped.rst_state[index];
        FLOP_RST_REQ: flipped.rst_req = !flipped.rst_req;
        FLOP_RST_COUNT: flipped.rst_count[index] = !flipped.rst_count[index];
        FLOP_RST_DONE: flipped.rst_done = !flipped.rst_done;
        FLOP_RST_TIMEOUT: flipped.rst_timeout = !flipped.rst_timeout;
        FLOP_ASSERTED: flipped.asserted = !flipped.asserted;
        FLOP_RELEASE_PENDING: flipped.release_pending = !flipped.release_pending;
        FLOP_MIN_COUNT: flipped.min_count[index] = !flipped.min_count[index];
        FLOP_TOGGLE_COUNT: flipped.toggle_count[index] = !flipped.toggle_count[index];
        FLOP_PHASE: flipped.phase = !flipped.phase;
        FLOP_PIN: flipped.pin = !flipped.pin;
        default: ;
      endcase
      copies[copy] = flipped;

      // both outputs come straight from flops of the copies
      err_out_n = copies[0].pin & copies[1].pin;
      rst_req = copies[0].rst_req;
    endfunction

    // levels seen by the units
    function void split_ack_level();
      rb_ack_s = '0;
      for (int p = 0; p < pair_count; p++) rb_ack_s[p] = ack_level[p];
      rst_ack_s = ack_level[pair_count];
      err_ack_s = ack_level[pair_count+1];
    endfunction

    // the level moves only in a cycle in which both held copies agree
    function void settle_ack_level();
      bit [MAX_ACKS-1:0] agree = ~(ack_held_a ^ ack_held_b);
      ack_level = ((agree & ack_held_a) | (~agree & ack_level_before)) & ack_mask;
      split_ack_level();
    endfunction

    function void set_sync_flop(sync_flop_e flop, int index, bit value);
      case (flop)
        SYNC_LINE_A1: sync1_a[index] = value;
        SYNC_LINE_A2: sync2_a[index] = value;
        SYNC_LINE_B1: sync1_b[index] = value;
        SYNC_LINE_B2: sync2_b[index] = value;
        SYNC_ACK_A1: ack1_a[index] = value;
        SYNC_ACK_A2: ack2_a[index] = value;
        SYNC_ACK_B1: ack1_b[index] = value;
        SYNC_ACK_B2: ack2_b[index] = value;
        SYNC_ACK_HELD_A: ack_held_a[index] = value;
        SYNC_ACK_HELD_B: ack_held_b[index] = value;
        SYNC_RST_A1: rst_a1 = value;
        SYNC_RST_A2: rst_a2 = value;
        SYNC_RST_B1: rst_b1 = value;
        SYNC_RST_B2: rst_b2 = value;
        SYNC_LINE_LAST_A: sync_last_a[index] = value;
        SYNC_ACK_LAST_A: ack_last_a[index] = value;
        default: ;
      endcase
    endfunction

    // Called between the edges of cycle a, the flop reads value in cycles a to a + cycles - 1
    // and follows its own equation again from the edge after.
    function void force_sync(sync_flop_e flop, int index, bit value, int unsigned cycles);
      sync_force_t hold;
      if (cycles == 0) return;
      set_sync_flop(flop, index, value);
      if (flop == SYNC_ACK_HELD_A || flop == SYNC_ACK_HELD_B) settle_ack_level();
      if (cycles > 1) begin
        hold.flop = flop;
        hold.index = index;
        hold.value = value;
        hold.cycles = cycles - 1;
        forces.push_back(hold);
      end
    endfunction

    // both reset chains shift in a 1 on every edge with rst_n high
    function void step_reset_chains();
      rst_differed = rst_a2 ^ rst_b2;
      rst_a2 = rst_a1;
      rst_b2 = rst_b1;
      rst_a1 = 1'b1;
      rst_b1 = 1'b1;
      apply_forces();
    endfunction

    // forced flops overrule what they loaded on this edge
    function void apply_forces();
      for (int f = forces.size() - 1; f >= 0; f--) begin
        set_sync_flop(forces[f].flop, forces[f].index, forces[f].value);
        forces[f].cycles--;
        if (forces[f].cycles == 0) forces.delete(f);
      end
    endfunction

    // start of a rollback attempt
    function void start_rollback(ref pair_t next, input bit ack);
      next.recur = 1'b0;
      next.handshake_count = 24'd1;
      if (!ack) begin
        next.state = PAIR_RB_REQ;
        next.req   = 1'b1;
      end else begin
        next.state = PAIR_RB_WAIT;
        next.req   = 1'b0;
      end
    endfunction

    // every pair sequencer at one edge, lower index first for the spares
    function void update_pairs();
      pair_t next;
      int isolated_before = 0;
      int isolated_now = 0;
      bit fail;
      bit permanent;
      bit done_any = 1'b0;
      bit isolated_any = 1'b0;

      for (int p = 0; p < pair_count; p++) if (pairs[p].isolate) isolated_before++;

      for (int p = 0; p < pair_count; p++) begin
        next = pairs[p];
        fail = 1'b0;
        permanent = 1'b0;
        case (pairs[p].state)
          PAIR_ACTIVE:
          if (rec_occ[p]) begin
            next.attempt = 3'd1;
            start_rollback(next, rb_ack_s[p]);
          end
          PAIR_RB_WAIT, PAIR_RB_REQ, PAIR_RB_DROP:
          if (pairs[p].state == PAIR_RB_DROP && !rb_ack_s[p]) begin
            if (pairs[p].recur || rec_occ[p]) begin
              fail = 1'b1;
            end else begin
              next.state = PAIR_OBSERVE;
              next.window_count = 24'd1;
            end
          end else if (pairs[p].handshake_count >= rb_timeout) begin
            permanent = 1'b1;
            next.req  = 1'b0;
          end else begin
            if (pairs[p].state == PAIR_RB_WAIT && !rb_ack_s[p]) begin
              next.state = PAIR_RB_REQ;
              next.req   = 1'b1;
            end else if (pairs[p].state == PAIR_RB_REQ && rb_ack_s[p]) begin
              next.state = PAIR_RB_DROP;
              next.req   = 1'b0;
            end
            next.recur = pairs[p].recur || rec_occ[p];
            next.handshake_count = increment(pairs[p].handshake_count);
          end
          PAIR_OBSERVE:
          if (rec_occ[p]) begin
            fail = 1'b1;
          end else if (pairs[p].window_count >= rb_window) begin
            if (rec_level[p]) begin
              fail = 1'b1;
            end else begin
              next.state = PAIR_ACTIVE;
              next.attempt = '0;
              done_any = 1'b1;
            end
          end else begin
            next.window_count = increment(pairs[p].window_count);
          end
          default: ;
        endcase

        if (fail) begin
          if (pairs[p].attempt < rb_limit) begin
            next.attempt = pairs[p].attempt + 3'd1;
            start_rollback(next, rb_ack_s[p]);
          end else begin
            permanent = 1'b1;
          end
        end

        // attempt reads 0 outside an episode, isolated and failed pairs included
        if (permanent) begin
          next.req = 1'b0;
          next.attempt = '0;
          if (isolated_before + isolated_now < int'(rb_spares)) begin
            next.state = PAIR_ISOLATED;
            isolated_now++;
            isolated_any = 1'b1;
          end else begin
            next.state = PAIR_FAILED;
          end
        end

        // code 7 ignores its requests and fails
        if (pairs[p].state == 3'd7) next.state = PAIR_FAILED;

        // fields the new state does not use, and the output flops
        if (next.state < PAIR_RB_WAIT || next.state > PAIR_RB_DROP) begin
          next.recur = 1'b0;
          next.handshake_count = '0;
        end
        if (next.state != PAIR_OBSERVE) next.window_count = '0;
        if (next.state == PAIR_ACTIVE || next.state == PAIR_ISOLATED || next.state == PAIR_FAILED)
          next.attempt = '0;
        next.req = next.state == PAIR_RB_REQ;
        next.isolate = next.state == PAIR_ISOLATED ||
            (next.state == PAIR_FAILED && pairs[p].isolate);
        pairs[p] = next;
      end

      rb_done_pulse  = done_any;
      isolated_pulse = isolated_any;
    endfunction

    // prdata and pslverr are driven 0 outside a response cycle
    function void drive_outputs(bit ready, bit [31:0] rdata, bit error, bit response);
      pready = ready;
      prdata = rdata;
      pslverr = error;
      read_response = response;
      err_out_n = copies[0].pin & copies[1].pin;
      rst_req = copies[0].rst_req;
      for (int p = 0; p < MAX_PAIRS; p++) begin
        rb_req[p] = (p < pair_count) && pairs[p].req;
        pair_isolate[p] = (p < pair_count) && pairs[p].isolate;
      end
    endfunction

    // add an internal-fault rising edge to the vector of this cycle
    function void log_internal(int bit_index);
      if (vector == null) vector = new(stamp(now - 3));
      vector.add(fault_count + bit_index, {1'b0, SEV_FATAL});
      occurrences_total++;
    endfunction

    // detector bit_index set at the last edge, live for live_cycles cycles.
    // Bit 0 is the mm flop itself, so it always brings the reload as well.
    function void internal_detect(int bit_index, int unsigned live_cycles = 1);
      if (bit_index < 0 || bit_index >= NUM_INTERNAL || now < 0) return;
      if (bit_index == INT_MISMATCH) begin
        mismatch_detect();
        return;
      end
      if (!detect[bit_index] && !detect_before[bit_index]) log_internal(bit_index);
      detect[bit_index] = 1'b1;
      if (live_cycles > 1 && forced_cycles[bit_index] < live_cycles - 1)
        forced_cycles[bit_index] = live_cycles - 1;
    endfunction

    // detector bit_index set at the last edge and live until the word at addr is rewritten
    function void internal_detect_word(int bit_index, bit [11:0] addr);
      internal_detect(bit_index);
      if (bit_index == INT_MISMATCH || bit_index >= NUM_INTERNAL || now < 0) return;
      forced_word_bit.push_back(bit_index);
      forced_word_addr.push_back(addr);
    endfunction

    // upsets forced in the current cycle, so the detector is set at the next edge
    function void internal_detect_next(int bit_index, int unsigned live_cycles = 1);
      if (bit_index <= INT_MISMATCH || bit_index >= NUM_INTERNAL) return;
      if (forced_cycles[bit_index] < live_cycles) forced_cycles[bit_index] = live_cycles;
    endfunction

    function void internal_detect_word_next(int bit_index, bit [11:0] addr);
      if (bit_index <= INT_MISMATCH || bit_index >= NUM_INTERNAL) return;
      forced_word_bit.push_back(bit_index);
      forced_word_addr.push_back(addr);
    endfunction

    // the stored value changes as well, and reads back flipped until rewritten
    function void upset_word(bit [11:0] addr, int bit_index);
      bit [31:0] word = peek(addr);
      word[bit_index] = !word[bit_index];
      apply_write(addr, word);
      internal_detect_word_next(INT_CFG_PARITY, addr);
    endfunction

    // a code flop set in the current cycle joins this cycle's occurrence vector
    function void upset_code(int unsigned fault_index, bit [2:0] fault_code);
      if (vector == null) vector = new(stamp(now - 3));
      vector.add(fault_index, fault_code);
      occurrences_total++;
    endfunction

    // a corrupted FIFO head entry is read until software pops it, an empty head reloads
    function void internal_detect_head_next(int bit_index);
      if (bit_index <= INT_MISMATCH || bit_index >= NUM_INTERNAL) return;
      if (fifo.size() == 0) internal_detect_next(bit_index);
      else fifo_stamp_error[0] = 1'b1;
    endfunction

    // bit of a 78-bit log entry word: index, severity, escalated, timestamp, parity
    static function entry_t flip_entry(entry_t entry, int bit_index);
      entry_t flipped = entry;
      if (bit_index < 10) flipped.index[bit_index] = !entry.index[bit_index];
      else if (bit_index < 12) flipped.sev[bit_index-10] = !entry.sev[bit_index-10];
      else if (bit_index == 12) flipped.esc = !entry.esc;
      else if (bit_index < 77) flipped.ts[bit_index-13] = !entry.ts[bit_index-13];
      return flipped;
    endfunction

    function void fifo_push(entry_t entry, bit error);
      fifo.push_back(entry);
      fifo_stamp_error.push_back(error);
      fifo_serial.push_back(entries_written);
      fifo_written_edge.push_back(now);
      fifo_store_flip.push_back(-1);
      fifo_store_flip_edge.push_back(0);
      entries_written++;
    endfunction

    function void fifo_pop_front();
      void'(fifo.pop_front());
      void'(fifo_stamp_error.pop_front());
      void'(fifo_serial.pop_front());
      void'(fifo_written_edge.pop_front());
      void'(fifo_store_flip.pop_front());
      void'(fifo_store_flip_edge.pop_front());
    endfunction

    function void fifo_pop_back();
      void'(fifo.pop_back());
      void'(fifo_stamp_error.pop_back());
      void'(fifo_serial.pop_back());
      void'(fifo_written_edge.pop_back());
      void'(fifo_store_flip.pop_back());
      void'(fifo_store_flip_edge.pop_back());
    endfunction

    function int log_total();
      return fifo.size();
    endfunction

    // Places 0 and 1 are registers, read until the entry leaves them. With fewer entries the
    // register reloads on the next edge, so the report lasts one cycle and changes nothing.
    function void upset_log_place(int place, int bit_index);
      if (place >= fifo.size()) begin
        internal_detect_next(INT_LOG_PARITY);
        return;
      end
      fifo[place] = flip_entry(fifo[place], bit_index);
      fifo_stamp_error[place] = 1'b1;
    endfunction

    // A store word is read only when its entry moves from place 2 to place 1, one cycle ahead
    // through the read register, so a flip there is seen from a pop two edges later.
    function void upset_store_word(int word, int bit_index);
      for (int k = 2; k < fifo.size(); k++) begin
        if (fifo_serial[k] % depth == word) begin
          fifo_store_flip[k] = bit_index;
          fifo_store_flip_edge[k] = now;
        end
      end
    endfunction

    // read register or bypass word, seen only by a pop on the next edge
    function void upset_store_read(int bit_index, bit bypass);
      store_read_flip = bit_index;
      store_read_bypass = bypass;
    endfunction


    // a sum stage holding 0 gains 2^bit, added after the stages still ahead of it
    function bit upset_overflow_stage(int stage, int bit_index);
      internal_detect_next(INT_LOG_PARITY);
      if (overflow_pipe[stage] != 0) return 1'b0;
      overflow_pipe[stage] = 1 << bit_index;
      return 1'b1;
    endfunction

    // a command flop acts as a write completing at the next edge
    function void upset_command(bit [11:0] addr, bit [31:0] data);
      upset_write = 1'b1;
      upset_write_addr = addr;
      upset_write_data = data;
      internal_detect_next(INT_CFG_PARITY);
    endfunction

    // an upset in the setup cycle of a read is part of the value it returns
    function void refresh_read();
      if (read_stage == 1) read_value = selected_word();
    endfunction

    // the select that a read of addr sets, none for an unmapped address
    function int read_select_of(bit [11:0] addr);
      if (!is_mapped(addr)) return -1;
      if (addr < ADDR_STATUS0) return READ_MISC;
      if (in_array(addr, ADDR_STATUS0, 16)) return READ_STATUS;
      if (in_array(addr, ADDR_INJECT0, 16)) return READ_INJECT;
      if (in_array(addr, ADDR_LEVEL0, 16)) return READ_LEVEL;
      return READ_POLICY;
    endfunction

    function bit [31:0] select_word(int select, bit [8:0] index);
      case (select)
        READ_MISC: return peek({4'd0, index[5:0], 2'b00});
        READ_STATUS: return peek(ADDR_STATUS0 + {6'd0, index[3:0], 2'b00});
        READ_INJECT: return peek(ADDR_INJECT0 + {6'd0, index[3:0], 2'b00});
        READ_LEVEL: return peek(ADDR_LEVEL0 + {6'd0, index[3:0], 2'b00});
        default: return peek(ADDR_POLICY0 + {1'b0, index, 2'b00});
      endcase
    endfunction

    // prdata of the next cycle is the OR of every select set in this one
    function bit [31:0] selected_word();
      bit [31:0] word = '0;
      for (int s = 0; s < READ_SELECTS; s++) if (read_selects[s]) word |= select_word(s, select_index);
      return word;
    endfunction

    // A select inverted between two edges. Inside the setup cycle of a read it changes the
    // response, and outside it prdata carries the selected word for one cycle.
    function void upset_read_select(int select);
      read_selects[select] = !read_selects[select];
      if (read_stage != 1) stray_rdata = selected_word();
      internal_detect_next(INT_CFG_PARITY);
    endfunction

    // word index inverted in the setup cycle of a POLICY or INJECT write, or of a read
    function void upset_select_index(int bit_index);
      select_index[bit_index] = !select_index[bit_index];
      if (write_pending && write_ok &&
          (in_array(transfer_addr, ADDR_POLICY0, fault_count) ||
           in_array(transfer_addr, ADDR_INJECT0, fault_words)))
        transfer_addr[bit_index+2] = !transfer_addr[bit_index+2];
      internal_detect_next(INT_CFG_PARITY);
    endfunction

    // the read error flag counts only in the setup cycle of a read
    function void upset_read_error();
      if (read_stage == 1) read_error = !read_error;
      internal_detect_next(INT_CFG_PARITY);
    endfunction

    // write data changed in the setup cycle of an accepted write is stored as it is
    function void upset_transfer_data(int bit_index);
      if (write_pending) transfer_data[bit_index] = !transfer_data[bit_index];
      internal_detect_next(INT_CFG_PARITY);
    endfunction

    // the request and isolate flops drive their outputs straight away
    function void refresh_pair_outputs();
      for (int p = 0; p < pair_count; p++) begin
        rb_req[p] = pairs[p].req;
        pair_isolate[p] = pairs[p].isolate;
      end
    endfunction

    // A queued entry keeps its parity error until it leaves the queue. An empty slot is
    // cleared on the next edge, so its upset is reported for one cycle only.
    function void upset_queue_entry(int slot, bit stamp, int ts_bit = -1);
      if (slot < 0 || slot >= queue.size()) begin
        internal_detect_next(INT_LOG_PARITY);
        return;
      end
      if (stamp) queue[slot].stamp_error = 1'b1;
      else queue[slot].held_error = 1'b1;
      if (ts_bit >= 0) queue[slot].ts[ts_bit] = !queue[slot].ts[ts_bit];
    endfunction

    // mm set at the last edge: the detector rules and the reload on the next edge
    function void mismatch_detect();
      if (now < 0 || mismatch) return;
      if (!detect_before[INT_MISMATCH]) log_internal(INT_MISMATCH);
      mismatch = 1'b1;
      detect[INT_MISMATCH] = 1'b1;
    endfunction

    // occurrences seen but neither written nor counted yet, for the conservation check
    function int unsigned pending_occurrences();
      int unsigned total = 0;
      foreach (queue[q]) total += queue[q].size();
      if (vector != null) total += vector.size();
      return total;
    endfunction

    // log contents, oldest first
    function int log_count();
      return fifo.size();
    endfunction

    function entry_t log_entry(int position);
      return fifo[position];
    endfunction

    // state in the current cycle
    function bit internal_reset();
      return !(rst_a2 || rst_b2);
    endfunction

    function bit fatal_state();
      return copies[0].fatal;
    endfunction

    function bit asserted_state();
      return copies[0].asserted;
    endfunction

    function bit [2:0] pair_state(bit [2:0] index);
      return pairs[index].state;
    endfunction

    function bit status_bit(bit [8:0] index);
      return status[index];
    endfunction

    function bit level_bit(bit [8:0] index);
      return level[index];
    endfunction

    // one rising edge of clk, pprot[2:1] has no effect on the block
    /* verilator lint_off UNUSEDSIGNAL */
    function void step(bit rst_n, bit [511:0] fault, bit psel, bit penable, bit pwrite,
                       bit [11:0] paddr, bit [31:0] pwdata, bit [3:0] pstrb, bit [2:0] pprot,
                       bit [7:0] rb_ack, bit rst_ack, bit err_ack);
      /* verilator lint_on UNUSEDSIGNAL */
      bit busy = 1'b0;
      bit busy_write = 1'b0;
      bit written = 1'b0;
      bit violation_now = 1'b0;
      bit [11:0] waddr = '0;
      bit [31:0] wdata = '0;
      bit ack_cmd;
      bit release_cmd;
      bit pop_cmd;
      bit first_clear;
      bit overflow_clear;
      bit test_mismatch;
      bit [8:0] event_clear = '0;
      bit [NUM_INTERNAL-1:0] intfault_clear = '0;
      bit [MAX_FAULTS-1:0] status_clear = '0;
      bit [NUM_PROFILES-1:0] profile_written = '0;
      bit next_ready = 1'b0;
      bit next_error = 1'b0;
      bit next_response = 1'b0;
      bit [31:0] next_rdata = '0;
      bit start_read = 1'b0;
      bit pin_setting_write = 1'b0;
      bit extra_write;
      bit [11:0] extra_addr;
      bit [31:0] extra_data;

      bit [MAX_FAULTS-1:0] level_next;
      bit [MAX_FAULTS-1:0] line_differ;
      bit [MAX_FAULTS-1:0] line_swap;
      bit [MAX_FAULTS-1:0] line_again;
      bit line_sample;
      bit [MAX_ACKS-1:0] ack_port;
      bit [MAX_ACKS-1:0] ack_differ;
      bit [MAX_ACKS-1:0] ack_swap;
      bit [MAX_ACKS-1:0] ack_again;
      bit [MAX_FAULTS-1:0] valid_occ;
      bit [MAX_FAULTS-1:0] held;
      bit fatal_req_next;
      bit int_occ_next;
      bit [MAX_PAIRS-1:0] rec_occ_next;
      bit [MAX_PAIRS-1:0] rec_level_next;
      jf_ref_vector vector_next;
      bit [3:0] profile_threshold;
      bit esc_now;
      bit escalate;
      bit [1:0] effective;
      bit profile_tick;

      copy_t copies_next[2];
      bit asserted_any;
      bit spare_out;
      bit internal;
      bit mismatch_next;
      bit [NUM_INTERNAL-1:0] detect_next;
      bit cfg_bad;

      int fifo_before;
      int queue_before;
      int unsigned counted = 0;
      int unsigned added;
      bit [32:0] overflow_sum;
      bit [8:0] event_set;
      bit irq_next;
      bit rb_done_before;
      bit isolated_before;
      entry_t entry;

      if (!rst_n) begin
        async_reset();
        return;
      end

      // both reset chains hold the block until edge 0, and the first to release frees it
      if (!(rst_a2 || rst_b2)) begin
        step_reset_chains();
        return;
      end
      now++;
      edge_count = 64'(now);

      // apb completion, response and new setup
      if (write_pending) begin
        busy = 1'b1;
        busy_write = 1'b1;
        write_pending = 1'b0;
        if (!psel || !penable) apb_protocol_errors++;
        violation_now = write_violation;
        if (write_ok) begin
          written = 1'b1;
          waddr   = transfer_addr;
          wdata   = transfer_data;
        end
      end
      if (read_stage == 2) begin
        busy = 1'b1;
        read_stage = 0;
        if (!psel || !penable) apb_protocol_errors++;
      end else if (read_stage == 1) begin
        busy = 1'b1;
        read_stage = 2;
        if (!psel || !penable) apb_protocol_errors++;
        next_ready = 1'b1;
        next_rdata = read_value;
        next_error = read_error;
        next_response = 1'b1;
      end else begin
        next_rdata = stray_rdata;
      end
      stray_rdata = '0;
      read_selects = '0;
      select_index = paddr[10:2];
      if (!busy && psel) begin
        if (penable) apb_protocol_errors++;
        transfer_addr = paddr;
        transfer_data = pwdata;
        if (pwrite) begin
          check_write(paddr, pwdata[23:0], pstrb, pprot[0], write_ok, write_violation);
          pin_setting_write = paddr == ADDR_ERR_CFG || paddr == ADDR_ERR_PERIOD;
          write_pending = 1'b1;
          next_ready = 1'b1;
          next_error = !write_ok;
        end else begin
          read_error = !is_mapped(paddr);
          read_stage = 1;
          start_read = 1'b1;
          if (read_select_of(paddr) >= 0) read_selects[read_select_of(paddr)] = 1'b1;
        end
      end

      // command flops set by an upset act beside the completing write, the key sequence sees
      // no write
      extra_write = upset_write;
      extra_addr = upset_write_addr;
      extra_data = upset_write_data;
      upset_write = 1'b0;
      violation_now |= upset_violation;
      upset_violation = 1'b0;
      if (upset_unlock) lock = 1'b0;
      upset_unlock = 1'b0;
      profile_written |= upset_restart;
      upset_restart = '0;

      // command pulses of the completing write
      ack_cmd = written && waddr == ADDR_ALARM_ACK;
      release_cmd = written && waddr == ADDR_ERR_RELEASE;
      pop_cmd = written && waddr == ADDR_LOG_POP;
      first_clear = written && waddr == ADDR_FF_INFO;
      overflow_clear = written && waddr == ADDR_LOG_OVERFLOW;
      test_mismatch = written && waddr == ADDR_TEST && wdata[0];
      if (written && waddr == ADDR_EVENTS) event_clear = wdata[8:0];
      if (written && waddr == ADDR_INTFAULT) intfault_clear = wdata[NUM_INTERNAL-1:0];
      if (written && in_array(waddr, ADDR_STATUS0, fault_words))
        status_clear[32*((int'(waddr)-int'(ADDR_STATUS0))/4)+:32] = wdata;
      status_clear &= fault_mask;
      if (written && in_array(waddr, ADDR_ESC_PROF0, NUM_PROFILES))
        profile_written[(int'(waddr)-int'(ADDR_ESC_PROF0))/4] = 1'b1;
      if (extra_write) begin
        ack_cmd |= extra_addr == ADDR_ALARM_ACK;
        release_cmd |= extra_addr == ADDR_ERR_RELEASE;
        pop_cmd |= extra_addr == ADDR_LOG_POP;
        first_clear |= extra_addr == ADDR_FF_INFO;
        overflow_clear |= extra_addr == ADDR_LOG_OVERFLOW;
        test_mismatch |= extra_addr == ADDR_TEST && extra_data[0];
        if (extra_addr == ADDR_EVENTS) event_clear |= extra_data[8:0];
        if (extra_addr == ADDR_INTFAULT) intfault_clear |= extra_data[NUM_INTERNAL-1:0];
      end

      // key sequence on every completed write, accepted or rejected
      if (busy_write) begin
        if (written && waddr == ADDR_KEY && wdata == KEY_FIRST) begin
          key_armed = 1'b1;
        end else if (written && waddr == ADDR_KEY && wdata == KEY_SECOND && key_armed) begin
          key_armed = 1'b0;
          lock = 1'b0;
        end else begin
          key_armed = 1'b0;
        end
      end

      // chains apart two cycles running, a swap if chain A moved
      line_differ = sync2_a ^ sync2_b;
      line_swap = line_differ & sync_differed & (sync2_a ^ sync_last_a);
      line_again = line_differ & sync_differed & ~(sync2_a ^ sync_last_a);
      ack_differ = ack2_a ^ ack2_b;
      ack_swap = ack_differ & ack_differed & (ack2_a ^ ack_last_a);
      ack_again = ack_differ & ack_differed & ~(ack2_a ^ ack_last_a);

      // filters, the last sample repeated while the chains differ
      level_next = level;
      for (int i = 0; i < fault_count; i++) begin
        if (line_differ[i]) line_sample = (level[i] ^ (filter_count[i] != 0)) ^ line_swap[i];
        else line_sample = sync2_a[i];
        if (line_sample == level[i]) begin
          filter_count[i] = '0;
        end else if (filter_count[i] >= filter_length[i]) begin
          level_next[i]   = line_sample;
          filter_count[i] = '0;
        end else begin
          filter_count[i] = filter_count[i] + 4'd1;
        end
      end

      // classification at E3 from the cycle before
      valid_occ = occ & enabled;
      held = level_mode & gated & enabled;
      fatal_req_next = 1'b0;
      int_occ_next = 1'b0;
      rec_occ_next = '0;
      rec_level_next = '0;
      vector_next = null;
      for (int i = 0; i < fault_count; i++) begin
        profile_tick = tick[profile[i]];
        if (!(valid_occ[i] || held[i] || esc[i] || (profile_tick && bucket[i] != 0))) continue;
        profile_threshold = threshold[profile[i]];
        esc_now = valid_occ[i] && (sev[i] == SEV_INTERRUPT || sev[i] == SEV_RECOVERABLE) &&
            profile_threshold != 0 && bucket[i] >= profile_threshold;
        escalate = valid_occ[i] ? esc_now : esc[i];
        effective = raise(sev[i], escalate);
        if ((valid_occ[i] || held[i]) && effective == SEV_FATAL) fatal_req_next = 1'b1;
        if (valid_occ[i] && effective == SEV_INTERRUPT) int_occ_next = 1'b1;
        if (valid_occ[i] && effective == SEV_RECOVERABLE) rec_occ_next[pair[i]] = 1'b1;
        if (held[i] && effective == SEV_RECOVERABLE) rec_level_next[pair[i]] = 1'b1;
        if (valid_occ[i]) begin
          if (vector_next == null) vector_next = new(stamp(now - 3));
          vector_next.index.push_back(i);
          vector_next.code.push_back({esc_now, effective});
        end
        esc[i] = valid_occ[i] ? esc_now : (held[i] ? esc[i] : 1'b0);
        if (valid_occ[i] && !profile_tick) begin
          if (bucket[i] != 4'hF) bucket[i] = bucket[i] + 4'd1;
        end else if (profile_tick && !valid_occ[i] && bucket[i] != 0) begin
          bucket[i] = bucket[i] - 4'd1;
        end
      end

      // leak ticks
      for (int k = 0; k < NUM_PROFILES; k++) begin
        if (leak_period[k] == 0 || profile_written[k]) begin
          leak_count[k] = '0;
          tick[k] = 1'b0;
        end else if (leak_count[k] >= leak_period[k] - 24'd1) begin
          leak_count[k] = '0;
          tick[k] = 1'b1;
        end else begin
          leak_count[k] = leak_count[k] + 24'd1;
          tick[k] = 1'b0;
        end
      end

      // self-checking core
      spare_out = nospare();
      internal  = |detect;
      for (int c = 0; c < 2; c++) begin
        if (mismatch)
          copies_next[c] = reload_copy(copies[0].rst_state, copies[0].rst_count, copies[0].rst_req);
        else copies_next[c] = update_copy(copies[c], spare_out, internal, ack_cmd, release_cmd);
      end
      // the test flip lands on top of the second copy's normal update
      if (test_mismatch) copies_next[1].pending = !copies_next[1].pending;
      mismatch_next = !mismatch && (copies[0] != copies[1]);

      // The voted previous asserted state is taken from the copies' own updates, so an upset
      // between two edges does not reach it. Either copy asserted keeps it set.
      asserted_any = copies_next[0].asserted || copies_next[1].asserted;

      // a pin setting write is also rejected when the pin is released on its setup edge
      if (pin_setting_write && write_ok && asserted_previous && !asserted_any) begin
        write_ok   = 1'b0;
        next_error = 1'b1;
      end

      // voted acknowledge flag
      seen = (asserted_any != asserted_previous) ? 1'b0 : (seen || (err_ack_s && !ack_previous));
      asserted_previous = asserted_any;
      // err_ack_s still holds reset values in cycles 0 and 1, so they are no samples
      ack_previous = (now >= 3) ? err_ack_s : 1'b1;

      // internal-fault detectors
      cfg_bad = ctrl_parity_flipped;
      for (int w = 0; w < forced_word_bit.size(); w++)
      if (forced_word_bit[w] == INT_CFG_PARITY) cfg_bad = 1'b1;
      detect_next = '0;
      detect_next[INT_MISMATCH] = mismatch_next;
      detect_next[INT_CFG_PARITY] = cfg_bad;
      for (int b = 1; b < NUM_INTERNAL; b++) begin
        if (forced_cycles[b] > 0) begin
          detect_next[b] = 1'b1;
          forced_cycles[b]--;
        end
        for (int w = 0; w < forced_word_bit.size(); w++)
        if (forced_word_bit[w] == b) detect_next[b] = 1'b1;
      end

      // corrupted queue entries, and corrupted timestamps in the two oldest log places
      foreach (queue[q])
      if (queue[q].held_error || queue[q].stamp_error) detect_next[INT_LOG_PARITY] = 1'b1;
      for (int p = 0; p < 2 && p < fifo_stamp_error.size(); p++)
      if (fifo_stamp_error[p]) detect_next[INT_LOG_PARITY] = 1'b1;
      if (log_total() > depth) detect_next[INT_LOG_PARITY] = 1'b1;

      // synchronizer chains apart the same way on two cycles, or held copies apart
      if ((line_again & enabled & fault_mask) != 0) detect_next[INT_FAULT_SYNC] = 1'b1;
      if (((ack_again | (ack_held_a ^ ack_held_b)) & ack_mask) != 0)
        detect_next[INT_ACK_SYNC] = 1'b1;
      if (rst_differed && (rst_a2 != rst_b2)) detect_next[INT_RST_SYNC] = 1'b1;
      intfault = detect | (intfault & ~intfault_clear);

      // rollback sequencers
      rb_done_before = rb_done_pulse;
      isolated_before = isolated_pulse;
      update_pairs();

      // first-fault capture from the vector of the cycle before
      if ((!first_valid || first_clear) && vector != null) begin
        first_valid = 1'b1;
        first_entry.index = 10'(vector.index[0]);
        first_entry.sev = vector.code[0][1:0];
        first_entry.esc = vector.code[0][2];
        first_entry.ts = vector.ts;
      end else if (first_clear) begin
        first_valid = 1'b0;
        first_entry = '0;
      end

      // log drain, arrival and pop, fullness judged before the edge
      fifo_before  = log_total();
      queue_before = queue.size();
      if (queue_before > 0) begin
        if (fifo_before >= depth) begin
          counted += queue[0].size();
          void'(queue.pop_front());
        end else begin
          entry.index = 10'(queue[0].index[0]);
          entry.sev = queue[0].code[0][1:0];
          entry.esc = queue[0].code[0][2];
          entry.ts = queue[0].ts;
          fifo_push(entry, queue[0].stamp_error);
          void'(queue[0].index.pop_front());
          void'(queue[0].code.pop_front());
          if (queue[0].size() == 0) void'(queue.pop_front());
        end
      end
      if (vector != null) begin
        if (queue_before < QUEUE_DEPTH) queue.push_back(vector);
        else counted += vector.size();
      end
      if (pop_cmd && fifo_before > 0) begin
        // place 2 moves up through the read register, or through the bypass word when it was
        // written on the edge before
        if (store_read_flip >= 0 && fifo_before >= 3 &&
            (fifo_written_edge[2] == now - 1) == store_read_bypass) begin
          fifo[2] = flip_entry(fifo[2], store_read_flip);
          fifo_stamp_error[2] = 1'b1;
        end
        if (fifo_before >= 3 && fifo_store_flip[2] >= 0 && now >= fifo_store_flip_edge[2] + 2)
        begin
          fifo[2] = flip_entry(fifo[2], fifo_store_flip[2]);
          fifo_stamp_error[2] = 1'b1;
        end
        if (fifo_before >= 3) fifo_store_flip[2] = -1;
        fifo_pop_front();
      end
      store_read_flip = -1;
      overflow_total += 64'(counted);

      // overflow count through a three-stage pipeline
      added = overflow_pipe[2];
      overflow_pipe[2] = overflow_pipe[1];
      overflow_pipe[1] = overflow_pipe[0];
      overflow_pipe[0] = counted;
      overflow_sum = {1'b0, (overflow_clear ? 32'd0 : overflow_count)} + 33'(added);

      // events and interrupt
      event_set = '0;
      event_set[EV_INTERRUPT] = int_occ;
      event_set[EV_RB_DONE] = rb_done_before;
      event_set[EV_PAIR_ISOLATED] = isolated_before;
      event_set[EV_LOG_NOT_EMPTY] = fifo_before > 0;
      event_set[EV_LOG_OVERFLOW] = overflow_added;
      event_set[EV_LOCK_VIOLATION] = violation_now;
      event_set[EV_RST_DONE] = copies[0].rst_done;
      event_set[EV_RST_TIMEOUT] = copies[0].rst_timeout;
      event_set[EV_INTERNAL] = |detect;
      irq_next = |(events & event_enable);
      events = event_set | (events & ~event_clear);
      irq = irq_next;
      overflow_added = added != 0;
      overflow_count = overflow_sum[32] ? 32'hFFFF_FFFF : overflow_sum[31:0];

      // commit the input stage
      status = (enabled & (occ | (level_mode & gated))) | (status & ~status_clear);
      occ = level_next & enabled & ~gated;
      gated = level_next & enabled;
      level = level_next;
      sync_differed = line_differ;
      sync_last_a = sync2_a;
      sync2_a = sync1_a;
      sync2_b = sync1_b;
      sync1_a = (fault & fault_mask) | inject;
      sync1_b = sync1_a;
      ack_port = '0;
      for (int p = 0; p < pair_count; p++) ack_port[p] = rb_ack[p];
      ack_port[pair_count] = rst_ack;
      ack_port[pair_count+1] = err_ack;
      ack_held_a = (~ack_differ & ack2_a) | (ack_differ & (ack_held_a ^ ack_swap));
      ack_held_b = (~ack_differ & ack2_b) | (ack_differ & (ack_held_b ^ ack_swap));
      ack_differed = ack_differ;
      ack_last_a = ack2_a;
      ack2_a = ack1_a;
      ack2_b = ack1_b;
      ack1_a = ack_port;
      ack1_b = ack_port;
      step_reset_chains();
      ack_level_before = ack_level;
      settle_ack_level();
      fatal_req = fatal_req_next;
      int_occ = int_occ_next;
      rec_occ = rec_occ_next;
      rec_level = rec_level_next;

      // commit the core and detectors
      copies = copies_next;
      mismatch = mismatch_next;
      detect_before = detect;
      detect = detect_next;

      // occurrence vector of this cycle
      vector = vector_next;
      if (vector != null) occurrences_total += vector.size();
      for (int b = 0; b < NUM_INTERNAL; b++) if (detect[b] && !detect_before[b]) log_internal(b);

      // configuration written at this edge
      if (written) apply_write(waddr, wdata);
      if (extra_write) apply_write(extra_addr, extra_data);

      // read value of the register state after the setup edge
      if (start_read) read_value = selected_word();
      drive_outputs(next_ready, next_rdata, next_error, next_response);
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
