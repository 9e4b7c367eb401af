module jf_lsc_bus_reqbuf #(
    parameter integer STORE_DEPTH = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      stop_i,
    input  wire                      m_req_valid_i,
    input  wire                      m_req_write_i,
    input  wire [              31:0] m_req_addr_i,
    input  wire [              31:0] m_req_wdata_i,
    input  wire [               3:0] m_req_strb_i,
    input  wire [              31:0] dev0_base_i,
    input  wire [              31:0] dev0_mask_i,
    input  wire [              31:0] dev1_base_i,
    input  wire [              31:0] dev1_mask_i,
    input  wire                      read_check_i,
    input  wire                      pop_i,
    input  wire [               1:0] keep_i,
    input  wire [   STORE_DEPTH-1:0] store_valid_i,
    input  wire [STORE_DEPTH*30-1:0] store_word_i,
    input  wire [   STORE_DEPTH-1:0] enq_slot_i,
    output wire                      ready_o,
    output wire                      fire_o,
    output wire                      head_valid_o,
    output wire                      head_write_o,
    output wire                      head_dev_o,
    output wire                      head_checked_o,
    output wire                      head_hold_o,
    output wire [              31:0] head_addr_o,
    output wire [              31:0] head_wdata_o,
    output wire [               3:0] head_strb_o,
    output wire                      head_parity_o,
    output wire                      head_bad_o,
    output wire                      control_err_o,
    output wire [               1:0] kept_o,
    output wire                      empty_next_o
);

  // Checks of reads arrive LAG + 3 edges after acceptance, so at most seven
  // reads can have left the buffer before their check.
  localparam integer GONE_W = 4;
  localparam [GONE_W-1:0] GONE_ONE = {{(GONE_W - 1) {1'b0}}, 1'b1};

  localparam integer ENTRY_W = 1 + 1 + 32 + 32 + 4 + 1;

  reg                                ready_q;
  reg                                head_valid_q;
  reg                                tail_valid_q;
  reg     [             ENTRY_W-1:0] head_q;
  reg     [             ENTRY_W-1:0] tail_q;
  reg                                head_checked_q;
  reg                                tail_checked_q;
  reg     [         STORE_DEPTH-1:0] head_mask_q;
  reg     [         STORE_DEPTH-1:0] tail_mask_q;
  reg                                tail_same_q;
  reg     [              GONE_W-1:0] gone_q;
  reg     [STORE_DEPTH*2+GONE_W+5:0] control_copy_n_q;
  reg                                control_err_q;

  reg                                head_valid_d;
  reg                                tail_valid_d;
  reg     [             ENTRY_W-1:0] head_d;
  reg     [             ENTRY_W-1:0] tail_d;
  reg                                head_checked_d;
  reg                                tail_checked_d;
  reg     [         STORE_DEPTH-1:0] head_mask_d;
  reg     [         STORE_DEPTH-1:0] tail_mask_d;
  reg                                tail_same_d;
  wire    [              GONE_W-1:0] gone_d;
  wire                               ready_d;

  wire                               fire;
  wire                               in_dev;
  wire                               in_parity;
  wire    [             ENTRY_W-1:0] in_entry;
  reg     [         STORE_DEPTH-1:0] in_hits;
  wire                               in_same;
  wire    [         STORE_DEPTH-1:0] enq_bits;

  wire                               head_write;
  wire                               tail_write;
  wire                               to_gone;
  wire                               head_wants;
  wire                               tail_wants;
  wire                               to_head;
  wire                               to_tail;
  wire                               head_checked_now;
  wire                               tail_checked_now;
  wire                               leave_unchecked;
  wire                               keep_head;
  wire                               keep_tail;

  integer                            slot;

  // arriving request, entry fields {parity, dev, strb, wdata, addr, write}
  assign fire = m_req_valid_i & ready_q;
  assign in_dev = (~|((m_req_addr_i ^ dev0_base_i) & dev0_mask_i) & |dev0_mask_i) |
      (~|((m_req_addr_i ^ dev1_base_i) & dev1_mask_i) & |dev1_mask_i);
  assign in_parity = ^{m_req_write_i, m_req_addr_i, m_req_wdata_i, m_req_strb_i, in_dev};
  assign in_entry = {in_parity, in_dev, m_req_strb_i, m_req_wdata_i, m_req_addr_i, m_req_write_i};

  // same-word compare against every queue slot, registered per entry
  always @* begin
    for (slot = 0; slot < STORE_DEPTH; slot = slot + 1) begin
      in_hits[slot] = store_word_i[slot*30+:30] == m_req_addr_i[31:2];
    end
  end

  assign in_same = m_req_addr_i[31:2] == head_q[32:3];
  assign head_write = head_q[0];
  assign tail_write = tail_q[0];

  // A write leaving the head takes the queue slot enq_slot_i. Entries behind
  // it are younger, so their bit for that slot is set from their compare with
  // it rather than from the slot's old contents.
  assign enq_bits = enq_slot_i & {STORE_DEPTH{pop_i & head_write}};

  // read checks in request order, first to reads that already left
  assign to_gone = read_check_i & (gone_q != {GONE_W{1'b0}});
  assign head_wants = head_valid_q & ~head_write & ~head_checked_q;
  assign tail_wants = tail_valid_q & ~tail_write & ~tail_checked_q;
  assign to_head = read_check_i & ~to_gone & head_wants;
  assign to_tail = read_check_i & ~to_gone & ~head_wants & tail_wants;
  assign head_checked_now = head_checked_q | to_head;
  assign tail_checked_now = tail_checked_q | to_tail;
  assign leave_unchecked = pop_i & ~head_write & ~head_checked_now;

  assign gone_d = stop_i ? {GONE_W{1'b0}} :
      gone_q - (to_gone ? GONE_ONE : {GONE_W{1'b0}}) +
      (leave_unchecked ? GONE_ONE : {GONE_W{1'b0}});

  // at a stop only checked and released writes at the front stay
  assign keep_head = head_valid_q & head_write & (keep_i != 2'd0);
  assign keep_tail = keep_head & tail_valid_q & tail_write & keep_i[1];

  always @* begin
    head_valid_d = head_valid_q;
    tail_valid_d = tail_valid_q;
    head_d = head_q;
    tail_d = tail_q;
    head_checked_d = head_checked_now;
    tail_checked_d = tail_checked_now;
    head_mask_d = head_mask_q;
    tail_mask_d = tail_mask_q;
    tail_same_d = tail_same_q;

    if (stop_i) begin
      head_valid_d = keep_head;
      tail_valid_d = keep_tail;
    end else if (!head_valid_q || pop_i) begin
      if (tail_valid_q) begin
        head_valid_d = 1'b1;
        head_d = tail_q;
        head_checked_d = tail_checked_now;
        head_mask_d = (tail_mask_q & ~enq_bits) | (enq_bits & {STORE_DEPTH{tail_same_q}});
      end else begin
        head_valid_d = fire;
        head_d = in_entry;
        head_checked_d = 1'b0;
        head_mask_d = (in_hits & ~enq_bits) | (enq_bits & {STORE_DEPTH{in_same}});
      end
      tail_valid_d = 1'b0;
    end else if (fire) begin
      tail_valid_d = 1'b1;
      tail_d = in_entry;
      tail_checked_d = 1'b0;
      tail_mask_d = in_hits;
      tail_same_d = in_same;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      head_valid_q   <= 1'b0;
      tail_valid_q   <= 1'b0;
      head_q         <= {ENTRY_W{1'b0}};
      tail_q         <= {ENTRY_W{1'b0}};
      head_checked_q <= 1'b0;
      tail_checked_q <= 1'b0;
      head_mask_q    <= {STORE_DEPTH{1'b0}};
      tail_mask_q    <= {STORE_DEPTH{1'b0}};
      tail_same_q    <= 1'b0;
      gone_q         <= {GONE_W{1'b0}};
    end else begin
      ready_q        <= ready_d;
      head_valid_q   <= head_valid_d;
      tail_valid_q   <= tail_valid_d;
      head_q         <= head_d;
      tail_q         <= tail_d;
      head_checked_q <= head_checked_d;
      tail_checked_q <= tail_checked_d;
      head_mask_q    <= head_mask_d;
      tail_mask_q    <= tail_mask_d;
      tail_same_q    <= tail_same_d;
      gone_q         <= gone_d;
    end
  end

  // An inverted copy of the control, checked every cycle. A parity tree
  // behind the pop and same-word logic does not fit the cycle.
  assign ready_d = ~tail_valid_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_copy_n_q <= {(STORE_DEPTH * 2 + GONE_W + 6) {1'b1}};
      control_err_q    <= 1'b0;
    end else begin
      control_copy_n_q <= ~{ready_d, head_valid_d, tail_valid_d, head_checked_d, tail_checked_d,
                            head_mask_d, tail_mask_d, tail_same_d, gone_d};
      control_err_q <= ~&({ready_q, head_valid_q, tail_valid_q, head_checked_q, tail_checked_q,
                           head_mask_q, tail_mask_q, tail_same_q, gone_q} ^ control_copy_n_q);
    end
  end

  assign ready_o = ready_q;
  assign fire_o = fire;
  assign head_valid_o = head_valid_q;
  assign head_write_o = head_write;
  assign head_addr_o = head_q[32:1];
  assign head_wdata_o = head_q[64:33];
  assign head_strb_o = head_q[68:65];
  assign head_dev_o = head_q[69];
  assign head_parity_o = head_q[70];
  assign head_bad_o = ^head_q;
  assign control_err_o = control_err_q;
  assign head_checked_o = head_checked_q;
  assign head_hold_o = head_valid_q & ~head_write & |(head_mask_q & store_valid_i);
  assign kept_o = {1'b0, keep_head} + {1'b0, keep_tail};
  // the same as ~head_valid_d, with the late pop at the end of the path
  assign empty_next_o = stop_i ? ~keep_head : ~(tail_valid_q | fire) & (~head_valid_q | pop_i);

endmodule
