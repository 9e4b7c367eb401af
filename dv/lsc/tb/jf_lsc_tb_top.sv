module jf_lsc_tb_top #(
    parameter int LAG = 2,
    parameter int STATE_WORDS = 40,
    parameter int MISC_W = 64,
    parameter int IN_W = 16,
    parameter int STORE_DEPTH = 8,
    parameter int RETIRE_DIST = 2,
    parameter int MAX_READS = 4
);

  import jf_lsc_tb_pkg::*;
  import jf_lsc_ref_pkg::*;
  import jf_lsc_tests_pkg::*;

  jf_lsc_tb_if tb_if ();

  // rst_n falls at time 1, so the random power-up state is reset before the first clock edge
  initial begin
    tb_if.clk = 0;
    tb_if.rst_n = 1;
    tb_if.in = '0;
    tb_if.rb_req = 0;
    tb_if.pair_isolate = 0;
    #1 tb_if.rst_n = 0;
  end

  always #5 tb_if.clk = ~tb_if.clk;

  // reference model, software and tests
  jf_lsc_ref_model model;
  jf_lsc_apb_host host;
  jf_lsc_tests tests;

  // the tests act as the FCU
  wire pair_rb_req = tb_if.rb_req;
  wire pair_isolate = tb_if.pair_isolate;

  `include "jf_lsc_env.svh"

  initial begin
    fault_clear();
    model = new(LAG, STATE_WORDS, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST, MAX_READS);
    host  = new(tb_if);
    host.run();
    tests = new(tb_if, host, model, LAG, STATE_WORDS, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST,
                MAX_READS);
    tests.main();
  end

  // the model takes the edge after its outputs are sampled
  always @(posedge tb_if.clk) begin
    sample_t s;
    s = edge_sample();
    if (model != null) model.step(s);
    tests.edge_hook(s);
  end

  // a comparator flag forced for the failing self-test
  always @(negedge tb_if.clk) begin
    if (force_groups == 1) begin
      force dut.u_cmp.group_q = '0;
      force_groups = 2;
    end else if (force_groups == 3) begin
      release dut.u_cmp.group_q;
      force_groups = 0;
    end
  end

  `include "jf_lsc_tests_meet_access.svh"
  `include "jf_lsc_tests_upset_access.svh"
  `include "jf_lsc_tests_guard_access.svh"
  `include "jf_lsc_tests_sync_access.svh"

endmodule
