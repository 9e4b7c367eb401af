package jf_tests_pkg;

  import jf_tb_pkg::*;
  import jf_ref_pkg::jf_ref_model;

  class jf_tests;

    virtual jf_tb_if vif;
    jf_apb_host host;
    jf_ref_model model;

    // build parameters
    int NUM_FAULTS;
    int NUM_PAIRS;
    int LOG_DEPTH;
    int STATUS_WORDS;
    int INT_BASE;

    typedef struct {
      int index;
      int sev;
      bit esc;
      longint ts;
    } entry_t;

    entry_t log_seen[$];
    bit traffic_on = 0;
    int unsigned traffic_ops = 0;

    `include "jf_tests_common.svh"

    // fault lines, driven at a falling edge
    function void line(int i, bit value);
      vif.stim_fault[i] = value;
    endfunction

    task pulse(int i, int width = 1);
      if (vif.clk) @(negedge vif.clk);
      line(i, 1);
      tick(width);
      line(i, 0);
    endtask

    function void lines_all(bit value);
      for (int i = 0; i < NUM_FAULTS; i++) vif.stim_fault[i] = value;
    endfunction

    task host_gaps(int unsigned lo, int unsigned hi);
      host.set_gaps(lo, hi);
    endtask

    // a write that completes at edge w
    task write_at(longint w, logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      int unsigned lo, hi;
      lo = host.gap_min;
      hi = host.gap_max;
      host_gaps(0, 0);
      if (vif.clk || edge_num != w - 2) at_edge(w - 2);
      host.write(addr, data, expect_err);
      host_gaps(lo, hi);
      if (last_done() != w)
        tb_error($sformatf("testbench: write meant for edge %0d completed at %0d", w, last_done()));
    endtask

    task set_policy(int i, bit [1:0] sev, int pair = 0, int profile = 0, int filter = 0,
                    bit level = 0);
      wr(REG_POLICY0 + 12'(4 * i), policy_word(sev, pair, profile, filter, level));
    endtask

    task set_all_policies(bit [1:0] sev, int filter = 0, bit level = 0);
      for (int i = 0; i < NUM_FAULTS; i++) set_policy(i, sev, i % NUM_PAIRS, 0, filter, level);
    endtask

    task unlock();
      wr(REG_KEY, KEY_FIRST);
      wr(REG_KEY, KEY_SECOND);
    endtask

    task clear_events();
      wr(REG_EVENTS, 32'h1FF);
    endtask

    task clear_status();
      for (int k = 0; k < STATUS_WORDS; k++) wr(REG_STATUS0 + 12'(4 * k), 32'hFFFF_FFFF);
    endtask

    task read_state(output logic [31:0] state);
      rd(REG_STATE, state);
    endtask

    function int pair_state_of(logic [31:0] word, int p);
      return int'(word[4*p+:3]);
    endfunction

    // pin
    task wait_pin(bit level, int max_cycles, string what);
      for (int n = 0; n < max_cycles; n++) begin
        if (vif.err_out_n == level) return;
        tick();
      end
      if (vif.err_out_n != level)
        tb_error($sformatf("%s: pin not %0d after %0d cycles", what, level, max_cycles));
    endtask

    task expect_pin_stays(bit level, int cycles, string what);
      for (int n = 0; n < cycles; n++) begin
        if (vif.err_out_n != level) begin
          tb_error($sformatf("%s: pin left %0d after %0d cycles", what, level, n));
          return;
        end
        tick();
      end
    endtask

    task release_pin(string what, int max_cycles = 300);
      wr(REG_ERR_RELEASE, 0);
      wait_pin(1, max_cycles, what);
    endtask

    // reset and start-up
    task reset_block(int low_cycles = 4);
      @(negedge vif.clk);
      vif.tb_rst_n = 0;
      tick(low_cycles);
      vif.tb_rst_n = 1;
      at_edge(0);
      @(negedge vif.clk);
    endtask

    task bring_up(bit do_release = 1);
      reset_block(4);
      if (do_release) release_pin("release after reset");
    endtask

    // event log
    // an entry read across a reset is dropped without a pop
    task pop_entry(output bit valid, output entry_t entry);
      logic [31:0] head, low, high;
      int unsigned resets;
      resets = reset_count;
      rd(REG_LOG_HEAD, head);
      valid = head[ENTRY_VALID_BIT];
      entry.index = int'(head[ENTRY_INDEX_LSB+:INDEX_W]);
      entry.sev = int'(head[ENTRY_SEV_LSB+:SEV_W]);
      entry.esc = head[ENTRY_ESC_BIT];
      entry.ts = 0;
      if (reset_count != resets) begin
        valid = 0;
        return;
      end
      if (!valid) begin
        if (head != 0) tb_error($sformatf("LOG_HEAD 0x%08h without valid bit", head));
        return;
      end
      rd(REG_LOG_HEAD_TS_LO, low);
      if (reset_count == resets) rd(REG_LOG_HEAD_TS_HI, high);
      if (reset_count == resets) wr(REG_LOG_POP, 0);
      if (reset_count != resets) begin
        valid = 0;
        return;
      end
      entry.ts = longint'({high, low});
      log_seen.push_back(entry);
      log_popped++;
    endtask

    task drain_log();
      bit valid;
      entry_t entry;
      do pop_entry(valid, entry); while (valid);
    endtask

    // entries in timestamp order, rising index within one timestamp
    function void check_log_order();
      for (int k = 1; k < log_seen.size(); k++) begin
        if (log_seen[k].ts < log_seen[k-1].ts ||
          (log_seen[k].ts == log_seen[k-1].ts && log_seen[k].index <= log_seen[k-1].index))
          tb_error($sformatf(
                   "log order: entry %0d (index %0d ts %0d) after entry (index %0d ts %0d)",
                   k,
                   log_seen[k].index,
                   log_seen[k].ts,
                   log_seen[k-1].index,
                   log_seen[k-1].ts
                   ));
      end
    endfunction

    function int find_entry(int index, longint ts);
      foreach (log_seen[k]) if (log_seen[k].index == index && log_seen[k].ts == ts) return k;
      return -1;
    endfunction

    task expect_entry(int index, longint ts, int sev, bit esc, string what);
      int k;
      k = find_entry(index, ts);
      if (k < 0) tb_error($sformatf("%s: no log entry for fault %0d at %0d", what, index, ts));
      else begin
        if (log_seen[k].sev != sev)
          tb_error($sformatf(
                   "%s: fault %0d logged with severity %0d, expected %0d",
                   what,
                   index,
                   log_seen[k].sev,
                   sev
                   ));
        if (log_seen[k].esc != esc)
          tb_error($sformatf(
                   "%s: fault %0d logged with escalated %0d, expected %0d",
                   what,
                   index,
                   log_seen[k].esc,
                   esc
                   ));
      end
    endtask

    task read_overflow(output logic [31:0] count);
      rd(REG_LOG_OVERFLOW, count);
    endtask

    // every occurrence is logged or counted, and the block agrees with the model
    task audit_log(longint expected = -1, int settle = -1);
      logic [31:0] overflow;
      longint unsigned occurrences, entries, counted;
      tick(settle >= 0 ? settle : 2 * NUM_FAULTS + 64);
      drain_log();
      read_overflow(overflow);
      occurrences = model.occurrences_total - snap_occ;
      entries = model.entries_written - snap_entries;
      counted = model.overflow_total - snap_overflow;
      check_eq("log audit: entries read back vs model entries written", entries, log_popped);
      if (!overflow_cleared)
        check_eq("log audit: LOG_OVERFLOW vs model overflow", counted,
                 log_overflow_read + overflow);
      check_eq("log audit: model occurrences vs logged plus overflow", occurrences,
               entries + counted);
      if (expected >= 0) begin
        check_eq("log audit: occurrences made by the stimulus vs model", expected, occurrences);
        if (!overflow_cleared)
          check_eq("log audit: occurrences made by the stimulus vs read back", expected,
                   log_popped + log_overflow_read + overflow);
      end
      measures.push_back($sformatf(
                         "log audit: %0d occurrences, %0d read from the log, %0d counted in LOG_OVERFLOW",
                         occurrences,
                         log_popped,
                         log_overflow_read + overflow
                         ));
    endtask

    // harmless back-to-back traffic beside a test
    task traffic();
      logic [31:0] data;
      int unsigned pick;
      while (traffic_on) begin
        pick = $urandom_range(7, 0);
        case (pick)
          0: rd(REG_STATE, data);
          1: rd(REG_STATUS0 + 12'(4 * $urandom_range(STATUS_WORDS - 1, 0)), data);
          2: rd(REG_LEVEL0, data);
          3: rd(REG_EVENTS, data);
          4: wr(REG_EVENTS, 32'h1FF);
          5: rd(REG_PAIR_STATE, data);
          6: rd(REG_ID, data);
          default: rd(REG_LOG_STATUS, data);
        endcase
        traffic_ops++;
      end
    endtask

    task start_traffic();
      traffic_on = 1;
      fork
        traffic();
      join_none
    endtask

    task stop_traffic();
      traffic_on = 0;
      while (host.busy) tick();
      tick(2);
    endtask

    task finish_test();
      if (finished) return;
      finished = 1;
      measure($sformatf(
              "pin releases checked by the monitor: %0d, monitor acknowledges: %0d",
              pmic_releases,
              pmic_acks
              ));
      report_result($sformatf(
                    "%s: %0d cycles, %0d scoreboard compares, %0d APB transfers",
                    test_name,
                    cycle_count,
                    compares,
                    host.transfers
                    ));
    endtask

    function new(virtual jf_tb_if vif, jf_apb_host host, jf_ref_model model, int num_faults,
                 int num_pairs, int log_depth);
      this.vif = vif;
      this.host = host;
      this.model = model;
      NUM_FAULTS = num_faults;
      NUM_PAIRS = num_pairs;
      LOG_DEPTH = log_depth;
      STATUS_WORDS = (num_faults + 31) / 32;
      INT_BASE = num_faults;
    endfunction

    `include "jf_tests_regs.svh"
    `include "jf_tests_fault.svh"
    `include "jf_tests_pin.svh"
    `include "jf_tests_pair.svh"
    `include "jf_tests_log.svh"
    `include "jf_tests_random.svh"
    `include "jf_tests_core.svh"
    // the parity tests deposit into named flops, which a netlist does not keep
