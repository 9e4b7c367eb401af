interface jf_tb_if;

  logic clk;
  logic rst_n;
  logic tb_rst_n;
  logic [511:0] stim_fault;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // outputs and acknowledges, widened to the largest build
  logic irq;
  logic [7:0] rb_req;
  logic [7:0] rb_ack;
  logic [7:0] pair_isolate;
  logic rst_req;
  logic rst_ack;
  logic err_out_n;
  logic err_ack;

endinterface
