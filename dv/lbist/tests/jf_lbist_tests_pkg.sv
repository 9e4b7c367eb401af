package jf_lbist_tests_pkg;

  // edges are longint and counts int, compared freely
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  import jf_lbist_tb_pkg::*;
  import jf_lbist_ref_pkg::*;

  // fixed cycles of a session
  localparam int ACK_TO_SETUP = 4;  // acknowledge driven after edge m, SETUP entered at edge m + 4
  localparam int OUTCOME_FIXED = 2;  // COMPARE to the outcome edge
  localparam int CUT_RESET_PULSES = 16;
  localparam int CONTROL_LAG = 1;  // test mode, isolation and scan enable follow the state an edge later
  localparam int BOOT_LAST_PULSE = 16;  // edges counted from the first edge out of reset
  localparam int BOOT_ISO_EDGE = 17;
  localparam int BOOT_SETTLE = 15;
  localparam int BOOT_EDGE0 = 3;  // rst_n raised after edge a, edge 0 is a + 3

  // one CUT pulse outside functional mode
  typedef struct {
    longint edge_num;
    bit scan_en;
    bit test_mode;
    bit iso;
    bit cut_rst_n;
  } pulse_t;

  // what a session is expected to do
  typedef struct {
    bit wrong_signature;
    bit use_signature;
    logic [63:0] signature;
    bit x_enable;
    bit skip_timing;
    bit pulse_upset;  // one CUT pulse added or removed at upset_pulse_edge
    bit upset_fail;  // FAIL with a signature that the model does not predict
  } session_opt_t;

  // edges seen at the ports during one session
  typedef struct {
    longint start_done;
    longint req_rise;
    longint ack_rise;
    longint setup;
    longint reset;
    longint iso_fall;
    longint cut_rst_rise;
    longint req_fall;
    longint fail_rise;
    bit [2:0] outcome;
    logic [63:0] misr;
  } session_t;

  class jf_lbist_tests;

    virtual jf_lbist_tb_if vif;
    jf_lbist_apb_host host;
    jf_lbist_system system;
    jf_lbist_ref_model model;

    int NUM_CHAINS;
    int CHAIN_LEN_W;
    int PATTERN_W;
    int MISR_W;
    int MAX_CHAIN_LEN;

    string test_name = "";
    int unsigned seed = 1;
    bit finished = 0;
    string measures[$];
    int unsigned sessions = 0;
    int unsigned checks = 0;

    // port events, each the edge after which the new value shows
    longint ev_req_rise[$];
    longint ev_req_fall[$];
    longint ev_tm_rise[$];
    longint ev_tm_fall[$];
    longint ev_se_rise[$];
    longint ev_se_fall[$];
    longint ev_iso_rise[$];
    longint ev_iso_fall[$];
    longint ev_crst_fall[$];
    longint ev_crst_rise[$];
    longint ev_fail_rise[$];
    longint ev_fail_fall[$];
    longint ev_timeout_rise[$];
    longint ev_timeout_fall[$];
    longint ev_error_rise[$];
    longint ev_error_fall[$];
    longint ev_irq_rise[$];
    pulse_t pulses[$];
    longint missing_functional = 0;
    bit last_sig[10];
    bit mon_pulse = 0;

    function new(virtual jf_lbist_tb_if vif, jf_lbist_apb_host host, jf_lbist_system system,
                 jf_lbist_ref_model model, int num_chains, int chain_len_w, int pattern_w);
      this.vif = vif;
      this.host = host;
      this.system = system;
      this.model = model;
      NUM_CHAINS = num_chains;
      CHAIN_LEN_W = chain_len_w;
      PATTERN_W = pattern_w;
      MISR_W = num_chains == 64 ? 64 : 32;
      MAX_CHAIN_LEN = (1 << chain_len_w) - 1;
    endfunction

    // basic timing
    task tick(int n = 1);
      repeat (n) @(negedge vif.clk);
    endtask

    // returns at the falling edge after edge e
    task after_edge(longint e);
      if (cycle > e) begin
        tb_error($sformatf("testbench: edge %0d already passed (now %0d)", e, cycle));
        return;
      end
      while (cycle < e || vif.clk) @(negedge vif.clk);
    endtask

    // register access
    task wr(logic [11:0] addr, logic [31:0] data);
      bit err;
      err = model.write(addr, data);
      host.write(addr, data, err);
    endtask

    task rd_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF);
      host.read_check(addr, expected, mask);
      checks++;
    endtask

    task rd(logic [11:0] addr, output logic [31:0] data);
      host.read(addr, data, 0);
    endtask

    // a write that completes at edge w, started at the falling edge after w - 2
    task write_at(longint w, logic [11:0] addr, logic [31:0] data, bit expect_err = 0);
      after_edge(w - 2);
      host.set_gaps(0, 0);
      host.write(addr, data, expect_err);
      if (host.last_done != w)
        tb_error($sformatf("testbench: write meant for edge %0d completed at %0d", w, host.last_done));
    endtask

    function void measure(string text);
      measures.push_back(text);
    endfunction

    function void expect_eq(string what, longint expected, longint seen);
      checks++;
      if (expected != seen) tb_error($sformatf("%s: expected %0d seen %0d", what, expected, seen));
    endfunction

    function void expect_true(string what, bit cond);
      checks++;
      if (!cond) tb_error(what);
    endfunction

    // port monitor, one call per falling edge
    function void monitor();
      bit now[10];
      longint n;
      n = cycle;
      now = '{vif.test_req, vif.cut_test_mode, vif.cut_scan_en, vif.cut_iso, vif.cut_rst_n, vif.fail,
              vif.timeout, vif.error, vif.irq, vif.test_ack};
      if (now[0] && !last_sig[0]) ev_req_rise.push_back(n);
      if (!now[0] && last_sig[0]) ev_req_fall.push_back(n);
      if (now[1] && !last_sig[1]) ev_tm_rise.push_back(n);
      if (!now[1] && last_sig[1]) ev_tm_fall.push_back(n);
      if (now[2] && !last_sig[2]) ev_se_rise.push_back(n);
      if (!now[2] && last_sig[2]) ev_se_fall.push_back(n);
      if (now[3] && !last_sig[3]) ev_iso_rise.push_back(n);
      if (!now[3] && last_sig[3]) ev_iso_fall.push_back(n);
      if (!now[4] && last_sig[4]) ev_crst_fall.push_back(n);
      if (now[4] && !last_sig[4]) ev_crst_rise.push_back(n);
      if (now[5] && !last_sig[5]) ev_fail_rise.push_back(n);
      if (!now[5] && last_sig[5]) ev_fail_fall.push_back(n);
      if (now[6] && !last_sig[6]) ev_timeout_rise.push_back(n);
      if (!now[6] && last_sig[6]) ev_timeout_fall.push_back(n);
      if (now[7] && !last_sig[7]) ev_error_rise.push_back(n);
      if (!now[7] && last_sig[7]) ev_error_fall.push_back(n);
      if (now[8] && !last_sig[8]) ev_irq_rise.push_back(n);
      if (mon_pulse) begin
        pulse_t p;
        p.edge_num = n;
        p.scan_en = last_sig[2];
        p.test_mode = last_sig[1];
        p.iso = last_sig[3];
        p.cut_rst_n = last_sig[4];
        if (p.scan_en || p.test_mode || p.iso || !p.cut_rst_n) pulses.push_back(p);
      end
      mon_pulse = 0;
      last_sig = now;
    endfunction

    function void clear_events();
      ev_req_rise.delete();
      ev_req_fall.delete();
      ev_tm_rise.delete();
      ev_tm_fall.delete();
      ev_se_rise.delete();
      ev_se_fall.delete();
      ev_iso_rise.delete();
      ev_iso_fall.delete();
      ev_crst_fall.delete();
      ev_crst_rise.delete();
      ev_fail_rise.delete();
      ev_fail_fall.delete();
      ev_timeout_rise.delete();
      ev_timeout_fall.delete();
      ev_error_rise.delete();
      ev_error_fall.delete();
      ev_irq_rise.delete();
      pulses.delete();
    endfunction

    function longint first_after(ref longint q[$], input longint from);
      foreach (q[k]) if (q[k] >= from) return q[k];
      return -1;
    endfunction

    function int count_between(ref longint q[$], input longint from, input longint to);
      int n;
      n = 0;
      foreach (q[k]) if (q[k] >= from && q[k] <= to) n++;
      return n;
    endfunction

    `include "jf_lbist_tests_session.svh"
    `include "jf_lbist_tests_basic.svh"
    `include "jf_lbist_tests_detect.svh"
    `include "jf_lbist_tests_meet.svh"
    `include "jf_lbist_tests_reset.svh"
    `include "jf_lbist_tests_collide.svh"
    `include "jf_lbist_tests_upset.svh"
    `include "jf_lbist_tests_cover.svh"
    `include "jf_lbist_tests_late_chain.svh"
    `include "jf_lbist_tests_stop.svh"

    task report_result();
      if (finished) return;
      finished = 1;
      foreach (measures[k]) $display("MEASURE %s: %s", test_name, measures[k]);
      $display("%s: %0d cycles, %0d sessions, %0d checks, %0d APB transfers, %0d CUT pulses checked",
               test_name, cycle, sessions, checks, host.transfers, chk_pulses);
      if (checks == 0) tb_error("the test checked nothing");
      if (error_count == 0) begin
        $display("PASS %s", test_name);
        $finish;
      end else begin
        $display("FAIL %s (%0d errors)", test_name, error_count);
        $fatal(1, "test failed");
      end
    endtask

    task main();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      process::self().srandom(seed);
      $display("test %s seed %0d NUM_CHAINS %0d CHAIN_LEN_W %0d PATTERN_W %0d", test_name, seed,
               NUM_CHAINS, CHAIN_LEN_W, PATTERN_W);
      fork
        forever begin
          @(posedge vif.cut_clk);
          mon_pulse = 1;
        end
        forever begin
          @(negedge vif.clk);
          monitor();
        end
      join_none
      reset_block();
      run_test(test_name);
      report_result();
    endtask

    virtual task run_test(string name);
      case (name)
        "registers": test_registers();
        "register_rules": test_register_rules();
        "session_pass": test_session_pass();
        "startup_check": test_startup_check();
        "signature_masks": test_signature_masks();
        "signature_shift_settle": test_signature_shift_settle();
        "signature_capture": test_signature_capture();
        "signature_patterns": test_signature_patterns();
        "signature_chain_len": test_signature_chain_len();
        "chain_len_max": test_chain_len_max();
        "mask_x_sources": test_mask_x_sources();
        "detect_cut_faults": test_detect_cut_faults();
        "detect_scan_paths": test_detect_scan_paths();
        "lb1_last_flop": test_lb1_last_flop();
        "lb2_scan_enable_settle": test_lb2_scan_enable_settle();
        "lb3_ack_after_timeout": test_lb3_ack_after_timeout();
        "lb3_start_after_reset": test_lb3_start_after_reset();
        "lb4_abort_states": test_lb4_abort_states();
        "lb4_parity_states": test_lb4_parity_states();
        "lb5_reset_states": test_lb5_reset_states();
        "periodic": test_periodic();
        "transparency": test_transparency();
        "timeout": test_timeout();
        "ack_drop_states": test_ack_drop_states();
        "start_during_session": test_start_during_session();
        "config_during_session": test_config_during_session();
        "lock": test_lock();
        "reset_first_cycle": test_reset_first_cycle();
        "reset_mid_shift": test_reset_mid(1);
        "reset_mid_capture": test_reset_mid(0);
        "random_sessions": test_random_sessions();
        "collisions": test_collisions();
        "counters_saturate": test_counters_saturate();
        "sync_faults": test_sync_faults();
        "state_parity_states": test_state_parity_states();
        "setup_first_cycle": test_setup_first_cycle();
        "vote_upsets": test_vote_upsets();
        "vote_stuck_copies": test_vote_stuck_copies();
        "parity_lock_ctrl": test_parity_lock_ctrl();
        "parity_irq_enable": test_parity_irq_enable();
        "parity_apb_write": test_parity_apb_write();
        "clock_enable_upsets": test_clock_enable_upsets();
        "state_code_7": test_state_code_7();
        "ack_late_chain": test_ack_late_chain();
        "ack_sync_forces": test_ack_sync_forces();
        "periodic_stop_busy": test_periodic_stop_busy();
        "periodic_stop_abort": test_periodic_stop_abort();
        default: tb_error($sformatf("unknown test '%s'", name));
      endcase
    endtask

  endclass

endpackage
