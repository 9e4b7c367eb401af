interface jf_lsc_tb_if;

  logic clk;
  logic rst_n;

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

  // other inputs of the pair, the first one is the core interrupt
  logic [31:0] in;

  // Jackfish-FCU side
  logic irq;
  logic mismatch;
  logic fatal;
  logic rb_req;
  logic rb_ack;
  logic pair_isolate;

endinterface
