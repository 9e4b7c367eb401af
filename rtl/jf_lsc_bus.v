module jf_lsc_bus #(
    parameter integer STORE_DEPTH = 8,
    parameter integer MAX_READS   = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        stop_i,
    input  wire        m_req_valid_i,
    input  wire        m_req_write_i,
    input  wire [31:0] m_req_addr_i,
    input  wire [31:0] m_req_wdata_i,
    input  wire [ 3:0] m_req_strb_i,
    output wire        m_req_ready_o,
    output wire        m_fire_o,
    output wire        m_rsp_valid_o,
    output wire [31:0] m_rsp_data_o,
    output wire        m_rsp_error_o,
    input  wire        commit_i,
    input  wire        chk_req_fire_i,
    input  wire        chk_req_write_i,
    input  wire        chk_ret_valid_i,
    input  wire        chk_ret_bus_i,
    input  wire [31:0] dev0_base_i,
    input  wire [31:0] dev0_mask_i,
    input  wire [31:0] dev1_base_i,
    input  wire [31:0] dev1_mask_i,
    output wire        sys_req_valid_o,
    input  wire        sys_req_ready_i,
    output wire        sys_req_write_o,
    output wire [31:0] sys_req_addr_o,
    output wire [31:0] sys_req_wdata_o,
    output wire [ 3:0] sys_req_strb_o,
    input  wire        sys_rsp_valid_i,
    input  wire [31:0] sys_rsp_data_i,
    input  wire        sys_rsp_error_i,
    input  wire        sys_wrsp_valid_i,
    input  wire        sys_wrsp_error_i,
    output wire        in_hold_o,
    output wire        hold_set_o,
    output wire        drained_o,
    output wire        queue_parity_err_o,
    output wire        queue_control_err_o,
    output wire        request_err_o,
    output wire        port_err_o,
    output wire        read_err_o,
    output wire        replay_fatal_o,
    output wire        replay_held_o,
    output wire        bus_error_o
);

  localparam integer PTR_W = $clog2(STORE_DEPTH);
  // Writes checked or released but not issued sit in the queue or the
  // request buffer, at most STORE_DEPTH + 2, which fits the same width.
  localparam integer COUNT_W = PTR_W + 1;

  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] COUNT_TWO = {{(COUNT_W - 2) {1'b0}}, 2'd2};
  localparam [COUNT_W-1:0] COUNT_FULL = STORE_DEPTH[COUNT_W-1:0];

  // store queue
  reg     [          STORE_DEPTH-1:0] store_valid_q;
  reg     [                     31:0] store_addr_q     [0:STORE_DEPTH-1];
  reg     [                     31:0] store_wdata_q    [0:STORE_DEPTH-1];
  reg     [                      3:0] store_strb_q     [0:STORE_DEPTH-1];
  reg     [          STORE_DEPTH-1:0] store_parity_q;
  reg     [                PTR_W-1:0] store_rd_q;
  reg     [                PTR_W-1:0] store_wr_q;
  reg     [              COUNT_W-1:0] store_count_q;
  reg     [              COUNT_W-1:0] checked_q;
  reg     [              COUNT_W-1:0] released_q;

  reg     [          STORE_DEPTH-1:0] store_valid_d;
  reg     [                PTR_W-1:0] store_wr_d;
  reg     [              COUNT_W-1:0] store_count_d;
  reg     [              COUNT_W-1:0] checked_d;
  reg     [              COUNT_W-1:0] released_d;
  wire    [                PTR_W-1:0] store_rd_d;

  // passed-over mark and the parity groups
  reg                                 write_first_q;
  reg     [STORE_DEPTH+5*COUNT_W-1:0] control_copy_n_q;
  reg                                 sys_parity_q;
  reg                                 control_err_q;
  reg                                 request_err_q;
  reg                                 port_err_q;
  wire                                write_first_d;
  wire                                drained_d;
  reg                                 sys_write_d;
  reg     [                     31:0] sys_addr_d;
  reg     [                     31:0] sys_wdata_d;
  reg     [                      3:0] sys_strb_d;
  reg                                 sys_parity_d;

  // system port register
  reg                                 sys_valid_q;
  reg                                 sys_write_q;
  reg     [                     31:0] sys_addr_q;
  reg     [                     31:0] sys_wdata_q;
  reg     [                      3:0] sys_strb_q;
  wire                                sys_valid_d;

  reg                                 parity_err_q;
  reg                                 drained_q;
  reg                                 bus_error_q;
  reg                                 bus_error_n_q;
  wire                                bus_error_d;
  wire                                port_bad;

  // request buffer head
  wire                                buf_valid;
  wire                                buf_write;
  wire                                buf_dev;
  wire                                buf_checked;
  wire                                buf_hold;
  wire    [                     31:0] buf_addr;
  wire    [                     31:0] buf_wdata;
  wire    [                      3:0] buf_strb;
  wire                                buf_parity;
  wire                                buf_bad;
  wire                                buf_control_err;
  wire    [                      1:0] buf_kept;
  wire                                buf_empty_next;
  reg     [       STORE_DEPTH*30-1:0] store_words;
  reg     [          STORE_DEPTH-1:0] enq_slot;

  // read tracker
  wire                                read_room;
  wire                                reads_idle;
  wire                                out_empty_next;
  wire                                replay_valid;
  wire                                replay_go;
  wire                                read_err;

  wire                                commit;
  wire                                check_write;
  wire                                check_read;
  wire                                ret_bus;
  wire                                release_write;

  wire    [                     31:0] head_addr;
  wire    [                     31:0] head_wdata;
  wire    [                      3:0] head_strb;
  wire                                head_present;
  wire                                head_cleared;
  wire                                head_bad;
  wire                                head_ok;
  wire                                port_free;
  wire                                write_go;
  wire                                enq;
  wire                                read_go;
  wire                                dev_ready;
  wire                                dev_ok;
  wire                                dev_go;
  wire                                pop;
  wire                                read_accept;

  wire    [              COUNT_W-1:0] done;
  wire    [              COUNT_W-1:0] keep_queue;
  wire    [              COUNT_W-1:0] keep_room;
  wire    [                      1:0] keep_buf;
  reg     [          STORE_DEPTH-1:0] keep_slot;
  reg     [                PTR_W-1:0] position;

  integer                             slot;
  integer                             place;
  integer                             entry;

  // A commit never meets a stop because the state has already left RUN.
  // Gating it anyway keeps the counts kept at the stop exact.
  assign commit = commit_i & ~stop_i;
  assign check_write = commit & chk_req_fire_i & chk_req_write_i;
  assign check_read = commit & chk_req_fire_i & ~chk_req_write_i;
  assign ret_bus = commit & chk_ret_valid_i & chk_ret_bus_i;
  assign release_write = ret_bus & ~replay_valid;

  always @* begin
    for (slot = 0; slot < STORE_DEPTH; slot = slot + 1) begin
      store_words[slot*30+:30] = store_addr_q[slot][31:2];
      enq_slot[slot] = store_wr_q == slot[PTR_W-1:0];
    end
  end

  jf_lsc_bus_reqbuf #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_reqbuf (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .read_check_i  (check_read),
      .pop_i         (pop),
      .keep_i        (keep_buf),
      .store_valid_i (store_valid_q),
      .store_word_i  (store_words),
      .enq_slot_i    (enq_slot),
      .ready_o       (m_req_ready_o),
      .fire_o        (m_fire_o),
      .head_valid_o  (buf_valid),
      .head_write_o  (buf_write),
      .head_dev_o    (buf_dev),
      .head_checked_o(buf_checked),
      .head_hold_o   (buf_hold),
      .head_addr_o   (buf_addr),
      .head_wdata_o  (buf_wdata),
      .head_strb_o   (buf_strb),
      .head_parity_o (buf_parity),
      .head_bad_o    (buf_bad),
      .control_err_o (buf_control_err),
      .kept_o        (buf_kept),
      .empty_next_o  (buf_empty_next)
  );

  // queue head, parity checked as it would issue
  assign head_addr = store_addr_q[store_rd_q];
  assign head_wdata = store_wdata_q[store_rd_q];
  assign head_strb = store_strb_q[store_rd_q];
  assign head_present = store_valid_q[store_rd_q];
  assign head_cleared = head_present & ((checked_q != COUNT_ZERO) | check_write) &
      ((released_q != COUNT_ZERO) | release_write);
  assign head_bad = store_parity_q[store_rd_q] ^ (^{1'b1, head_addr, head_wdata, head_strb});
  assign head_ok = head_cleared & ~head_bad;

  // Port arbitration, a read leaving the buffer first. A write that waits
  // only stays in the queue, while a read that waits fills the request buffer
  // and costs M a cycle. A write that lost the port once takes it at the next
  // free edge. That mark is a flop, so the commit stays off the path into the
  // request buffer's entries.
  assign port_free = ~sys_valid_q | sys_req_ready_i;
  assign read_go = buf_valid & ~buf_write & ~buf_dev & ~buf_hold & read_room & port_free &
      ~write_first_q & ~stop_i;
  assign write_go = head_ok & port_free & ~read_go;
  assign write_first_d = (write_first_q | (head_ok & port_free & read_go)) & ~write_go;
  assign enq = buf_valid & buf_write & (store_count_q != COUNT_FULL) & ~stop_i;
  assign dev_ready = buf_valid & ~buf_write & buf_dev & buf_checked & ~sys_valid_q &
      (store_count_q == COUNT_ZERO) & reads_idle & ~stop_i;
  assign dev_ok = dev_ready & ~buf_bad;
  assign dev_go = dev_ok & ~replay_valid;
  assign pop = enq | read_go | dev_go | replay_go;
  assign read_accept = sys_valid_q & ~sys_write_q & sys_req_ready_i;

  jf_lsc_bus_reads #(
      .MAX_READS(MAX_READS)
  ) u_reads (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop_i          (stop_i),
      .load_i          (read_go | dev_go),
      .load_dev_i      (dev_go),
      .accept_i        (read_accept),
      .dev_ready_i     (dev_ok),
      .dev_addr_i      (buf_addr),
      .release_i       (ret_bus),
      .sys_rsp_valid_i (sys_rsp_valid_i),
      .sys_rsp_data_i  (sys_rsp_data_i),
      .sys_rsp_error_i (sys_rsp_error_i),
      .room_o          (read_room),
      .idle_o          (reads_idle),
      .out_empty_next_o(out_empty_next),
      .replay_valid_o  (replay_valid),
      .replay_go_o     (replay_go),
      .m_rsp_valid_o   (m_rsp_valid_o),
      .m_rsp_data_o    (m_rsp_data_o),
      .m_rsp_error_o   (m_rsp_error_o),
      .in_hold_o       (in_hold_o),
      .hold_set_o      (hold_set_o),
      .replay_held_o   (replay_held_o),
      .replay_fatal_o  (replay_fatal_o),
      .parity_err_o    (read_err)
  );

  // Checks and releases come in queue order, so the writes both checked and
  // released are the first min(checked, released) from the head. Some may
  // still wait in the request buffer behind a stalled system, and a stop
  // keeps those too, because their instructions have committed.
  assign done = (checked_q < released_q) ? checked_q : released_q;
  assign keep_queue = (done < store_count_q) ? done : store_count_q;
  assign keep_room = done - keep_queue;
  assign keep_buf = (keep_room > COUNT_TWO) ? 2'd2 : keep_room[1:0];

  always @* begin
    for (place = 0; place < STORE_DEPTH; place = place + 1) begin
      position = place[PTR_W-1:0] - store_rd_q;
      keep_slot[place] = {1'b0, position} < keep_queue;
    end
  end

  assign store_rd_d = store_rd_q + (write_go ? PTR_ONE : {PTR_W{1'b0}});

  always @* begin
    store_valid_d = store_valid_q;
    store_wr_d = store_wr_q;
    store_count_d = store_count_q;
    checked_d = checked_q;
    released_d = released_q;

    if (stop_i) begin
      store_valid_d = store_valid_q & keep_slot;
      store_wr_d = store_rd_q + keep_queue[PTR_W-1:0];
      store_count_d = keep_queue;
      checked_d = keep_queue + {{(COUNT_W - 2) {1'b0}}, buf_kept};
      released_d = checked_d;
    end else begin
      if (enq) begin
        store_valid_d[store_wr_q] = 1'b1;
        store_wr_d = store_wr_q + PTR_ONE;
        store_count_d = store_count_d + COUNT_ONE;
      end
      if (check_write) checked_d = checked_d + COUNT_ONE;
      if (release_write) released_d = released_d + COUNT_ONE;
    end

    if (write_go) begin
      store_valid_d[store_rd_q] = 1'b0;
      store_count_d = store_count_d - COUNT_ONE;
      checked_d = checked_d - COUNT_ONE;
      released_d = released_d - COUNT_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < STORE_DEPTH; entry = entry + 1) begin
        store_addr_q[entry]  <= 32'd0;
        store_wdata_q[entry] <= 32'd0;
        store_strb_q[entry]  <= 4'd0;
      end
      store_valid_q  <= {STORE_DEPTH{1'b0}};
      store_parity_q <= {STORE_DEPTH{1'b0}};
      store_rd_q     <= {PTR_W{1'b0}};
      store_wr_q     <= {PTR_W{1'b0}};
      store_count_q  <= COUNT_ZERO;
      checked_q      <= COUNT_ZERO;
      released_q     <= COUNT_ZERO;
    end else begin
      if (enq) begin
        store_addr_q[store_wr_q]   <= buf_addr;
        store_wdata_q[store_wr_q]  <= buf_wdata;
        store_strb_q[store_wr_q]   <= buf_strb;
        store_parity_q[store_wr_q] <= buf_parity ^ buf_dev;
      end
      store_valid_q <= store_valid_d;
      store_rd_q    <= store_rd_d;
      store_wr_q    <= store_wr_d;
      store_count_q <= store_count_d;
      checked_q     <= checked_d;
      released_q    <= released_d;
    end
  end

  // system port register, reads carry no data or strobes
  assign sys_valid_d = write_go | read_go | dev_go | (sys_valid_q & ~sys_req_ready_i);

  always @* begin
    sys_write_d = sys_write_q;
    sys_addr_d  = sys_addr_q;
    sys_wdata_d = sys_wdata_q;
    sys_strb_d  = sys_strb_q;
    if (read_go || dev_go) begin
      sys_write_d = 1'b0;
      sys_addr_d  = buf_addr;
      sys_wdata_d = 32'd0;
      sys_strb_d  = 4'd0;
    end else if (write_go) begin
      sys_write_d = 1'b1;
      sys_addr_d  = head_addr;
      sys_wdata_d = head_wdata;
      sys_strb_d  = head_strb;
    end
  end

  // The port parity is carried from the entry that loads the register rather
  // than computed again, which keeps the parity tree off the store queue read
  // path and lets an entry upset before the port fail the port check too. A
  // read's entry parity covers its unused data and strobes and the device
  // flag, which the port register does not hold.
  always @* begin
    sys_parity_d = sys_parity_q ^ (sys_valid_q & sys_req_ready_i);
    if (read_go || dev_go) begin
      sys_parity_d = ~(buf_parity ^ buf_dev ^ (^buf_wdata) ^ (^buf_strb));
    end else if (write_go) begin
      sys_parity_d = ~store_parity_q[store_rd_q];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_valid_q <= 1'b0;
      sys_write_q <= 1'b0;
      sys_addr_q  <= 32'd0;
      sys_wdata_q <= 32'd0;
      sys_strb_q  <= 4'd0;
    end else begin
      sys_valid_q <= sys_valid_d;
      sys_write_q <= sys_write_d;
      sys_addr_q  <= sys_addr_d;
      sys_wdata_q <= sys_wdata_d;
      sys_strb_q  <= sys_strb_d;
    end
  end

  // status flops
  assign bus_error_d = sys_wrsp_valid_i & sys_wrsp_error_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_err_q <= 1'b0;
      drained_q    <= 1'b0;
      bus_error_q  <= 1'b0;
    end else begin
      parity_err_q <= head_cleared & head_bad;
      drained_q    <= drained_d;
      bus_error_q  <= bus_error_d;
    end
  end

  // BUS_ERROR is set only while the error flop and its inverted copy agree
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_error_n_q <= 1'b1;
    end else begin
      bus_error_n_q <= ~bus_error_d;
    end
  end

  assign drained_d = ~sys_valid_d & out_empty_next & (store_count_d == COUNT_ZERO) & buf_empty_next;

  // Checks. The queue control and port register are checked every cycle, a
  // buffer entry as it leaves or before a device read issues. The queue
  // control keeps an inverted copy rather than a parity bit, because a parity
  // tree behind the drained and count logic does not fit the cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_first_q    <= 1'b0;
      control_copy_n_q <= {(STORE_DEPTH + 5 * COUNT_W) {1'b1}};
      sys_parity_q     <= 1'b0;
      control_err_q    <= 1'b0;
      request_err_q    <= 1'b0;
      port_err_q       <= 1'b0;
    end else begin
      write_first_q <= write_first_d;
      control_copy_n_q <= ~{store_valid_d, store_rd_d, store_wr_d, store_count_d, checked_d,
                            released_d, write_first_d, drained_d};
      sys_parity_q <= sys_parity_d;
      control_err_q <= ~&({store_valid_q, store_rd_q, store_wr_q, store_count_q, checked_q,
                           released_q, write_first_q, drained_q, bus_error_q} ^
                          {control_copy_n_q, bus_error_n_q});
      request_err_q <= (pop | dev_ready) & buf_bad;
      port_err_q <= port_bad;
    end
  end

  // The port register is also checked in the cycle it drives the port, and a
  // request that fails is held from the system. Its upset then never leaves,
  // and PORT_PARITY follows on the next edge.
  assign port_bad = ^{sys_valid_q, sys_write_q, sys_addr_q, sys_wdata_q, sys_strb_q, sys_parity_q};

  assign sys_req_valid_o = sys_valid_q & ~port_bad;
  assign sys_req_write_o = sys_write_q;
  assign sys_req_addr_o = sys_addr_q;
  assign sys_req_wdata_o = sys_wdata_q;
  assign sys_req_strb_o = sys_strb_q;
  assign queue_parity_err_o = parity_err_q;
  assign queue_control_err_o = control_err_q;
  assign request_err_o = request_err_q | buf_control_err;
  assign port_err_o = port_err_q;
  assign read_err_o = read_err;
  assign drained_o = drained_q;
  assign bus_error_o = bus_error_q & ~bus_error_n_q;

endmodule