`ifndef JF_GATE_LEVEL
    `include "jf_tests_parity.svh"
    `include "jf_tests_gaps.svh"
    `include "jf_tests_upsets.svh"
`endif
    `include "jf_tests_cover.svh"
    // the synchronizer tests force named flops as well
`ifndef JF_GATE_LEVEL
    `include "jf_tests_sync.svh"
    `include "jf_tests_reset.svh"
`endif

    task main();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      process::self().srandom(seed);
      fork
        forever begin
          @(negedge vif.rst_n);
          log_seen.delete();
        end
      join_none
      #1;
      $display("test %s seed %0d NUM_FAULTS %0d NUM_PAIRS %0d LOG_DEPTH %0d", test_name, seed,
               NUM_FAULTS, NUM_PAIRS, LOG_DEPTH);
      run_test(test_name);
      finish_test();
    endtask

    task run_test(string name);
      case (name)
        "reset_values": test_reset_values();
        "apb_rejects": test_apb_rejects();
        "lock_key": test_lock_key();
        "reset_mid_traffic": test_reset_mid_traffic();
        "fatal_latency_l0": test_fatal_latency(0);
        "fatal_latency_l15": test_fatal_latency(15);
        "fatal_during_rollbacks": test_fatal_during_rollbacks();
        "status_clear_collision": test_status_clear_collision();
        "unmask_high_line": test_unmask_high_line();
        "escalation_leak": test_escalation_leak();
        "level_escalation_held": test_level_escalation_held();
        "alarm_ack_expiry": test_alarm_ack_expiry();
        "alarm_pending": test_alarm_pending();
        "held_fatal_release": test_held_fatal_release();
        "release_fatal_collision": test_release_fatal_collision();
        "release_alarm_collision": test_release_alarm_collision();
        "release_nospare_collision": test_release_nospare_collision();
        "release_parity_error": test_release_parity_error();
        "mismatch_selftest": test_mismatch_selftest();
        "mismatch_reassert_ack": test_mismatch_reassert_ack();
        "toggle_min_from_start": test_toggle_min_from_start();
        "release_while_released": test_release_while_released();
        "timers_min": test_timers_min();
        "timers_max": test_timers_max();
        "rst_handshake": test_rst_handshake();
        "rst_ack_never": test_rst_ack_never();
        "rst_ack_stuck_reset": test_rst_ack_stuck_reset();
        "rollback_recurrence": test_rollback_recurrence();
        "retry_limit_1": test_retry_limit(1);
        "retry_limit_7": test_retry_limit(7);
        "spares_0": test_spares(0);
        "spares_max": test_spares(NUM_PAIRS - 1);
        "two_pairs_permanent": test_two_pairs_permanent();
        "rb_ack_never": test_rb_ack_never();
        "rb_ack_stuck_reset": test_rb_ack_stuck_reset();
        "level_recoverable_filter15": test_level_recoverable_filter15();
        "log_all_lines": test_log_all_lines();
        "log_bursts": test_log_bursts();
        "log_queue_full_writes": test_log_queue_full_writes();
        "random_mix_a": test_random_mix(0);
        "random_mix_b": test_random_mix(1);
        "random_mix_c": test_random_mix(2);
        // core upsets and pin settings
        "err_ack_held_reset": test_err_ack_held_reset();
        "err_cfg_write_release": test_err_cfg_write_release();
        "core_copy_upset": test_core_copy_upset();
