  // Members shared by the test classes of both blocks. The including class declares vif and
  // host, and its package provides edge_num and tb_error.

  string test_name = "";
  int unsigned seed = 1;
  bit finished = 0;
  string measures[$];

  // basic timing
  task tick(int n = 1);
    repeat (n) @(negedge vif.clk);
  endtask

  // returns in the active region of edge e, before the block updates
  task at_edge(longint e);
    if (vif.clk && edge_num + 1 == e) return;
    if (edge_num + 1 > e) begin
      tb_error($sformatf("testbench: edge %0d already passed", e));
      return;
    end
    forever begin
      @(posedge vif.clk);
      if (edge_num + 1 >= e) break;
    end
  endtask

  // returns at the falling edge before edge e, so a value driven now is first sampled at e
  task before_edge(longint e);
    at_edge(e - 1);
    @(negedge vif.clk);
  endtask

  function longint next_edge();
    return edge_num + 1;
  endfunction

  // register access
  task wr(logic [11:0] addr, logic [31:0] data);
    host.write(addr, data, 0);
  endtask

  task wr_rej(logic [11:0] addr, logic [31:0] data);
    host.write(addr, data, 1);
  endtask

  task rd(logic [11:0] addr, output logic [31:0] data);
    host.read(addr, data, 0);
  endtask

  task rd_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF);
    host.read_check(addr, expected, mask);
  endtask

  function longint last_done();
    return host.last_done_edge;
  endfunction

  function void measure(string text);
    measures.push_back(text);
  endfunction

  // measurements, the summary line and the verdict that make looks for
  task report_result(string summary);
    foreach (measures[k]) $display("MEASURE %s: %s", test_name, measures[k]);
    $display("%s", summary);
    if (error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", test_name, error_count);
      $fatal(1, "test failed");
    end
  endtask
