package jf_lbist_e2e_pkg;

  import jf_lbist_tb_pkg::*;
  import jf_lbist_ref_pkg::*;
  import jf_lbist_tests_pkg::*;

  // Jackfish-FCU names
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"

  // Jackfish-FCU lines that jf_lbist drives
  localparam int FAIL_LINE = 2;
  localparam int ERROR_LINE = 5;
  localparam int TIMEOUT_LINE = 7;

  // the fatal path from the edge that first samples a line to the pin, with no filter
  localparam int FATAL_LATENCY = 6;

  // FCU edges since time 0, the edge that first sampled each line high, and the pin's fall
  longint fcu_edge = 0;
  longint line_high[3] = '{-1, -1, -1};
  longint pin_fall = -1;
  longint fcu_irq_rise = -1;
  bit fcu_pin = 1;

  class jf_lbist_e2e_tests extends jf_lbist_tests;

    virtual jf_lbist_tb_if fcu_if;
    jf_lbist_apb_host fcu_host;

    function new(virtual jf_lbist_tb_if vif, virtual jf_lbist_tb_if fcu_if, jf_lbist_apb_host host,
                 jf_lbist_apb_host fcu_host, jf_lbist_system system, jf_lbist_ref_model model,
                 int num_chains, int chain_len_w, int pattern_w);
      super.new(vif, host, system, model, num_chains, chain_len_w, pattern_w);
      this.fcu_if = fcu_if;
      this.fcu_host = fcu_host;
    endfunction

    function void clear_fcu_marks();
      foreach (line_high[k]) line_high[k] = -1;
      pin_fall = -1;
      fcu_irq_rise = -1;
    endfunction

    // fatal in level mode for fail_o and error_o, interrupt for timeout_o, alarm off
    task program_fcu();
      logic [31:0] fatal_policy, interrupt_policy;
      fatal_policy = (32'(SEV_FATAL) << POL_SEV_LSB) | (32'h1 << POL_MODE_BIT);
      interrupt_policy = (32'(SEV_INTERRUPT) << POL_SEV_LSB) | (32'h1 << POL_MODE_BIT);
      fcu_host.write(REG_POLICY0 + 12'(4 * FAIL_LINE), fatal_policy);
      fcu_host.write(REG_POLICY0 + 12'(4 * ERROR_LINE), fatal_policy);
      fcu_host.write(REG_POLICY0 + 12'(4 * TIMEOUT_LINE), interrupt_policy);
      fcu_host.write(REG_CTRL, 32'h0);
      fcu_host.write(REG_EVENT_EN, 32'h1);
      fcu_host.read_check(REG_POLICY0 + 12'(4 * FAIL_LINE), fatal_policy);
      fcu_host.read_check(REG_POLICY0 + 12'(4 * TIMEOUT_LINE), interrupt_policy);
      checks += 2;
    endtask

    task fcu_tick(int n = 1);
      repeat (n) @(negedge fcu_if.clk);
    endtask

    // the pin stays high and no FCU interrupt comes
    function void expect_quiet(string what);
      expect_eq({what, ": err_out_n_o fall"}, -1, pin_fall);
      expect_eq({what, ": Jackfish-FCU irq_o rise"}, -1, fcu_irq_rise);
      expect_true({what, ": err_out_n_o high"}, fcu_pin);
    endfunction

    // a line that reached a fatal policy pulls the pin low exactly six FCU edges later
    function void expect_fatal(string what, int line_index);
      expect_true({what, ": line sampled high by Jackfish-FCU"}, line_high[line_index] >= 0);
      expect_eq({what, ": err_out_n_o fall, FCU edges after the first sample"}, FATAL_LATENCY,
                pin_fall - line_high[line_index]);
      measure($sformatf("%s: err_out_n_o fell %0d FCU edges after the line was first sampled", what,
                        pin_fall - line_high[line_index]));
    endfunction

    // The pin leaves reset asserted. A rise of the monitor's acknowledge and a release request
    // free it.
    task release_pin();
      fcu_if.test_ack = 0;
      fcu_tick(4);
      fcu_if.test_ack = 1;
      fcu_tick(8);
      fcu_host.write(REG_ERR_RELEASE, 32'h1);
      for (int n = 0; n < 20 && !fcu_pin; n++) fcu_tick();
      fcu_if.test_ack = 0;
      expect_true("err_out_n_o released before the test", fcu_pin);
    endtask

    task setup_e2e();
      for (int n = 0; n < 200 && !fcu_if.rst_n; n++) fcu_tick();
      fcu_tick(4);
      program_fcu();
      release_pin();
      fcu_tick(4);
      clear_fcu_marks();
    endtask

    // a passing session raises nothing at Jackfish-FCU
    task test_e2e_pass();
      setup_e2e();
      set_config(5, 4, 2, 2, 2, '0, 32'h600D_0001);
      session("passing session");
      session("passing session, again");
      tick(40);
      expect_quiet("passing sessions");
      fcu_host.read_check(REG_STATUS0, 32'h0);
      checks++;
    endtask

    // a failing session reaches the error-out pin
    task test_e2e_fail();
      setup_e2e();
      set_config(5, 4, 2, 2, 2, '0, 32'hBAD0_0001);
      session("passing session");
      tick(20);
      expect_quiet("before the failing session");
      session("failing session", 1);
      tick(40);
      expect_fatal("fail_o", 0);
      fcu_host.read_check(REG_STATUS0, 32'h1 << FAIL_LINE);
      fcu_host.read_check(REG_STATE, 32'h1 << STATE_FATAL_BIT, 32'h1 << STATE_FATAL_BIT);
      checks += 2;
    endtask

    // an internal fault of jf_lbist reaches the pin through error_o
    task test_e2e_error();
      setup_e2e();
      set_config(3, 2, 2, 1, 2);
      session("passing session");
      tick(20);
      expect_quiet("before the parity error");
      ->upset_config_parity;
      tick(20);
      ->upset_config_parity;
      expect_true("error_o high", vif.error);
      tick(20);
      expect_fatal("error_o", 1);
      expect_eq("fail_o line", -1, line_high[0]);
    endtask

    // a timeout is an interrupt at Jackfish-FCU and leaves the pin high
    task test_e2e_timeout();
      setup_e2e();
      system.set_mode(jf_lbist_system::NEVER);
      wr(LB_REG_QUIESCE_TIMEOUT, 32'd60);
      wr(LB_REG_CTRL, 32'h1);
      tick(100);
      expect_true("timeout_o high", vif.timeout);
      expect_true("timeout line sampled high by Jackfish-FCU", line_high[2] >= 0);
      expect_true("Jackfish-FCU irq_o rose", fcu_irq_rise >= 0);
      expect_eq("err_out_n_o fall after a timeout", -1, pin_fall);
      fcu_host.read_check(REG_EVENTS, 32'h1, 32'h1);
      checks++;
    endtask

    virtual task run_test(string name);
      case (name)
        "e2e_pass": test_e2e_pass();
        "e2e_fail": test_e2e_fail();
        "e2e_error": test_e2e_error();
        "e2e_timeout": test_e2e_timeout();
        default: tb_error($sformatf("unknown test '%s'", name));
      endcase
    endtask

  endclass

endpackage
