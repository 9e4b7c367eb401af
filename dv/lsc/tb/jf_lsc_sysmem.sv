module jf_lsc_sysmem (
    input  logic        clk,
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  logic        req_write_i,
    input  logic [31:0] req_addr_i,
    input  logic [31:0] req_wdata_i,
    input  logic [ 3:0] req_strb_i,
    output logic        rsp_valid_o,
    output logic [31:0] rsp_data_o,
    output logic        rsp_error_o,
    output logic        wrsp_valid_o,
    output logic        wrsp_error_o
);

  import jf_lsc_tb_pkg::*;

  typedef struct {
    longint due;
    logic [31:0] data;
    bit error;
  } response_t;

  // the system is not reset with jf_lsc, so it counts its own cycles
  longint now = 0;
  longint last_read_due = 0;
  longint last_write_due = 0;
  response_t reads[$];
  response_t writes[$];

  initial begin
    req_ready_o  = 0;
    rsp_valid_o  = 0;
    rsp_data_o   = '0;
    rsp_error_o  = 0;
    wrsp_valid_o = 0;
    wrsp_error_o = 0;
  end

  function automatic longint latency(int unsigned lo, int unsigned hi);
    if (hi > lo) return longint'($urandom_range(hi, lo));
    return longint'(lo);
  endfunction

  function automatic void accept_read(logic [31:0] addr, output logic [31:0] data,
                                      output bit error);
    error = 0;
    if (in_region(addr, DEV0_BASE, DEV_MASK)) begin
      data = fifo_value(dev0_pops);
      dev0_pops++;
    end else if (in_region(addr, DEV1_BASE, DEV_MASK)) begin
      data = counter_value(dev1_reads);
      dev1_reads++;
    end else if (sys_cfg.read_errors && in_region(addr, ERR_BASE, DEV_MASK)) begin
      data  = '0;
      error = 1;
    end else data = mem_read(addr);
  endfunction

  function automatic void accept_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
    if (in_region(addr, DEV0_BASE, DEV_MASK) || in_region(addr, DEV1_BASE, DEV_MASK)) begin
      dev_log.push_back('{addr: addr, data: data, strb: strb});
      if (addr == IRQ_ACK_ADDR) irq_acks++;
    end else mem_write(addr, data, strb);
  endfunction

  always @(posedge clk) begin
    response_t r;
    now++;

    if (req_valid_i && req_ready_o) begin
      if (req_write_i) begin
        accept_write(req_addr_i, req_wdata_i, req_strb_i);
        r.due = now + latency(sys_cfg.wlatency_min, sys_cfg.wlatency_max) - 1;
        if (r.due <= last_write_due) r.due = last_write_due + 1;
        r.data  = '0;
        r.error = $urandom_range(99, 0) < sys_cfg.write_error_percent;
        if (r.error) sys_write_errors++;
        last_write_due = r.due;
        writes.push_back(r);
      end else begin
        accept_read(req_addr_i, r.data, r.error);
        r.due = now + latency(sys_cfg.latency_min, sys_cfg.latency_max) - 1;
        if (r.due <= last_read_due) r.due = last_read_due + 1;
        last_read_due = r.due;
        reads.push_back(r);
      end
    end

    // responses in request order
    if (reads.size() > 0 && reads[0].due <= now) begin
      r = reads.pop_front();
      rsp_valid_o <= 1;
      rsp_data_o  <= r.data;
      rsp_error_o <= r.error;
    end else if (sys_stray_read) begin
      sys_stray_read = 0;
      rsp_valid_o <= 1;
      rsp_data_o  <= 32'h5A5A_5A5A;
      rsp_error_o <= 0;
    end else begin
      rsp_valid_o <= 0;
      rsp_data_o  <= '0;
      rsp_error_o <= 0;
    end

    sys_pending = reads.size() + writes.size();
    if (writes.size() > 0 && writes[0].due <= now) begin
      r = writes.pop_front();
      wrsp_valid_o <= 1;
      wrsp_error_o <= r.error;
    end else if (sys_stray_write) begin
      sys_stray_write = 0;
      wrsp_valid_o <= 1;
      wrsp_error_o <= 1;
    end else begin
      wrsp_valid_o <= 0;
      wrsp_error_o <= 0;
    end
  end

  // backpressure, drawn between edges
  always @(negedge clk) req_ready_o = $urandom_range(99, 0) < sys_cfg.ready_percent;

  function automatic int outstanding_reads();
    return reads.size();
  endfunction

endmodule
