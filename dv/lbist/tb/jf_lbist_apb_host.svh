class jf_lbist_apb_host;

  virtual jf_lbist_tb_if vif;
  int unsigned gap_min = 0;
  int unsigned gap_max = 0;
  bit busy = 0;
  bit abort = 0;
  int unsigned transfers = 0;
  int unsigned aborts = 0;

  // rising edge that completed the last transfer
  longint last_done = 0;

  function new(virtual jf_lbist_tb_if vif);
    this.vif = vif;
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // a transfer in flight when rst_n falls is abandoned
  task run();
    fork
      forever begin
        @(negedge vif.rst_n);
        if (busy) abort = 1;
      end
    join_none
  endtask

  function void set_gaps(int unsigned lo, int unsigned hi);
    gap_min = lo;
    gap_max = hi;
  endfunction

  // one transfer, driven and returning at falling edges
  task transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                output bit err, output bit ok, input int unsigned max_wait = 64);
    int unsigned gap;
    int unsigned waited;
    while (busy) @(negedge vif.clk);
    busy = 1;
    abort = 0;
    rdata = '0;
    err = 0;
    ok = 0;
    gap = (gap_max > gap_min) ? $urandom_range(gap_max, gap_min) : gap_min;

    if (vif.clk) @(negedge vif.clk);
    if (gap > 0) begin
      vif.psel = 0;
      vif.penable = 0;
      repeat (gap) @(negedge vif.clk);
    end

    // setup phase
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = data;
    vif.pstrb = strb;
    vif.pprot = prot;
    @(posedge vif.clk);

    // access phase
    waited = 0;
    if (!abort) begin
      @(negedge vif.clk);
      vif.penable = 1;
      forever begin
        @(posedge vif.clk);
        if (abort) break;
        if (vif.pready) begin
          rdata = vif.prdata;
          err = vif.pslverr;
          ok = 1;
          last_done = cycle + 1;
          break;
        end
        waited++;
        if (waited > max_wait) begin
          tb_error($sformatf("apb %s 0x%03h: pready not seen in %0d cycles",
                             write ? "write" : "read", addr, max_wait));
          break;
        end
      end
    end

    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
    if (ok) transfers++;
    else aborts++;
    busy = 0;
  endtask

  task write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    bit err, ok;
    transfer(1, addr, data, 4'hF, 3'b001, rdata, err, ok);
    if (ok && err != expect_err)
      tb_error($sformatf("apb write 0x%03h data 0x%08h pslverr expected %0d seen %0d", addr, data,
                         expect_err, err));
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err, ok;
    transfer(0, addr, '0, 4'h0, 3'b001, data, err, ok);
    if (ok && err != expect_err)
      tb_error($sformatf("apb read 0x%03h pslverr expected %0d seen %0d", addr, expect_err, err));
  endtask

  task read_check(input logic [11:0] addr, input logic [31:0] expected,
                  input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    bit err, ok;
    transfer(0, addr, '0, 4'h0, 3'b001, data, err, ok);
    if (ok && err) tb_error($sformatf("apb read 0x%03h unexpected pslverr", addr));
    if (ok && ((data ^ expected) & mask) != 0)
      tb_error($sformatf("apb read 0x%03h expected 0x%08h seen 0x%08h (mask 0x%08h)", addr,
                         expected, data, mask));
  endtask

endclass