`ifndef JF_GATE_LEVEL
        // parity in each protected group
        "parity_cfg_word": test_parity_cfg_word();
        "parity_selftest": test_parity_selftest();
        "parity_fault_state": test_parity_fault_state();
        "parity_request_word": test_parity_request_word();
        "parity_pair_state": test_parity_pair_state();
        "parity_log_queue": test_parity_log_queue();
        "parity_log_overflow": test_parity_log_overflow();
        "parity_log_idle": test_parity_log_idle();
        "parity_log_store": test_parity_log_store();
        "parity_leak_counter": test_parity_leak_counter();
        "parity_log_levels": test_parity_log_levels();
        "vote_timestamp": test_vote_timestamp();
        "vote_ack_flags": test_vote_ack_flags();
        "detector_flops": test_detector_flops();
        // upset groups with their own live times
        "pair_state_unused": test_pair_state_unused();
        "parity_pair_every": test_parity_pair_every();
        "parity_log_places": test_parity_log_places();
        "parity_log_control": test_parity_log_control();
        "parity_log_overflow_pipe": test_parity_log_overflow_pipe();
        "parity_first_fault": test_parity_first_fault();
        "parity_regs_flops": test_parity_regs_flops();
        // upsets inside transfers and on busy control words
        "upset_queue_queued": test_upset_queue_queued();
        "upset_log_busy": test_upset_log_busy();
        "upset_apb_transfer": test_upset_apb_transfer();
        "upset_read_select": test_upset_read_select();
        "upset_key_command": test_upset_key_command();
        "upset_first_fault_ts": test_upset_first_fault_ts();
`endif
        // cover points
        "cover_rb_complete_timeout": test_cover_rb_complete_timeout();
        "cover_window_end_occurrence": test_cover_window_end_occurrence();
        "cover_reload_release": test_cover_reload_release();
        "cover_ignore_at_classification": test_cover_ignore_at_classification();
        "cover_alarm_ack_interrupt": test_cover_alarm_ack_interrupt();
        "cover_intfault_clear_live": test_cover_intfault_clear_live();
        "cover_first_fault_clear": test_cover_first_fault_clear();
        "cover_rst_wait_low": test_cover_rst_wait_low();
