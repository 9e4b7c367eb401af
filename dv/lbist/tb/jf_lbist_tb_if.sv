interface jf_lbist_tb_if;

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
  logic irq;

  // handshake and fault lines
  logic test_req;
  logic test_ack;
  logic fail;
  logic timeout;
  logic error;

  // CUT controls as jf_lbist drives them
  logic cut_clk;
  logic cut_test_mode;
  logic cut_scan_en;
  logic cut_iso;
  logic cut_rst_n;
  logic [63:0] cut_scan_in;

endinterface
