package jf_lsc_tests_pkg;

  import jf_lsc_tb_pkg::*;
  import jf_lsc_ref_pkg::*;

  class jf_lsc_tests;

    virtual jf_lsc_tb_if vif;
    jf_lsc_apb_host host;
    jf_lsc_ref_model model;

    // build parameters
    int LAG;
    int SW;
    int MISC_W;
    int IN_W;
    int STORE_DEPTH;
    int RETIRE_DIST;
    int MAX_READS;
    int CMP_W;
    int NUM_GROUPS;

    `include "jf_tests_common.svh"

    // a write that completes at edge w
    task write_at(longint w, logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      if (vif.clk || edge_num != w - 2) at_edge(w - 2);
      host.write(addr, data, expect_err);
      if (last_done() != w)
        tb_error($sformatf("testbench: write meant for edge %0d completed at %0d", w, last_done()));
    endtask

    // waits until cond() holds, at falling edges, with a limit
    task wait_state(bit [2:0] st, int max_cycles, string what);
      for (int n = 0; n < max_cycles; n++) begin
        if (model.state == st) return;
        tick();
      end
      tb_error($sformatf("%s: state %0d not reached in %0d cycles (model state %0d)", what, st,
                         max_cycles, model.state));
    endtask

    // reset and start-up
    // edge numbers start again after a reset, so faults meant for the last run are cleared
    task reset_block(int low_cycles = 4);
      @(negedge vif.clk);
      fault_clear();
      vif.rst_n = 0;
      tick(low_cycles);
      vif.rst_n = 1;
      at_edge(0);
      @(negedge vif.clk);
    endtask

    function void set_device_view(logic [31:0] base0, logic [31:0] mask0, logic [31:0] base1,
                                  logic [31:0] mask1);
      dev_base[0] = base0;
      dev_mask[0] = mask0;
      dev_base[1] = base1;
      dev_mask[1] = mask1;
    endfunction

    task config_devices();
      wr(LSC_REG_DEV0_BASE, DEV0_BASE);
      wr(LSC_REG_DEV0_MASK, DEV_MASK);
      wr(LSC_REG_DEV1_BASE, DEV1_BASE);
      wr(LSC_REG_DEV1_MASK, DEV_MASK);
      set_device_view(DEV0_BASE, DEV_MASK, DEV1_BASE, DEV_MASK);
    endtask

    // start-up from BOOT_PC, returns once the pair runs
    task start_pair(logic [31:0] boot);
      wr(LSC_REG_BOOT_PC, boot);
      wr(LSC_REG_CTRL, 32'h1);
      wait_state(ST_RUN, 4 * SW + 200, "start-up");
    endtask

    // behavioral Jackfish-FCU: a rollback handshake for each rise of mismatch_o
    bit fcu_auto = 0;
    bit fcu_busy = 0;
    int unsigned fcu_rollbacks = 0;
    int unsigned fcu_limit = 1000;
    int unsigned fcu_latency_min = 2;
    int unsigned fcu_latency_max = 12;
    int unsigned fcu_isolations = 0;
    bit fcu_reset_pending = 0;

    function int unsigned draw(int unsigned lo, int unsigned hi);
      return hi > lo ? $urandom_range(hi, lo) : lo;
    endfunction

    // one four-phase handshake, ok is 0 when rb_ack_o did not answer
    task fcu_handshake(output bit ok, input int max_cycles = 4000);
      int n;
      ok = 0;
      if (vif.clk) @(negedge vif.clk);
      vif.rb_req = 1;
      for (n = 0; n < max_cycles && !vif.rb_ack; n++) tick();
      if (!vif.rb_ack) begin
        tb_error($sformatf("fcu: rb_ack_o not raised in %0d cycles", max_cycles));
        vif.rb_req = 0;
        return;
      end
      tick(draw(fcu_latency_min, fcu_latency_max));
      vif.rb_req = 0;
      for (n = 0; n < 50 && vif.rb_ack; n++) tick();
      if (vif.rb_ack) tb_error("fcu: rb_ack_o stayed high after rb_req_i fell");
      ok = 1;
      fcu_rollbacks++;
    endtask

    task fcu_rollback();
      bit ok;
      fcu_busy = 1;
      fcu_handshake(ok);
      fcu_busy = 0;
    endtask

    task fcu_run();
      bit ok;
      forever begin
        @(negedge vif.clk);
        if (!fcu_auto || fcu_busy || !vif.mismatch) continue;
        fcu_busy = 1;
        tick(draw(fcu_latency_min, fcu_latency_max));
        if (fcu_rollbacks >= fcu_limit) begin
          vif.pair_isolate = 1;
          fcu_isolations++;
        end else fcu_handshake(ok);
        fcu_busy = 0;
      end
    endtask

    // per-edge observation for the tests, after the model took the edge
    longint unsigned m_accepts = 0;
    longint unsigned sys_write_accepts = 0;
    longint unsigned sys_read_accepts = 0;
    longint unsigned ready_cycles = 0;
    longint unsigned wasted_ready = 0;
    longint unsigned idle_port = 0;
    longint unsigned observed_edges = 0;
    longint mismatch_rise_edge = -1000;
    longint rb_ack_rise_edge = -1000;
    longint sys_device_read_edge = -1000;
    bit last_mismatch = 0;
    bit last_rb_ack = 0;
    longint accept_edges[$];
    longint write_edges[$];
    longint read_edges[$];

    function void edge_hook(sample_t s);
      longint e;
      e = edge_num + 1;
      observed_edges++;
      if (s.m_vec[CMP_REQ_VALID] && s.m_req_ready) begin
        m_accepts++;
        accept_edges.push_back(e);
      end
      if (s.sys_req_valid && s.sys_req_ready) begin
        if (s.sys_req_write) begin
          sys_write_accepts++;
          write_edges.push_back(e);
        end else begin
          sys_read_accepts++;
          read_edges.push_back(e);
        end
        if (!s.sys_req_write && is_device(s.sys_req_addr)) sys_device_read_edge = e;
      end
      if (s.sys_req_ready) ready_cycles++;
      if (s.sys_req_ready && !s.sys_req_valid && model.released_waiting(e - 2)) wasted_ready++;
      if (!s.sys_req_valid && (model.released_waiting(e - 2) || model.read_waiting(e - 2))) idle_port++;
      if (s.mismatch && !last_mismatch) mismatch_rise_edge = e - 1;
      if (s.rb_ack && !last_rb_ack) rb_ack_rise_edge = e - 1;
      last_mismatch = s.mismatch;
      last_rb_ack = s.rb_ack;
      meet_hook(s);
    endfunction

    function void clear_counters();
      m_accepts = 0;
      sys_write_accepts = 0;
      sys_read_accepts = 0;
      ready_cycles = 0;
      wasted_ready = 0;
      idle_port = 0;
      observed_edges = 0;
    endfunction

    `include "jf_lsc_tests_prog.svh"
    `include "jf_lsc_tests_basic.svh"
    `include "jf_lsc_tests_fault.svh"
    `include "jf_lsc_tests_rate.svh"
    `include "jf_lsc_tests_meet.svh"
    `include "jf_lsc_tests_upset.svh"
    `include "jf_lsc_tests_cover.svh"
    `include "jf_lsc_tests_wait.svh"
    `include "jf_lsc_tests_guard.svh"
    `include "jf_lsc_tests_covered.svh"
    `include "jf_lsc_tests_control.svh"
    `include "jf_lsc_tests_sync.svh"

    task finish_test();
      if (finished) return;
      finished = 1;
      vif.rb_req = 0;
      report_result($sformatf(
                    "%s: %0d cycles, %0d scoreboard compares, %0d checks, %0d commits, %0d APB transfers, %0d system port loads predicted, %0d writes passed over",
                    test_name,
                    cycle_count,
                    compares,
                    model.checks_made,
                    model.commits,
                    host.transfers,
                    model.port_loads_checked,
                    model.writes_lost
                    ));
    endtask

    function new(virtual jf_lsc_tb_if vif, jf_lsc_apb_host host, jf_lsc_ref_model model, int lag,
                 int state_words, int misc_w, int in_w, int store_depth, int retire_dist,
                 int max_reads);
      this.vif = vif;
      this.host = host;
      this.model = model;
      LAG = lag;
      SW = state_words;
      MISC_W = misc_w;
      IN_W = in_w;
      STORE_DEPTH = store_depth;
      RETIRE_DIST = retire_dist;
      MAX_READS = max_reads;
      CMP_W = CMP_MISC_LSB + misc_w;
      NUM_GROUPS = (CMP_W + GROUP_W - 1) / GROUP_W;
    endfunction

    task main();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      process::self().srandom(seed);
      memory_seed = mix32(seed);
      #1;
      $display("test %s seed %0d LAG %0d STATE_WORDS %0d MISC_W %0d IN_W %0d STORE_DEPTH %0d RETIRE_DIST %0d MAX_READS %0d",
               test_name, seed, LAG, SW, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST, MAX_READS);
      fork
        fcu_run();
      join_none
      run_test(test_name);
      finish_test();
    endtask

    task run_test(string name);
      case (name)
        "startup_boot_pc": test_startup_boot_pc();
        "registers": test_registers();
        "register_rules": test_register_rules();
        "selftest_pass": test_selftest(0);
        "selftest_fail": test_selftest(1);
        "program_fault_free": test_program(0);
        "program_backpressure": test_program(1);
        "program_interrupts": test_program_interrupts();
        "detection": test_detection();
        "recovery_register": test_recovery(0);
        "recovery_output": test_recovery(1);
        "recovery_retire": test_recovery(2);
        "recovery_recurring": test_recovery_recurring();
        "rollback_requests": test_rollback_requests();
        "rollback_device_read": test_rollback_device_read();
        "replay_interrupt": test_replay_interrupt();
        "restore_time": test_restore_time();
        "isolate": test_isolate();
        "throughput_writes": test_throughput_writes();
        "throughput_reads": test_throughput_reads();
        "reset_alone": test_reset_alone();
        "reset_mid_traffic": test_reset_mid_traffic();
        "reset_first_cycle": test_reset_first_cycle();
        "fcu_reset_alone": test_fcu_reset_alone();
        "scrub_commit_race": test_scrub_commit_race();
        "mismatch_on_rb_req_edge": test_mismatch_on_rb_req_edge();
        "device_read_stop_sweep": test_device_read_stop_sweep();
        "store_full_same_word": test_store_full_same_word();
        "isolate_during_restore": test_isolate_during_restore();
        "selftest_while_running": test_selftest_while_running();
        "ecc_scrub_correct": test_ecc_scrub_correct();
        "ecc_restore_correct": test_ecc_restore_correct();
        "ecc_every_bit": test_ecc_every_bit();
        "ecc_pc_correct": test_ecc_pc_correct();
        "ecc_scrub_cancel": test_ecc_scrub_cancel();
        "ecc_scrub_fatal": test_ecc_scrub_fatal();
        "ecc_restore_fatal": test_ecc_restore_fatal();
        "ecc_pc_fatal": test_ecc_pc_fatal();
        "queue_parity_fatal": test_queue_parity_fatal();
        "state_parity_fatal": test_state_parity_fatal();
        "replay_address_fatal": test_replay_address_fatal();
        "fatal_while_isolated": test_fatal_while_isolated();
        "isolate_states": test_isolate_states();
        "syndrome_clear_capture": test_syndrome_clear_capture();
        "write_wait_reads": test_write_wait_reads();
        "queue_control_fatal": test_queue_control_fatal();
        "request_parity_fatal": test_request_parity_fatal();
        "port_parity_fatal": test_port_parity_fatal();
        "read_parity_fatal": test_read_parity_fatal();
        "config_parity_fatal": test_config_parity_fatal();
        "restore_parity_fatal": test_restore_parity_fatal();
        "control_parity_fatal": test_control_parity_fatal();
        "control_flop_fatal": test_control_flop_fatal();
        "reset_sync_chains": test_reset_sync_chains();
        "reset_sync_release": test_reset_sync_release();
        "reset_pulse": test_reset_pulse();
        "compare_covered_upsets": test_compare_covered_upsets();
        "safe_control_fatal": test_safe_control_fatal();
        "freeze_copy_fatal": test_freeze_copy_fatal();
        "write_error_fatal": test_write_error_fatal();
        "selftest_control_fatal": test_selftest_control_fatal();
        "apb_flop_fatal": test_apb_flop_fatal();
        "command_flop_fatal": test_command_flop_fatal();
        "flags_behind_fatal": test_flags_behind_fatal();
        "port_upset_accepted": test_port_upset_accepted();
        "request_read_held": test_request_read_held();
        "control_outputs_fatal": test_control_outputs_fatal();
        "sync_rb_pulse_late": test_sync_rb_pulse_late();
        "sync_isolate_pulse_late": test_sync_isolate_pulse_late();
        "sync_handshake_late": test_sync_handshake_late();
        "sync_chains_apart": test_sync_chains_apart();
        default: tb_error($sformatf("unknown test '%s'", name));
      endcase
    endtask

  endclass

endpackage
