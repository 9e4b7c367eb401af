module jf_lsc_bus_checker #(
    parameter int STORE_DEPTH  = 8,
    parameter int MAX_READS    = 4,
    parameter int BUFFER_DEPTH = 2,
    parameter int READ_SLOTS   = 16
) (
    clk,
    rst_n,
    stop,
    req_valid,
    req_ready,
    req_write,
    req_addr,
    req_wdata,
    req_strb,
    rsp_valid,
    commit,
    chk_req_fire,
    chk_req_write,
    chk_ret_valid,
    chk_ret_bus,
    dev0_base,
    dev0_mask,
    dev1_base,
    dev1_mask,
    sys_req_valid,
    sys_req_ready,
    sys_req_write,
    sys_req_addr,
    sys_req_wdata,
    sys_req_strb,
    sys_rsp_valid,
    queue_head_ready,
    buffer_pop,
    buffer_valid
);

  // Every write the core has in flight fits, with one spare slot, so a tag
  // difference never wraps.
  localparam int WRITE_SLOTS = 1 << $clog2(STORE_DEPTH + BUFFER_DEPTH + 1);
  localparam int WSLOT_W = $clog2(WRITE_SLOTS);
  localparam int WTAG_W = WSLOT_W + 1;
  localparam int RSLOT_W = $clog2(READ_SLOTS);
  localparam int RTAG_W = RSLOT_W + 1;
  localparam int OUT_W = $clog2(MAX_READS + 2) + 1;

  localparam logic [1:0] REPLAY_NONE = 2'd0;
  localparam logic [1:0] REPLAY_FLIGHT = 2'd1;
  localparam logic [1:0] REPLAY_HELD = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic stop;
  input logic req_valid;
  input logic req_ready;
  input logic req_write;
  input logic [31:0] req_addr;
  input logic [31:0] req_wdata;
  input logic [3:0] req_strb;
  input logic rsp_valid;
  input logic commit;
  input logic chk_req_fire;
  input logic chk_req_write;
  input logic chk_ret_valid;
  input logic chk_ret_bus;
  input logic [31:0] dev0_base;
  input logic [31:0] dev0_mask;
  input logic [31:0] dev1_base;
  input logic [31:0] dev1_mask;
  input logic sys_req_valid;
  input logic sys_req_ready;
  input logic sys_req_write;
  input logic [31:0] sys_req_addr;
  input logic [31:0] sys_req_wdata;
  input logic [3:0] sys_req_strb;
  input logic sys_rsp_valid;
  // the store queue head is a checked, released write with good parity
  input logic queue_head_ready;
  input logic buffer_pop;
  input logic buffer_valid;

  // writes by tag: accepted, checked, released and issued in order
  logic [WTAG_W-1:0] write_accept_q;
  logic [WTAG_W-1:0] write_check_q;
  logic [WTAG_W-1:0] write_release_q;
  logic [WTAG_W-1:0] write_issue_q;
  logic [31:0] write_addr_q[WRITE_SLOTS];
  logic [31:0] write_wdata_q[WRITE_SLOTS];
  logic [3:0] write_strb_q[WRITE_SLOTS];

  // reads by tag, with the writes accepted before each one
  logic [RTAG_W-1:0] read_accept_q;
  logic [RTAG_W-1:0] read_check_q;
  logic [RTAG_W-1:0] read_issue_q;
  logic [31:0] read_addr_q[READ_SLOTS];
  logic read_dev_q[READ_SLOTS];
  logic [WTAG_W-1:0] read_writes_q[READ_SLOTS];

  // system port and replay
  logic port_held_q;
  logic port_busy_q;
  logic [OUT_W-1:0] outstanding_q;
  logic [OUT_W-1:0] dropped_q;
  logic [1:0] replay_q;
  logic [31:0] replay_addr_q;

  // bounded write wait
  logic write_candidate_q;
  logic write_passed_q;
  logic port_free;

  logic accept;
  logic accept_write;
  logic accept_read;
  logic accept_dev;
  logic check_write;
  logic check_read;
  logic ret_bus;
  logic release_write;
  logic fresh;
  logic issue_write;
  logic issue_read;
  logic issue_dev;
  logic read_accept;
  logic taken;
  logic replay_answer;

  logic [WTAG_W-1:0] write_pending;
  logic [WTAG_W-1:0] write_checked;
  logic [WTAG_W-1:0] write_released;
  logic [WTAG_W-1:0] write_base;
  logic [WTAG_W-1:0] write_keep;
  logic [RTAG_W-1:0] read_pending;
  logic [RTAG_W-1:0] read_checked;
  logic [RTAG_W-1:0] read_base;
  logic [OUT_W-1:0] outstanding_next;
  logic [WSLOT_W-1:0] write_head;
  logic [RSLOT_W-1:0] read_head;
  logic head_checked;
  logic head_write_checked;
  logic head_write_released;

  function automatic logic in_device(logic [31:0] addr, logic [31:0] base0, logic [31:0] mask0,
                                     logic [31:0] base1, logic [31:0] mask1);
    return (((addr ^ base0) & mask0) == '0 && mask0 != '0) ||
        (((addr ^ base1) & mask1) == '0 && mask1 != '0);
  endfunction

  // events seen at the ports
  assign accept = req_valid && req_ready && !stop;
  assign accept_write = accept && req_write;
  assign accept_read = accept && !req_write;
  assign accept_dev = accept_read && in_device(
      req_addr, dev0_base, dev0_mask, dev1_base, dev1_mask
  );
  assign check_write = commit && chk_req_fire && chk_req_write;
  assign check_read = commit && chk_req_fire && !chk_req_write;
  assign ret_bus = commit && chk_ret_valid && chk_ret_bus;
  assign release_write = ret_bus && replay_q != REPLAY_HELD;
  assign fresh = sys_req_valid && !port_held_q;
  assign issue_write = fresh && sys_req_write;
  assign issue_read = fresh && !sys_req_write;
  assign read_accept = sys_req_valid && sys_req_ready && !sys_req_write;
  assign taken = sys_rsp_valid && outstanding_q != '0;
  assign replay_answer = rsp_valid && !taken;
  assign port_free = !sys_req_valid || sys_req_ready;

  // the oldest write and read not yet issued
  assign write_head = write_issue_q[WSLOT_W-1:0];
  assign read_head = read_issue_q[RSLOT_W-1:0];
  assign issue_dev = issue_read && read_dev_q[read_head];
  assign write_pending = write_accept_q - write_issue_q;
  assign write_checked = write_check_q - write_issue_q;
  assign write_released = write_release_q - write_issue_q;
  assign read_pending = read_accept_q - read_issue_q;
  assign read_checked = read_check_q - read_issue_q;
  assign head_write_checked = write_checked != '0 && write_checked <= write_pending;
  assign head_write_released = write_released != '0 && write_released <= write_pending;
  assign head_checked = read_checked != '0 && read_checked <= read_pending;

  // A stop keeps the writes both checked and released, counted from the
  // oldest one left after this edge's issue.
  assign write_base = write_issue_q + WTAG_W'(issue_write);
  assign write_keep = (write_check_q + WTAG_W'(check_write) - write_base) <
      (write_release_q + WTAG_W'(release_write) - write_base) ?
      write_check_q + WTAG_W'(check_write) - write_base :
      write_release_q + WTAG_W'(release_write) - write_base;
  assign read_base = read_issue_q + RTAG_W'(issue_read || replay_answer);
  assign outstanding_next = outstanding_q + OUT_W'(read_accept) - OUT_W'(taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_accept_q  <= '0;
      write_check_q   <= '0;
      write_release_q <= '0;
      write_issue_q   <= '0;
      read_accept_q   <= '0;
      read_check_q    <= '0;
      read_issue_q    <= '0;
      port_held_q     <= 1'b0;
      port_busy_q     <= 1'b0;
      write_candidate_q <= 1'b0;
      write_passed_q  <= 1'b0;
      outstanding_q   <= '0;
      dropped_q       <= '0;
      replay_q        <= REPLAY_NONE;
      replay_addr_q   <= '0;
      for (int i = 0; i < WRITE_SLOTS; i++) begin
        write_addr_q[i]  <= '0;
        write_wdata_q[i] <= '0;
        write_strb_q[i]  <= '0;
      end
      for (int i = 0; i < READ_SLOTS; i++) begin
        read_addr_q[i]   <= '0;
        read_dev_q[i]    <= 1'b0;
        read_writes_q[i] <= '0;
      end
    end else begin
      port_held_q   <= sys_req_valid && !sys_req_ready;
      port_busy_q   <= sys_req_valid;

      // A ready head write at a free edge that is not on the port one edge
      // later was passed over, and keeps that mark until it issues.
      write_candidate_q <= port_free && queue_head_ready;
      if (issue_write) write_passed_q <= 1'b0;
      else if (write_candidate_q) write_passed_q <= 1'b1;
      outstanding_q <= outstanding_next;

      if (accept_write) begin
        write_addr_q[write_accept_q[WSLOT_W-1:0]]  <= req_addr;
        write_wdata_q[write_accept_q[WSLOT_W-1:0]] <= req_wdata;
        write_strb_q[write_accept_q[WSLOT_W-1:0]]  <= req_strb;
      end
      if (accept_read) begin
        read_addr_q[read_accept_q[RSLOT_W-1:0]]   <= req_addr;
        read_dev_q[read_accept_q[RSLOT_W-1:0]]    <= accept_dev;
        read_writes_q[read_accept_q[RSLOT_W-1:0]] <= write_accept_q;
      end

      // a stop drops every request not both checked and released
      write_issue_q <= write_base;
      read_issue_q  <= read_base;
      if (stop) begin
        write_accept_q <= write_base + write_keep;
        write_check_q <= write_base + write_keep;
        write_release_q <= write_base + write_keep;
        read_accept_q <= read_base;
        read_check_q <= read_base;
        dropped_q <= outstanding_next + OUT_W'(sys_req_valid && !sys_req_ready && !sys_req_write);
      end else begin
        write_accept_q  <= write_accept_q + WTAG_W'(accept_write);
        write_check_q   <= write_check_q + WTAG_W'(check_write);
        write_release_q <= write_release_q + WTAG_W'(release_write);
        read_accept_q   <= read_accept_q + RTAG_W'(accept_read);
        read_check_q    <= read_check_q + RTAG_W'(check_read);
        if (taken && dropped_q != '0) dropped_q <= dropped_q - 1'b1;
      end

      // the response after a device read is its own, because it issues alone
      if (issue_dev) begin
        replay_q      <= REPLAY_FLIGHT;
        replay_addr_q <= sys_req_addr;
      end else if (replay_q == REPLAY_FLIGHT && taken) begin
        replay_q <= REPLAY_HELD;
      end else if (replay_q == REPLAY_HELD && ret_bus) begin
        replay_q <= REPLAY_NONE;
      end
    end
  end

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // writes issue in order, once, and only after their check and release
  a_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_write || write_pending != '0)
  else $error("a write issued with no write accepted and pending");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_write ||
                   (sys_req_addr == write_addr_q[write_head] &&
                    sys_req_wdata == write_wdata_q[write_head] &&
                    sys_req_strb == write_strb_q[write_head]))
  else
    $error(
        "write issued out of order: %h, oldest pending %h", sys_req_addr, write_addr_q[write_head]
    );

  a_write_checked :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_write || head_write_checked)
  else $error("write %h issued before its request was checked", sys_req_addr);

  a_write_released :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_write || head_write_released)
  else $error("write %h issued before its retire committed", sys_req_addr);

  // reads leave in order
  a_read_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_read || read_pending != '0)
  else $error("a read issued with no read accepted and pending");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_read || sys_req_addr == read_addr_q[read_head])
  else
    $error("read issued out of order: %h, oldest pending %h", sys_req_addr, read_addr_q[read_head]);

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OUT_W'(MAX_READS))
  else $error("%0d reads outstanding", outstanding_q);

  // a device read issues alone, checked, after every older write, and once
  a_device_checked :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_dev || head_checked)
  else $error("device read %h issued before its request was checked", sys_req_addr);

  a_device_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_dev || write_issue_q == read_writes_q[read_head])
  else $error("device read %h issued with an older write not issued", sys_req_addr);

  a_device_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_dev || (!port_busy_q && outstanding_q == '0))
  else $error("device read %h issued with the port or a read busy", sys_req_addr);

  a_device_once :
  assert property (@(posedge clk) disable iff (!rst_n) !issue_dev || replay_q == REPLAY_NONE)
  else $error("device read %h issued while a device read is in flight or replayed", sys_req_addr);

  // a replayed answer goes to the same device read, checked
  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_answer ||
                   (replay_q == REPLAY_HELD && read_pending != '0 && read_dev_q[read_head] &&
                    read_addr_q[read_head] == replay_addr_q && head_checked))
  else $error("response to the core without a system response or a matching replay");

  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_answer && issue_read))
  else $error("replayed answer on the edge a read issued");

  // responses after a stop are dropped, others pass
  a_response_passed :
  assert property (@(posedge clk) disable iff (!rst_n) !taken || rsp_valid == (dropped_q == '0))
  else $error("system response %0s the core", rsp_valid ? "reached" : "did not reach");

  // the checks and retires that the comparator delivers have a request to go to
  a_check_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !check_write || write_check_q != write_accept_q)
  else $error("write check with no unchecked write");

  a_check_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !check_read || read_check_q != read_accept_q)
  else $error("read check with no unchecked read");

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) !release_write || write_release_q != write_accept_q)
  else $error("bus retire with no unreleased write and no replay");

  a_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_candidate_q && write_passed_q) ||
                   issue_write)
  else $error("a write passed over once was passed over again at a free port edge");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending < WTAG_W'(WRITE_SLOTS))
  else $error("%0d writes pending", write_pending);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending < RTAG_W'(READ_SLOTS))
  else $error("%0d reads pending", read_pending);

  /* verilator lint_on SYNCASYNCNET */

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) write_pending == WTAG_W'(STORE_DEPTH + BUFFER_DEPTH));

  c_write_issued :
  cover property (@(posedge clk) disable iff (!rst_n) issue_write);

  c_stop_drop :
  cover property (@(posedge clk) disable iff (!rst_n) stop && write_keep != '0 &&
                  write_keep < write_accept_q - write_base);

  c_device_issued :
  cover property (@(posedge clk) disable iff (!rst_n) issue_dev);

  c_write_passed :
  cover property (@(posedge clk) disable iff (!rst_n) write_candidate_q && write_passed_q);

  c_replay_answer :
  cover property (@(posedge clk) disable iff (!rst_n) replay_answer);

  // The buffer's entry registers are read only while valid, which the
  // equivalence proof of their reset values relies on.
  assert property (@(posedge clk) disable iff (!rst_n) !buffer_pop || buffer_valid)
  else $error("request buffer popped while empty");

endmodule