`ifndef JF_GATE_LEVEL
        // synchronizer upsets and skew
        "sync_line_upset": test_sync_line_upset(0);
        "sync_line_upset_high": test_sync_line_upset(1);
        "sync_err_ack_upset": test_sync_err_ack_upset();
        "sync_rst_ack_upset": test_sync_rst_ack_upset();
        "sync_rb_ack_upset": test_sync_rb_ack_upset();
        "sync_edge_skew": test_sync_edge_skew();
        "sync_line_pulse_lag": test_sync_line_pulse_lag();
        "sync_ack_pulse_lag": test_sync_ack_pulse_lag();
        // reset synchronizer chains
        "rst_chain_upset": test_rst_chain_upset();
        "rst_short_pulse": test_rst_short_pulse();
        "rst_release_skew": test_rst_release_skew();
`endif
        default: tb_error($sformatf("unknown test '%s'", name));
      endcase
    endtask

  endclass

endpackage

`ifndef JF_GATE_LEVEL
// Flops inside generate blocks that differ between builds, reached from the tests through
// this module so that every build elaborates only its own paths.
module jf_tests_upset_access #(
    parameter int NUM_PAIRS = 8,
    parameter int LOG_DEPTH = 32
) ();

  // pair sequencer flops, selected by pair_index and field and flipped by mask
  int pair_index;
  int pair_field;
  bit [23:0] pair_mask;
  event pair_flip;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    always @(pair_flip) begin
      if (pair_index == p) begin
        case (pair_field)
          0: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.state_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.state_q ^ pair_mask[2:0];
          1: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.attempt_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.attempt_q ^ pair_mask[2:0];
          2: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.recur_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.recur_q ^ pair_mask[0];
          3: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.ht_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.ht_q ^ pair_mask;
          4: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.wt_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.wt_q ^ pair_mask;
          5: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.req_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.req_q ^ pair_mask[0];
          6: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.isolate_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.isolate_q ^ pair_mask[0];
          default: $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.parity_q <=
              $root.jf_tb_top.dut.u_rollback.gen_pair[p].u_pair.parity_q ^ pair_mask[0];
        endcase
      end
    end
  end

  // log store words and the store read register
  if (LOG_DEPTH == 64) begin : g_store
    task automatic flip_word(int word, int bit_index);
      int slice_bit = bit_index % 64;
      if (bit_index < 64)
        $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[0].u_macro.mem[word][slice_bit] <=
            !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[0].u_macro.mem[word][slice_bit];
      else
        $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[1].u_macro.mem[word][slice_bit] <=
            !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[1].u_macro.mem[word][slice_bit];
    endtask

    task automatic flip_read(int bit_index);
      int slice_bit = bit_index % 64;
      if (bit_index < 64)
        $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[0].u_macro.rdata_out[slice_bit] <=
            !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[0].u_macro.rdata_out[slice_bit];
      else
        $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[1].u_macro.rdata_out[slice_bit] <=
            !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_macro.g_slice[1].u_macro.rdata_out[slice_bit];
    endtask
  end else begin : g_store
    task automatic flip_word(int word, int bit_index);
      $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_flops.mem_q[word][bit_index] <=
          !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_flops.mem_q[word][bit_index];
    endtask

    task automatic flip_read(int bit_index);
      $root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_flops.rd_data_q[bit_index] <=
          !$root.jf_tb_top.dut.u_log.u_fifo.u_ram.g_flops.rd_data_q[bit_index];
    endtask
  end

endmodule

bind jf_tb_top jf_tests_upset_access #(
    .NUM_PAIRS(NUM_PAIRS),
    .LOG_DEPTH(LOG_DEPTH)
) u_upset_access ();
`endif
