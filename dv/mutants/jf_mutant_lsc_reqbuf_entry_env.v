module jf_mutant_lsc_reqbuf_entry_env #(
    parameter integer STORE_DEPTH = 4
) (
    clk,
    rst_n,
    stop_i,
    m_req_valid_i,
    m_req_write_i,
    m_req_addr_i,
    m_req_wdata_i,
    m_req_strb_i,
    dev0_base_i,
    dev0_mask_i,
    dev1_base_i,
    dev1_mask_i,
    read_check_i,
    pop_i,
    keep_i,
    store_valid_i,
    store_word_i,
    enq_slot_i,
    ready_o,
    fire_o,
    head_valid_o,
    head_checked_o,
    head_hold_o,
    head_entry_o,
    control_err_o,
    kept_o,
    empty_next_o,
    observed_o
);

  localparam integer ENTRY_W = 1 + 1 + 32 + 32 + 4 + 1;
  localparam integer HEAD_W = 1 + 1 + 32 + 32 + 4 + 1 + 1;
  localparam integer GONE_W = 4;
  localparam integer CONTROL_W = 2 * STORE_DEPTH + GONE_W + 6;
  localparam integer OBSERVED_W = 7 + 4 * ENTRY_W + 2 * STORE_DEPTH + GONE_W + CONTROL_W;

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire m_req_valid_i;
  input wire m_req_write_i;
  input wire [31:0] m_req_addr_i;
  input wire [31:0] m_req_wdata_i;
  input wire [3:0] m_req_strb_i;
  input wire [31:0] dev0_base_i;
  input wire [31:0] dev0_mask_i;
  input wire [31:0] dev1_base_i;
  input wire [31:0] dev1_mask_i;
  input wire read_check_i;
  input wire pop_i;
  input wire [1:0] keep_i;
  input wire [STORE_DEPTH-1:0] store_valid_i;
  input wire [STORE_DEPTH*30-1:0] store_word_i;
  input wire [STORE_DEPTH-1:0] enq_slot_i;
  output wire ready_o;
  output wire fire_o;
  output wire head_valid_o;
  output wire head_checked_o;
  output wire head_hold_o;
  output wire [2*HEAD_W-1:0] head_entry_o;
  output wire control_err_o;
  output wire [1:0] kept_o;
  output wire empty_next_o;
  output wire [OBSERVED_W-1:0] observed_o;

  // The proof starts in reset, and the register is the only one with an
  // initial value.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire head_write;
  wire head_dev;
  wire [31:0] head_addr;
  wire [31:0] head_wdata;
  wire [3:0] head_strb;
  wire head_parity;
  wire head_bad;
  wire [HEAD_W-1:0] head_fields;

  // driven from the registers inside the unit by the eqy script
  wire peek_ready;
  wire peek_head_valid;
  wire peek_tail_valid;
  wire [ENTRY_W-1:0] peek_head;
  wire [ENTRY_W-1:0] peek_tail;
  wire peek_head_checked;
  wire peek_tail_checked;
  wire [STORE_DEPTH-1:0] peek_head_mask;
  wire [STORE_DEPTH-1:0] peek_tail_mask;
  wire peek_tail_same;
  wire [GONE_W-1:0] peek_gone;
  wire [CONTROL_W-1:0] peek_control_copy_n;
  wire peek_control_err;

  // jf_lsc_bus pops only a valid head, because every term of its pop (enq,
  // read_go, dev_go, replay_go) needs buf_valid. The pop is gated the same
  // way here, since a pop of an empty head would read the stale head_q.
  wire pop;

  assign pop = pop_i & head_valid_o;

  // jf_lsc_bus reads the head fields only with buf_valid, and the unit reads
  // an entry only while it is valid, so entries are compared only then. The
  // control group is checked every edge and is compared in full. A masked
  // value is compared both cleared and set, because an unknown gold valid bit
  // in the induction would otherwise leave it unconstrained.
  assign head_fields = {
    head_write, head_dev, head_addr, head_wdata, head_strb, head_parity, head_bad
  };

  assign head_entry_o = {
    head_fields & {HEAD_W{head_valid_o}}, head_fields | {HEAD_W{~head_valid_o}}
  };

  assign observed_o = {
    peek_ready,
    peek_head_valid,
    peek_tail_valid,
    peek_head & {ENTRY_W{peek_head_valid}},
    peek_head | {ENTRY_W{~peek_head_valid}},
    peek_tail & {ENTRY_W{peek_tail_valid}},
    peek_tail | {ENTRY_W{~peek_tail_valid}},
    peek_head_checked,
    peek_tail_checked,
    peek_head_mask,
    peek_tail_mask,
    peek_tail_same,
    peek_gone,
    peek_control_copy_n,
    peek_control_err
  };

  jf_lsc_bus_reqbuf #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_reqbuf (
      .clk           (clk),
      .rst_n         (rst_n & started),
      .stop_i        (stop_i),
      .m_req_valid_i (m_req_valid_i),
      .m_req_write_i (m_req_write_i),
      .m_req_addr_i  (m_req_addr_i),
      .m_req_wdata_i (m_req_wdata_i),
      .m_req_strb_i  (m_req_strb_i),
      .dev0_base_i   (dev0_base_i),
      .dev0_mask_i   (dev0_mask_i),
      .dev1_base_i   (dev1_base_i),
      .dev1_mask_i   (dev1_mask_i),
      .read_check_i  (read_check_i),
      .pop_i         (pop),
      .keep_i        (keep_i),
      .store_valid_i (store_valid_i),
      .store_word_i  (store_word_i),
      .enq_slot_i    (enq_slot_i),
      .ready_o       (ready_o),
      .fire_o        (fire_o),
      .head_valid_o  (head_valid_o),
      .head_write_o  (head_write),
      .head_dev_o    (head_dev),
      .head_checked_o(head_checked_o),
      .head_hold_o   (head_hold_o),
      .head_addr_o   (head_addr),
      .head_wdata_o  (head_wdata),
      .head_strb_o   (head_strb),
      .head_parity_o (head_parity),
      .head_bad_o    (head_bad),
      .control_err_o (control_err_o),
      .kept_o        (kept_o),
      .empty_next_o  (empty_next_o)
  );

endmodule
