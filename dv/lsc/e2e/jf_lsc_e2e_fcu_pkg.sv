package jf_lsc_e2e_fcu_pkg;

  import jf_lsc_tb_pkg::*;

  // Jackfish-FCU names, which take precedence over the imported jf_lsc ones
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"

  // FCU edges as the block counts them, -3 while rst_n is low and 0 on the first edge out of reset
  longint fcu_edge = -3;

  // port values of one FCU cycle, sampled at the edge that ends it
  typedef struct {
    bit rst_n;
    bit mismatch;
    bit fatal;
    bit rb_ack;
    logic [7:0] rb_req;
    logic [7:0] isolate;
    bit err_out_n;
  } fcu_sample_t;

  typedef struct {
    int index;
    bit [1:0] sev;
    longint ts;
  } entry_t;

  localparam logic [31:0] POLICY_RESET = 32'h0001_0003;

  // Register programming and a model of the path the pair's two lines take through the FCU:
  // synchronizer, filter, occurrence, classification, log, pair sequencer of pair 0, and the
  // fatal state and pin for the no-spare outcome. Every equation is the interface
  // specification's, with both synchronizer chains in agreement.
  class jf_lsc_e2e_fcu;

    virtual jf_lsc_tb_if vif;
    jf_lsc_apb_host host;
    int NUM_FAULTS;
    int NUM_PAIRS;
    int LOG_DEPTH;
    int lines[2];

    // edge last taken
    longint e = -3;

    // Flops that power up with the reset already low see no reset edge in simulation and take
    // their reset value on the first clock edge, so the outputs are compared from the second.
    bit primed = 0;

    // configuration at [e]
    logic [31:0] policy[2];
    int limit;
    int spares;
    longint window;
    longint timeout;

    // the two lines, index 0 is mismatch_o and 1 is fatal_o
    bit s1[2];
    bit s2[2];
    bit lvl[2];
    int cnt[2];
    bit g[2];
    bit occ[2];
    bit status[2];
    bit rec_occ = 0;
    bit rec_level = 0;
    bit fatal_req = 0;
    bit ack_sample[longint];

    // pair 0
    bit [2:0] state = PAIR_ACTIVE;
    int attempt = 0;
    bit recur = 0;
    longint ht = 0;
    longint wt = 0;
    bit rb_req = 0;
    bit isolate = 0;

    // fatal state and pin, checked from pin_check_edge on
    bit fatal = 0;
    bit pin_checked = 0;
    longint pin_low_edge = -1;

    // history for the tests
    entry_t log_entries[$];
    bit rb_done_event = 0;
    bit isolated_event = 0;
    int occurrences = 0;
    int requests = 0;
    int completions = 0;
    int episodes_ended = 0;
    longint line_rise = -1000;
    longint request_edges[$];
    longint isolate_edge = -1000;
    longint failed_edge = -1000;
    longint last_rb_req_rise = -1000;

    function new(virtual jf_lsc_tb_if vif, jf_lsc_apb_host host, int num_faults, int num_pairs,
                 int log_depth, int mismatch_line, int fatal_line);
      this.vif   = vif;
      this.host  = host;
      NUM_FAULTS = num_faults;
      NUM_PAIRS  = num_pairs;
      LOG_DEPTH  = log_depth;
      lines[0]   = mismatch_line;
      lines[1]   = fatal_line;
      reset();
    endfunction

    function void reset();
      e = -3;
      foreach (policy[i]) policy[i] = POLICY_RESET;
      limit   = RST_RB_CFG[2:0];
      spares  = RST_RB_CFG[6:4];
      window  = RST_RB_WINDOW;
      timeout = RST_RB_TIMEOUT;
      foreach (s1[i]) begin
        s1[i] = 0;
        s2[i] = 0;
        lvl[i] = 0;
        cnt[i] = 0;
        g[i] = 0;
        occ[i] = 0;
        status[i] = 0;
      end
      rec_occ   = 0;
      rec_level = 0;
      fatal_req = 0;
      ack_sample.delete();
      state = PAIR_ACTIVE;
      attempt = 0;
      recur = 0;
      ht = 0;
      wt = 0;
      rb_req = 0;
      isolate = 0;
      fatal = 0;
      pin_checked = 0;
      pin_low_edge = -1;
      log_entries.delete();
      rb_done_event  = 0;
      isolated_event = 0;
    endfunction

    function void expect_bit(string what, bit expected, bit seen);
      if (expected !== seen)
        tb_error($sformatf("fcu edge %0d: %s expected %0d seen %0d", e + 1, what, expected, seen));
    endfunction

    // the outputs of the cycle that ends at this edge against the prediction for [e]
    function void compare(fcu_sample_t s);
      bit in_reset;
      if (!primed) return;
      in_reset = !s.rst_n || e < 0;
      expect_bit("rb_req_o[0]", in_reset ? 0 : rb_req, s.rb_req[0]);
      expect_bit("pair_isolate_o[0]", in_reset ? 0 : isolate, s.isolate[0]);
      for (int p = 1; p < NUM_PAIRS; p++) begin
        expect_bit($sformatf("rb_req_o[%0d]", p), 0, s.rb_req[p]);
        expect_bit($sformatf("pair_isolate_o[%0d]", p), 0, s.isolate[p]);
      end
      if (in_reset) expect_bit("err_out_n_o in reset", 0, s.err_out_n);
      else if (pin_checked)
        expect_bit("err_out_n_o", pin_low_edge < 0 || e < pin_low_edge, s.err_out_n);
    endfunction

    function void step(fcu_sample_t s);
      bit v, held, en, level, ack_s;
      bit new_rec_occ, new_rec_level, new_fatal_req, fatal_set;
      bit [1:0] sev;
      bit [2:0] next;
      int filter;

      pin_now = s.err_out_n;
      if (!s.rst_n) begin
        compare(s);
        reset();
        primed = 1;
        return;
      end
      compare(s);
      e++;
      if (e < 0) return;

      // classification of the occurrences of [e - 1], then the fault path at e
      new_rec_occ   = 0;
      new_rec_level = 0;
      new_fatal_req = 0;
      for (int i = 0; i < 2; i++) begin
        sev = policy[i][POL_SEV_LSB+:2];
        en = sev != SEV_IGNORE;
        level = policy[i][POL_MODE_BIT];
        filter = int'(policy[i][POL_FILTER_LSB+:4]);
        v = occ[i] && en;
        held = level && g[i] && en;
        if (v) begin
          log_entries.push_back('{index: lines[i], sev: sev, ts: e - 3});
          if (i == 0) occurrences++;
        end
        if ((v || held) && sev == SEV_FATAL) new_fatal_req = 1;
        if (v && sev == SEV_RECOVERABLE && policy[i][POL_PAIR_LSB+:3] == 0) new_rec_occ = 1;
        if (held && sev == SEV_RECOVERABLE && policy[i][POL_PAIR_LSB+:3] == 0) new_rec_level = 1;
        status[i] = status[i] || (en && (occ[i] || (level && g[i])));

        if (s2[i] == lvl[i]) cnt[i] = 0;
        else if (cnt[i] >= filter) begin
          lvl[i] = s2[i];
          cnt[i] = 0;
        end else cnt[i]++;
        occ[i] = lvl[i] && en && !g[i];
        g[i]   = lvl[i] && en;
        s2[i]  = s1[i];
        s1[i]  = i == 0 ? s.mismatch : s.fatal;
        if (i == 0 && s.mismatch && !s2[i]) line_rise = e;
      end

      // the pair sequencer takes the requests and the acknowledge of [e - 1]
      ack_sample[e] = s.rb_ack;
      ack_s = e - 1 >= 2 && ack_sample.exists(e - 3) ? ack_sample[e-3] : 0;
      next = state;
      case (state)
        PAIR_ACTIVE:
        if (rec_occ) begin
          attempt = 1;
          next = start(ack_s);
        end
        PAIR_RB_WAIT, PAIR_RB_REQ, PAIR_RB_DROP: begin
          if (state == PAIR_RB_DROP && !ack_s) begin
            completions++;
            if (recur || rec_occ) next = fail(ack_s);
            else begin
              next = PAIR_OBSERVE;
              wt   = 1;
            end
          end else if (ht >= timeout) next = permanent();
          else begin
            if (state == PAIR_RB_WAIT && !ack_s) next = PAIR_RB_REQ;
            else if (state == PAIR_RB_REQ && ack_s) next = PAIR_RB_DROP;
            recur = recur || rec_occ;
            ht++;
          end
        end
        PAIR_OBSERVE:
        if (rec_occ) next = fail(ack_s);
        else if (wt >= window) begin
          if (rec_level) next = fail(ack_s);
          else begin
            next = PAIR_ACTIVE;
            attempt = 0;
            rb_done_event = 1;
            episodes_ended++;
          end
        end else wt++;
        default: ;
      endcase
      if (!(next inside {PAIR_RB_WAIT, PAIR_RB_REQ, PAIR_RB_DROP})) begin
        recur = 0;
        ht = 0;
      end
      if (next != PAIR_OBSERVE) wt = 0;
      if (next inside {PAIR_ACTIVE, PAIR_ISOLATED, PAIR_FAILED}) attempt = 0;
      if (next == PAIR_ISOLATED && state != PAIR_ISOLATED) begin
        isolated_event = 1;
        isolate_edge   = e;
      end
      if (next == PAIR_FAILED && state != PAIR_FAILED) failed_edge = e;

      // fatal state from the no-spare outcome or a fatal request of [e - 1]
      fatal_set = fatal_req || state == PAIR_FAILED;
      if (fatal_set && !fatal && pin_checked) pin_low_edge = e + 2;
      fatal = fatal || fatal_set;

      state = next;
      if (next == PAIR_RB_REQ && !rb_req) begin
        requests++;
        request_edges.push_back(e);
        last_rb_req_rise = e;
      end
      rb_req = next == PAIR_RB_REQ;
      isolate = next == PAIR_ISOLATED || (next == PAIR_FAILED && isolate);
      rec_occ = new_rec_occ;
      rec_level = new_rec_level;
      fatal_req = new_fatal_req;
    endfunction

    function bit [2:0] start(bit ack_s);
      recur = 0;
      ht = 1;
      return ack_s ? PAIR_RB_WAIT : PAIR_RB_REQ;
    endfunction

    function bit [2:0] permanent();
      return spares > 0 ? PAIR_ISOLATED : PAIR_FAILED;
    endfunction

    function bit [2:0] fail(bit ack_s);
      if (attempt < limit) begin
        attempt++;
        return start(ack_s);
      end
      return permanent();
    endfunction

    // a write completing at edge W takes effect in the model for [W], before the next edge
    function void note_write(logic [11:0] addr, logic [31:0] data);
      for (int i = 0; i < 2; i++) if (addr == REG_POLICY0 + 12'(4 * lines[i])) policy[i] = data;
      case (addr)
        REG_RB_CFG: begin
          limit  = int'(data[RB_LIMIT_LSB+:3]);
          spares = int'(data[RB_SPARE_LSB+:3]);
        end
        REG_RB_WINDOW: window = longint'(data[23:0]);
        REG_RB_TIMEOUT: timeout = longint'(data[23:0]);
        default: ;
      endcase
    endfunction

    task write(logic [11:0] addr, logic [31:0] data);
      host.write(addr, data, 0);
      note_write(addr, data);
    endtask

    task read_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] value;
      host.read(addr, value, 0);
      if (((value ^ expected) & mask) != 0)
        tb_error($sformatf(
                 "fcu register 0x%03h expected 0x%08h seen 0x%08h (mask 0x%08h)",
                 addr,
                 expected,
                 value,
                 mask
                 ));
    endtask

    task tick(int n = 1);
      repeat (n) @(negedge vif.clk);
    endtask

    // recoverable for pair 0 in pulse mode, and fatal in level mode, both without a filter
    function logic [31:0] recoverable_policy();
      return 32'(SEV_RECOVERABLE) << POL_SEV_LSB;
    endfunction

    function logic [31:0] fatal_policy();
      return (32'(SEV_FATAL) << POL_SEV_LSB) | (32'h1 << POL_MODE_BIT);
    endfunction

    task program_mismatch_line();
      write(REG_POLICY0 + 12'(4 * lines[0]), recoverable_policy());
    endtask

    task program_lines(int retry_limit, int spare_budget, int window_cycles);
      write(REG_POLICY0 + 12'(4 * lines[0]), recoverable_policy());
      write(REG_POLICY0 + 12'(4 * lines[1]), fatal_policy());
      write(REG_RB_CFG, 32'(retry_limit) | (32'(spare_budget) << RB_SPARE_LSB));
      write(REG_RB_WINDOW, 32'(window_cycles));
      read_check(REG_RB_CFG, 32'(retry_limit) | (32'(spare_budget) << RB_SPARE_LSB));
      read_check(REG_POLICY0 + 12'(4 * lines[0]), recoverable_policy());
    endtask

    // A rise of the monitor's acknowledge and a release request free the pin, which the model
    // then follows.
    task release_pin();
      int n;
      vif.in[0] = 0;
      tick(4);
      vif.in[0] = 1;
      tick(8);
      write(REG_ERR_RELEASE, 32'h1);
      for (n = 0; n < 20 && !pin_level(); n++) tick();
      vif.in[0] = 0;
      if (!pin_level()) begin
        tb_error("err_out_n_o still low after the release request");
        return;
      end
      read_check(
          REG_STATE, 32'h1 << STATE_PIN_BIT,
          (32'h1 << STATE_FATAL_BIT) | (32'h1 << STATE_ASSERTED_BIT) | (32'h1 << STATE_PIN_BIT));
      tick(2);
      pin_checked = 1;
    endtask

    bit pin_now = 0;

    function bit pin_level();
      return pin_now;
    endfunction

    function bit [2:0] global_state();
      bit episode;
      episode = state inside {PAIR_RB_WAIT, PAIR_RB_REQ, PAIR_RB_DROP, PAIR_OBSERVE};
      if (state == PAIR_FAILED) return GLOBAL_SAFE_FAILURE;
      if (isolate && episode) return GLOBAL_DEGRADED_ROLLBACK;
      if (isolate) return GLOBAL_DEGRADED;
      if (episode) return GLOBAL_ROLLBACK;
      return GLOBAL_NORMAL;
    endfunction

    // every register the episode touches, against the model, then the log read out
    task check_registers(bit released);
      logic [31:0] value, events, state_word, state_mask;
      bit asserted;
      asserted = fatal || !released;
      read_check(REG_PAIR_STATE, 32'(state));
      read_check(REG_PAIR_ATTEMPT, 32'(attempt));
      state_word = 0;
      state_word[STATE_FATAL_BIT] = fatal;
      state_word[STATE_ASSERTED_BIT] = asserted;
      state_word[STATE_PIN_BIT] = !asserted;
      state_word[STATE_RST_LSB+:3] = fatal ? RST_DONE : RST_IDLE;
      state_word[STATE_GLOBAL_LSB+:3] = global_state();
      state_word[STATE_ISOLATE_LSB] = isolate;
      state_mask = (32'h1 << STATE_FATAL_BIT) | (32'h1 << STATE_ASSERTED_BIT) |
          (32'h1 << STATE_PIN_BIT) | (32'h7 << STATE_RST_LSB) | (32'h7 << STATE_GLOBAL_LSB) |
          (32'hFF << STATE_ISOLATE_LSB);
      read_check(REG_STATE, state_word, state_mask);
      value = (32'(status[0]) << lines[0]) | (32'(status[1]) << lines[1]);
      read_check(REG_STATUS0, value);
      events = 0;
      events[EV_RB_DONE] = rb_done_event;
      events[EV_PAIR_ISOLATED] = isolated_event;
      events[EV_LOG_NOT_EMPTY] = log_entries.size() != 0;
      read_check(REG_EVENTS, events);
      read_check(REG_INTFAULT, 0);
      read_check(REG_LEVEL0, (32'(lvl[0]) << lines[0]) | (32'(lvl[1]) << lines[1]));
      if (log_entries.size() > 0) begin
        value = {1'b1, 10'h0, 1'b0, 2'h0, 2'(log_entries[0].sev), 6'h0, 10'(log_entries[0].index)};
        read_check(REG_FF_INFO, value);
        read_check(REG_FF_TS_LO, log_entries[0].ts[31:0]);
        read_check(REG_FF_TS_HI, log_entries[0].ts[63:32]);
      end else read_check(REG_FF_INFO, 0);
      if (log_entries.size() > LOG_DEPTH)
        tb_error("testbench: more occurrences than the log holds");
      read_check(REG_LOG_STATUS, 32'(log_entries.size()));
      foreach (log_entries[n]) begin
        value = {1'b1, 10'h0, 1'b0, 2'h0, 2'(log_entries[n].sev), 6'h0, 10'(log_entries[n].index)};
        read_check(REG_LOG_HEAD, value);
        read_check(REG_LOG_HEAD_TS_LO, log_entries[n].ts[31:0]);
        read_check(REG_LOG_HEAD_TS_HI, log_entries[n].ts[63:32]);
        write(REG_LOG_POP, 32'h1);
      end
      read_check(REG_LOG_STATUS, 0);
      read_check(REG_LOG_HEAD, 0);
      log_entries.delete();
    endtask

  endclass

endpackage
