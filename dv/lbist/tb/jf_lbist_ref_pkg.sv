package jf_lbist_ref_pkg;

  // register fields widen into int configuration values
  /* verilator lint_off WIDTHEXPAND */

  import jf_lbist_tb_pkg::*;

  // test_ack_i driven after edge m is sampled by both first flops at m + 1 and seen at m + 4
  localparam int ACK_SEEN = 4;

  // edges of one session, -1 where an event does not happen
  typedef struct {
    longint request;
    longint req_rise;
    longint setup;
    longint reset;
    longint req_fall;
    longint idle;
    bit [2:0] outcome;
    longint ack_low_seen;
  } session_plan_t;

  // result of one session's scan data
  typedef struct {
    logic [63:0] misr;
    bit x_seen;
    longint pulses;
    logic [31:0] prpg_end;
  } scan_result_t;

  class jf_lbist_ref_model;

    int NUM_CHAINS;
    int CHAIN_LEN_W;
    int PATTERN_W;
    int MISR_W;

    // configuration
    bit periodic;
    bit locked;
    int shift_div;
    int se_settle;
    int capture;
    int chain_len;
    int patterns;
    logic [31:0] seed;
    logic [63:0] signature;
    logic [63:0] mask;
    logic [31:0] period;
    logic [23:0] quiesce_timeout;
    logic [3:0] irq_enable;

    // status
    bit [2:0] state;
    bit [2:0] outcome;
    logic [63:0] misr;
    int pattern_done;
    int run_count;
    int fail_count;
    int missed_count;
    bit [LB_EV_W-1:0] events;
    bit [LB_INT_W-1:0] intfault;

    // CUT contents as the model follows them, and which of them are known
    bit st[][];
    bit kn[][];

    function new(int num_chains, int chain_len_w, int pattern_w);
      NUM_CHAINS = num_chains;
      CHAIN_LEN_W = chain_len_w;
      PATTERN_W = pattern_w;
      MISR_W = num_chains == 64 ? 64 : 32;
      reset();
    endfunction

    function void reset();
      periodic = 0;
      locked = 0;
      shift_div = LB_RST_SHIFT_DIV;
      se_settle = LB_RST_SE_SETTLE;
      capture = LB_RST_CAPTURE;
      chain_len = LB_RST_CHAIN_LEN;
      patterns = LB_RST_PATTERNS;
      seed = LB_RST_SEED;
      signature = '0;
      mask = '0;
      period = '0;
      quiesce_timeout = LB_RST_QUIESCE_TIMEOUT;
      irq_enable = '0;
      state = LB_ST_IDLE;
      outcome = LB_OUT_NONE;
      misr = '0;
      pattern_done = 0;
      run_count = 0;
      fail_count = 0;
      missed_count = 0;
      events = '0;
      intfault = '0;
      start_pending = 0;
      next_expiry = -1;
    endfunction

    function logic [63:0] chain_bits();
      return NUM_CHAINS == 64 ? '1 : (64'h1 << NUM_CHAINS) - 1;
    endfunction

    function logic [63:0] misr_bits();
      return MISR_W == 64 ? '1 : 64'hFFFF_FFFF;
    endfunction

    // cycles from the entry of SETUP to the entry of COMPARE, so the test time without the two
    // cycles of COMPARE
    function longint scan_cycles();
      longint p, l, d, s, c;
      p = patterns;
      l = chain_len;
      d = shift_div;
      s = se_settle;
      c = capture;
      return s + (p + 1) * l * d + p * (2 * s + c + 1) + 1;
    endfunction

    // scan path faults, for the single fault of the CUT
    function bit path_in(fault_t f, int chain, int index);
      if (f.site == SITE_NONE || f.chain != chain) return 0;
      if (f.site == SITE_SCAN_IN) return 1;
      if (f.site == SITE_Q && f.index <= index - 1) return 1;
      if (f.site == SITE_LINK && f.index >= 1 && f.index <= index) return 1;
      return 0;
    endfunction

    function bit path_out(fault_t f, int chain, int index, int len);
      if (f.site == SITE_NONE || f.chain != chain) return 0;
      if (f.site == SITE_SCAN_OUT) return 1;
      if (f.site == SITE_Q && f.index >= index && f.index <= len - 1) return 1;
      if (f.site == SITE_LINK && f.index >= index + 1 && f.index <= len - 1) return 1;
      return 0;
    endfunction

    function bit out_q(fault_t f, int chain, int index, output bit known);
      if (f.site == SITE_Q && f.chain == chain && f.index == index) begin
        known = 1;
        return f.value;
      end
      known = kn[chain][index];
      return st[chain][index];
    endfunction

    // one load of CHAIN_LEN pulses from PRPG state prpg, compacting the unload when asked
    function void load(fault_t f, bit compact, logic [63:0] use_mask, ref logic [31:0] prpg,
                       ref logic [63:0] m, ref bit x_seen);
      int len;
      logic [31:0] states[];
      len = chain_len;
      states = new[len];
      for (int t = 0; t < len; t++) begin
        states[t] = prpg;
        prpg = prpg_step(prpg);
      end

      // unload, last flop first
      if (compact) begin
        for (int t = 0; t < len; t++) begin
          logic [63:0] word;
          int i;
          i = len - 1 - t;
          word = '0;
          for (int c = 0; c < NUM_CHAINS; c++) begin
            bit b;
            bit known;
            if (path_out(f, c, i, len)) begin
              b = f.value;
              known = 1;
            end else begin
              b = st[c][i];
              known = kn[c][i];
            end
            if (use_mask[c]) b = 0;
            else if (!known) x_seen = 1;
            word[c] = b;
          end
          m = misr_step(m, word, MISR_W);
        end
      end

      // flop j holds the bit shifted in on pulse CHAIN_LEN - 1 - j
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int j = 0; j < len; j++) begin
          st[c][j] = path_in(f, c, j) ? f.value : phase_bit(states[len-1-j], c);
          kn[c][j] = 1;
        end
      end
    endfunction

    function void capture_once(fault_t f, bit x_enable);
      bit ns[][];
      bit nk[][];
      int len;
      len = chain_len;
      ns = new[NUM_CHAINS];
      nk = new[NUM_CHAINS];
      for (int c = 0; c < NUM_CHAINS; c++) begin
        ns[c] = new[len];
        nk[c] = new[len];
        for (int j = 0; j < len; j++) begin
          bit pin[3];
          bit known;
          bit all_known;
          all_known = 1;
          for (int k = 0; k < 3; k++) begin
            pin[k] = out_q(f, net_src_chain(c, j, k, NUM_CHAINS), net_src_index(c, j, k, len), known);
            if (f.site == SITE_PIN && f.chain == c && f.index == j && f.pin == k) begin
              pin[k] = f.value;
              known  = 1;
            end
            all_known &= known;
          end
          ns[c][j] = gate_eval(net_gate(c, j), pin[0], pin[1], pin[2]);
          nk[c][j] = all_known;
          if (f.site == SITE_D && f.chain == c && f.index == j) begin
            ns[c][j] = f.value;
            nk[c][j] = 1;
          end
          if (x_enable && is_x_flop(c, j, NUM_CHAINS)) nk[c][j] = 0;
        end
      end
      for (int c = 0; c < NUM_CHAINS; c++)
        for (int j = 0; j < len; j++) begin
          st[c][j] = ns[c][j];
          kn[c][j] = nk[c][j];
        end
    endfunction

    // the signature of a whole session at the present configuration
    function scan_result_t run_scan(fault_t f, bit x_enable);
      scan_result_t r;
      logic [31:0] prpg;
      logic [63:0] m;
      bit x_seen;
      logic [63:0] use_mask;
      st = new[NUM_CHAINS];
      kn = new[NUM_CHAINS];
      foreach (st[c]) begin
        st[c] = new[chain_len];
        kn[c] = new[chain_len];
        foreach (st[c][j]) begin
          st[c][j] = 0;
          kn[c][j] = 0;
        end
      end
      use_mask = mask & chain_bits();
      prpg = seed;
      m = '0;
      x_seen = 0;
      load(f, 0, use_mask, prpg, m, x_seen);
      for (int p = 0; p < patterns; p++) begin
        for (int c = 0; c < capture; c++) capture_once(f, x_enable);
        load(f, 1, use_mask, prpg, m, x_seen);
      end
      r.misr = m & misr_bits();
      r.x_seen = x_seen;
      r.pulses = longint'(patterns + 1) * chain_len;
      r.prpg_end = prpg;
      return r;
    endfunction

    // outcome of a session that reached COMPARE
    function void finish_compare(logic [63:0] final_misr);
      misr = final_misr;
      pattern_done = patterns;
      if ((final_misr & misr_bits()) == (signature & misr_bits())) outcome = LB_OUT_PASS;
      else begin
        outcome = LB_OUT_FAIL;
        events[LB_EV_FAIL] = 1;
        if (fail_count < 16'hFFFF) fail_count++;
      end
      events[LB_EV_DONE] = 1;
    endfunction

    function void count_run();
      if (run_count < 16'hFFFF) run_count++;
    endfunction

    function void count_missed();
      if (missed_count < 16'hFFFF) missed_count++;
    endfunction

    // register map
    function bit mapped(logic [11:0] addr);
      if (addr[1:0] != 0) return 0;
      if (addr > LB_REG_INTFAULT) return 0;
      if ((addr == LB_REG_SIGNATURE_HI || addr == LB_REG_CHAIN_MASK_HI) && NUM_CHAINS != 64)
        return 0;
      return 1;
    endfunction

    // HI words below 64 chains read 0 without an error
    function bit readable(logic [11:0] addr);
      return addr[1:0] == 0 && addr <= LB_REG_INTFAULT;
    endfunction

    function bit read_only(logic [11:0] addr);
      return addr inside {LB_REG_ID, LB_REG_PARAMS, LB_REG_STATUS, LB_REG_MISR_LO, LB_REG_MISR_HI,
                          LB_REG_PATTERN_DONE, LB_REG_RUN_COUNT, LB_REG_FAIL_COUNT,
                          LB_REG_MISSED_COUNT};
    endfunction

    function bit config_reg(logic [11:0] addr);
      return addr inside {LB_REG_SHIFT_CFG, LB_REG_CHAIN_LEN, LB_REG_PATTERNS, LB_REG_SEED,
                          LB_REG_SIGNATURE_LO, LB_REG_SIGNATURE_HI, LB_REG_CHAIN_MASK_LO,
                          LB_REG_CHAIN_MASK_HI, LB_REG_PERIOD, LB_REG_QUIESCE_TIMEOUT};
    endfunction

    function bit in_range(logic [11:0] addr, logic [31:0] data);
      int div, settle, cap;
      case (addr)
        LB_REG_SHIFT_CFG: begin
          div = data[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W];
          settle = data[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W];
          cap = data[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W];
          return div >= LB_SHIFT_DIV_MIN && div <= LB_SHIFT_DIV_MAX && settle >= LB_SE_SETTLE_MIN
              && cap >= LB_CAPTURE_MIN && cap <= LB_CAPTURE_MAX;
        end
        LB_REG_CHAIN_LEN: return (data & ((32'h1 << CHAIN_LEN_W) - 1)) != 0;
        LB_REG_PATTERNS: return (data & ((32'h1 << PATTERN_W) - 1)) != 0;
        LB_REG_SEED: return data != 0;
        default: return 1;
      endcase
    endfunction

    // a CTRL write that clears PERIODIC, or a PERIOD write of 0
    function bit stop_write(logic [11:0] addr, logic [31:0] data);
      return (addr == LB_REG_CTRL && periodic && !data[LB_CTRL_PERIODIC_BIT]) ||
          (addr == LB_REG_PERIOD && data == 0);
    endfunction

    // The block is busy while state is not IDLE, and in the IDLE cycle in which a start is
    // accepted, which the test marks with start_pending.
    bit start_pending = 0;

    // predicted pslverr of a write, applied to the model when accepted
    function bit write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       logic [2:0] prot = 3'b001);
      bit busy;
      bit cfg_write;
      busy = state != LB_ST_IDLE || start_pending;
      if (!mapped(addr) || read_only(addr) || strb != 4'hF || !prot[0]) return 1;
      cfg_write = config_reg(addr) ||
          (addr == LB_REG_CTRL && data[LB_CTRL_PERIODIC_BIT] != periodic);
      if (cfg_write && locked) return 1;
      if (cfg_write && busy && !stop_write(addr, data)) return 1;
      if (!in_range(addr, data)) return 1;
      case (addr)
        LB_REG_CTRL: begin
          periodic = data[LB_CTRL_PERIODIC_BIT];
          if (data[LB_CTRL_LOCK_BIT]) locked = 1;
        end
        LB_REG_SHIFT_CFG: begin
          shift_div = data[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W];
          se_settle = data[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W];
          capture = data[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W];
        end
        LB_REG_CHAIN_LEN: chain_len = int'(data & ((32'h1 << CHAIN_LEN_W) - 1));
        LB_REG_PATTERNS: patterns = int'(data & ((32'h1 << PATTERN_W) - 1));
        LB_REG_SEED: seed = data;
        LB_REG_SIGNATURE_LO: signature[31:0] = data;
        LB_REG_SIGNATURE_HI: signature[63:32] = data;
        LB_REG_CHAIN_MASK_LO: mask[31:0] = data & chain_bits()[31:0];
        LB_REG_CHAIN_MASK_HI: mask[63:32] = data;
        LB_REG_PERIOD: period = data;
        LB_REG_QUIESCE_TIMEOUT: quiesce_timeout = data[23:0];
        LB_REG_EVENT: events &= ~data[LB_EV_W-1:0];
        LB_REG_IRQ_ENABLE: irq_enable = data[3:0];
        LB_REG_INTFAULT: intfault &= ~data[LB_INT_W-1:0];
        default: ;
      endcase
      return 0;
    endfunction

    function logic [31:0] read(logic [11:0] addr);
      case (addr)
        LB_REG_ID: return LB_ID_VALUE;
        LB_REG_PARAMS:
        return (32'(NUM_CHAINS) << LB_PARAMS_NUM_CHAINS_LSB) |
            (32'(CHAIN_LEN_W) << LB_PARAMS_CHAIN_LEN_W_LSB) |
            (32'(PATTERN_W) << LB_PARAMS_PATTERN_W_LSB);
        LB_REG_CTRL: return (32'(periodic) << LB_CTRL_PERIODIC_BIT) | (32'(locked) << LB_CTRL_LOCK_BIT);
        LB_REG_SHIFT_CFG:
        return (32'(shift_div) << LB_SHIFT_CFG_DIV_LSB) | (32'(se_settle) << LB_SHIFT_CFG_SETTLE_LSB) |
            (32'(capture) << LB_SHIFT_CFG_CAPTURE_LSB);
        LB_REG_CHAIN_LEN: return 32'(chain_len);
        LB_REG_PATTERNS: return 32'(patterns);
        LB_REG_SEED: return seed;
        LB_REG_SIGNATURE_LO: return signature[31:0];
        LB_REG_SIGNATURE_HI: return NUM_CHAINS == 64 ? signature[63:32] : 32'h0;
        LB_REG_CHAIN_MASK_LO: return mask[31:0];
        LB_REG_CHAIN_MASK_HI: return NUM_CHAINS == 64 ? mask[63:32] : 32'h0;
        LB_REG_PERIOD: return period;
        LB_REG_QUIESCE_TIMEOUT: return 32'(quiesce_timeout);
        LB_REG_STATUS:
        return (32'(state) << LB_STATUS_STATE_LSB) | (32'(state != LB_ST_IDLE) << LB_STATUS_BUSY_BIT) |
            (32'(outcome) << LB_STATUS_OUTCOME_LSB) | (32'(locked) << LB_STATUS_LOCKED_BIT);
        LB_REG_MISR_LO: return misr[31:0];
        LB_REG_MISR_HI: return MISR_W == 64 ? misr[63:32] : 32'h0;
        LB_REG_PATTERN_DONE: return 32'(pattern_done);
        LB_REG_RUN_COUNT: return 32'(run_count);
        LB_REG_FAIL_COUNT: return 32'(fail_count);
        LB_REG_MISSED_COUNT: return 32'(missed_count);
        LB_REG_EVENT: return 32'(events);
        LB_REG_IRQ_ENABLE: return 32'(irq_enable);
        LB_REG_INTFAULT: return 32'(intfault);
        default: return 32'h0;
      endcase
    endfunction

    // period timer, as the next expiry edge, -1 while it is stopped
    longint next_expiry = -1;

    function bit timer_on();
      return periodic && period != 0;
    endfunction

    // a write completing at edge w, with the timer following it
    function bit write_done_at(longint w, logic [11:0] addr, logic [31:0] data);
      bit was_on;
      bit err;
      while (next_expiry >= 0 && next_expiry <= w) expired(next_expiry);
      was_on = timer_on();
      err = write(addr, data);
      if (!err && !was_on && timer_on()) next_expiry = w + 1 + period;
      if (!err && was_on && !timer_on() && next_expiry != w + 1) next_expiry = -1;
      return err;
    endfunction

    // the expiry at edge e reloads from PERIOD[e-1]
    function void expired(longint e);
      next_expiry = timer_on() ? e + period : -1;
    endfunction

    // session edges for a system that drives test_ack_i rise_delay cycles after test_req_o rises
    // and fall_delay cycles after it falls, with both chains agreeing, and for an ABORT write
    // completing at abort_done (-1 for none)
    function session_plan_t plan_session(longint q, longint ack_low_seen, int rise_delay,
                                         int fall_delay, longint abort_done);
      session_plan_t p;
      longint ack_drive, t_end, test_time, limit;
      p = '{default: -1, outcome: LB_OUT_NONE};
      p.request = q;
      p.req_rise = q + 1 > ack_low_seen ? q + 1 : ack_low_seen;
      p.ack_low_seen = ack_low_seen;
      limit = q + (quiesce_timeout == 0 ? 1 : longint'(quiesce_timeout));
      ack_drive = p.req_rise + rise_delay;
      p.setup = ack_drive + ACK_SEEN;

      // ends in REQUEST
      if (abort_done > q && abort_done <= p.setup && abort_done <= limit) begin
        p.setup = -1;
        p.outcome = LB_OUT_ABORTED;
        p.idle = abort_done;
        if (p.req_rise < abort_done) begin
          p.req_fall = abort_done;
          if (ack_drive < abort_done) p.ack_low_seen = abort_done + fall_delay + ACK_SEEN;
        end else p.req_rise = -1;
        return p;
      end
      if (p.setup > limit) begin
        p.setup = -1;
        p.outcome = LB_OUT_TIMEOUT;
        p.idle = limit;
        if (p.req_rise >= limit) p.req_rise = -1;
        else begin
          p.req_fall = limit;
          if (ack_drive < limit) p.ack_low_seen = limit + fall_delay + ACK_SEEN;
        end
        return p;
      end

      // scan, compare and hand-back
      test_time = scan_cycles() + 2;
      t_end = p.setup + test_time - 2;
      p.reset = p.setup + test_time;
      p.outcome = LB_OUT_PASS;
      if (abort_done > p.setup && abort_done - 1 < t_end) begin
        p.reset = abort_done;
        p.outcome = LB_OUT_ABORTED;
      end else if (abort_done - 1 >= t_end && abort_done - 1 <= t_end + 1)
        p.outcome = LB_OUT_ABORTED;
      p.req_fall = p.reset + se_settle + LB_CUT_RESET_CYCLES + 1;
      p.ack_low_seen = p.req_fall + fall_delay + ACK_SEEN;
      p.idle = p.reset + 2 * se_settle + LB_CUT_RESET_CYCLES + 3;
      if (p.ack_low_seen > p.idle) p.idle = p.ack_low_seen;
      return p;
    endfunction

    // The sessions that the period timer starts from its next expiry up to edge last, at the
    // present PERIOD, every start an expiry. Returns the count of expiries refused because a
    // session was in progress, and the first of them.
    function int plan_periodic(longint last, int rise_delay, int fall_delay, longint abort_done,
                               ref session_plan_t plans[$], output longint first_refused);
      int refused;
      longint ack_low_seen;
      longint e;
      refused = 0;
      first_refused = -1;
      ack_low_seen = 0;
      plans.delete();
      e = next_expiry;
      while (e >= 0 && e <= last) begin
        if (plans.size() == 0 || plans[$].idle <= e - 1) begin
          plans.push_back(plan_session(e, ack_low_seen, rise_delay, fall_delay, abort_done));
          ack_low_seen = plans[$].ack_low_seen;
        end else begin
          if (refused == 0) first_refused = e;
          refused++;
        end
        e = period != 0 ? e + period : -1;
      end
      return refused;
    endfunction

    // state in cycle t of a planned session
    function bit [2:0] plan_state(session_plan_t p, longint t);
      if (t < p.request || t >= p.idle) return LB_ST_IDLE;
      if (p.setup < 0 || t < p.setup) return LB_ST_REQUEST;
      if (t >= p.reset + se_settle + LB_CUT_RESET_CYCLES + 1) return LB_ST_RELEASE;
      if (t >= p.reset) return LB_ST_RESET;
      if (t >= p.setup + scan_cycles()) return LB_ST_COMPARE;
      if (t >= p.setup + se_settle + 1) return LB_ST_TEST;
      return LB_ST_SETUP;
    endfunction

  endclass

  // jf_ack_sync of test_ack_i: two chains, the previous sample of chain A, two held copies and
  // the last level seen by the session control, one step per clk edge
  class jf_lbist_ack_sync_model;

    bit q[SYNC_FLOPS];
    bit forced[SYNC_FLOPS];
    int unsigned swaps = 0;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (q[k]) begin
        q[k] = 0;
        forced[k] = 0;
      end
    endfunction

    // terms of the current cycle
    function bit differ();
      return q[SYNC_A2] ^ q[SYNC_B2];
    endfunction

    function bit swap();
      return differ() & q[SYNC_DIFFER] & (q[SYNC_A2] ^ q[SYNC_LAST_A]);
    endfunction

    function bit again();
      return differ() & q[SYNC_DIFFER] & ~(q[SYNC_A2] ^ q[SYNC_LAST_A]);
    endfunction

    function bit level();
      return q[SYNC_HELD_A] == q[SYNC_HELD_B] ? q[SYNC_HELD_A] : q[SYNC_LEVEL];
    endfunction

    // ACK_SYNC seen in this cycle
    function bit fault();
      return again() | (q[SYNC_HELD_A] ^ q[SYNC_HELD_B]);
    endfunction

    // one edge, with ack the value of test_ack_i that the first flops sample
    function void step(bit ack);
      bit next[SYNC_FLOPS];
      bit differs, swapped;
      differs = differ();
      swapped = swap();
      if (swapped) swaps++;
      next[SYNC_A1] = ack;
      next[SYNC_B1] = ack;
      next[SYNC_A2] = q[SYNC_A1];
      next[SYNC_B2] = q[SYNC_B1];
      next[SYNC_DIFFER] = differs;
      next[SYNC_LAST_A] = q[SYNC_A2];
      next[SYNC_HELD_A] = differs ? q[SYNC_HELD_A] ^ swapped : q[SYNC_A2];
      next[SYNC_HELD_B] = differs ? q[SYNC_HELD_B] ^ swapped : q[SYNC_B2];
      next[SYNC_LEVEL] = level();
      foreach (next[k]) if (!forced[k]) q[k] = next[k];
    endfunction

    // a deposit lasts until the next edge, a force until it is released
    function void deposit(sync_flop_t flop, bit value);
      q[flop] = value;
    endfunction

    function void force_flop(sync_flop_t flop, bit value);
      q[flop] = value;
      forced[flop] = 1;
    endfunction

    function void release_flop(sync_flop_t flop);
      forced[flop] = 0;
    endfunction

  endclass

endpackage
