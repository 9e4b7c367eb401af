module jf_lbist_cut
  import jf_lbist_tb_pkg::*;
#(
    parameter int NUM_CHAINS = 32,
    parameter int OUT_W = 8
) (
    input logic clk_i,
    input logic cut_clk_i,
    input logic test_mode_i,
    input logic scan_en_i,
    input logic iso_i,
    input logic rst_n_i,
    input logic [NUM_CHAINS-1:0] scan_in_i,
    output logic [NUM_CHAINS-1:0] scan_out_o,
    output logic [OUT_W-1:0] func_out_o,
    output logic [OUT_W-1:0] sys_out_o,
    output logic tainted_o,
    output longint unsigned func_count_o,
    output longint unsigned shift_count_o,
    output longint unsigned capture_count_o
);

  localparam logic [OUT_W-1:0] IDLE_OUT = '0;

  // scan flops, each chain a ring so that a shift moves no data
  bit store[NUM_CHAINS][MAX_LEN];
  bit next_store[NUM_CHAINS][MAX_LEN];
  int ptr = 0;
  int len = 1;

  logic [15:0] func_q;
  bit async_done = 1;
  bit sync_done = 1;

  // controls as the next pulse sees them, taken at the falling edge because they move only on
  // rising edges of clk
  logic test_mode_s;
  logic scan_en_s;
  logic rst_n_s;
  logic [NUM_CHAINS-1:0] scan_in_s;

  function automatic int pos(int index);
    int p;
    p = ptr + index;
    if (p >= len) p -= len;
    return p;
  endfunction

  function automatic bit q(int chain, int index);
    if (cut_fault.site == SITE_Q && cut_fault.chain == chain && cut_fault.index == index)
      return cut_fault.value;
    return store[chain][pos(index)];
  endfunction

  function automatic logic [NUM_CHAINS-1:0] scan_out_now();
    logic [NUM_CHAINS-1:0] out;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cut_fault.site == SITE_SCAN_OUT && cut_fault.chain == c) out[c] = cut_fault.value;
      else out[c] = q(c, len - 1);
    end
    return out;
  endfunction

  function automatic logic [OUT_W-1:0] func_out_now();
    logic [OUT_W-1:0] out;
    for (int b = 0; b < OUT_W; b++) out[b] = func_q[b] ^ q(b % NUM_CHAINS, 0);
    return out;
  endfunction

  // power-up: every scan flop unknown until the CUT is reset
  initial begin
    func_q = 16'(mix32($urandom));
    for (int c = 0; c < NUM_CHAINS; c++)
      for (int j = 0; j < MAX_LEN; j++) store[c][j] = 1'($urandom);
    tainted_o = 1;
    async_done = 0;
    sync_done = 0;
    func_count_o = 0;
    shift_count_o = 0;
    capture_count_o = 0;
  end

  // asynchronous reset, held off in test mode
  task automatic async_reset();
    for (int c = 0; c < NUM_CHAINS; c++)
      for (int j = 0; j < len; j++) if (!is_sync_reset(c, j)) store[c][pos(j)] = 0;
    func_q = '0;
    async_done = 1;
  endtask

  // A control that moves while clk is low was moved by jf_lbist's own asynchronous reset, so the
  // next pulse must see the new value.
  always @(rst_n_i or test_mode_i or scan_en_i) begin
    if (!rst_n_i && !test_mode_i) async_reset();
    if (!clk_i) begin
      test_mode_s = test_mode_i;
      scan_en_s = scan_en_i;
      rst_n_s = rst_n_i;
    end
  end

  task automatic shift();
    ptr = (ptr == 0) ? len - 1 : ptr - 1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (cut_fault.site == SITE_SCAN_IN && cut_fault.chain == c)
        store[c][ptr] = cut_fault.value;
      else store[c][ptr] = scan_in_s[c];
    end
    if (cut_fault.site == SITE_Q && cut_fault.index < len - 1)
      store[cut_fault.chain][pos(cut_fault.index + 1)] = cut_fault.value;
    if (cut_fault.site == SITE_LINK && cut_fault.index >= 1 && cut_fault.index < len)
      store[cut_fault.chain][pos(cut_fault.index)] = cut_fault.value;
  endtask

  task automatic capture();
    bit pin[3];
    bit d;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int j = 0; j < len; j++) begin
        for (int k = 0; k < 3; k++) begin
          pin[k] = q(net_src_chain(c, j, k, NUM_CHAINS), net_src_index(c, j, k, len));
          if (cut_fault.site == SITE_PIN && cut_fault.chain == c && cut_fault.index == j &&
              cut_fault.pin == k)
            pin[k] = cut_fault.value;
        end
        d = gate_eval(net_gate(c, j), pin[0], pin[1], pin[2]);
        if (cut_fault.site == SITE_D && cut_fault.chain == c && cut_fault.index == j)
          d = cut_fault.value;
        if (cut_x_enable && is_x_flop(c, j, NUM_CHAINS)) d = 1'($urandom);
        next_store[c][j] = d;
      end
    end
    for (int c = 0; c < NUM_CHAINS; c++)
      for (int j = 0; j < len; j++) store[c][pos(j)] = next_store[c][j];
  endtask

  always @(posedge cut_clk_i) begin
    if (scan_en_s) begin
      shift();
      shift_count_o = shift_count_o + 1;
    end else if (test_mode_s) begin
      capture();
      capture_count_o = capture_count_o + 1;
    end else if (!rst_n_s) begin
      if (!rst_n_i) async_reset();
      for (int c = 0; c < NUM_CHAINS; c++)
        for (int j = 0; j < len; j++) if (is_sync_reset(c, j)) store[c][pos(j)] = 0;
      func_q = '0;
      sync_done = 1;
    end else begin
      func_q = func_q + 1;
      func_count_o = func_count_o + 1;
    end

    // scan data in the flops until both kinds of reset have taken effect
    if (scan_en_s || test_mode_s) begin
      tainted_o = 1;
      async_done = 0;
      sync_done = 0;
    end else if (async_done && sync_done) tainted_o = 0;
  end

  // The chain length follows the testbench between sessions. Outputs move at the falling edge
  // after a pulse, so jf_lbist's register takes the value before the chain moved on the pulse
  // edge itself.
  always @(negedge clk_i) begin
    if (cut_len != len && cut_len >= 1 && cut_len <= MAX_LEN) begin
      len = cut_len;
      ptr = 0;
    end
    test_mode_s = test_mode_i;
    scan_en_s = scan_en_i;
    rst_n_s = rst_n_i;
    scan_in_s = scan_in_i;
    scan_out_o = scan_out_now();
    func_out_o = func_out_now();
  end

  // clamp
  assign sys_out_o = iso_i ? IDLE_OUT : func_out_o;

endmodule
