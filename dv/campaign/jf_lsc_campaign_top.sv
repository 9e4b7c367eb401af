module jf_lsc_campaign_top #(
    parameter int LAG = 2,
    parameter int STATE_WORDS = 40,
    parameter int MISC_W = 64,
    parameter int IN_W = 16,
    parameter int STORE_DEPTH = 8,
    parameter int RETIRE_DIST = 2,
    parameter int MAX_READS = 4
) (
    input logic clk,
    input logic rst_n
);

  import jf_lsc_tb_pkg::*;
  import jf_lsc_ref_pkg::*;
  import jf_lsc_tests_pkg::*;

  // workload
  localparam int PROGRAM_LENGTH = 1000;
  localparam int QUIET_CYCLES = 64;

  // behavioral Jackfish-FCU, one recoverable line and one pair sequencer
  localparam int FCU_SYNC = 3;
  localparam int FCU_LIMIT = 3;
  localparam int FCU_WINDOW = 1024;
  localparam int FCU_TIMEOUT = 4096;

  localparam int FCU_ACTIVE = 0;
  localparam int FCU_RB_REQ = 1;
  localparam int FCU_RB_DROP = 2;
  localparam int FCU_OBSERVE = 3;
  localparam int FCU_ISOLATED = 4;

  jf_lsc_tb_if tb_if ();
  assign tb_if.clk   = clk;
  assign tb_if.rst_n = rst_n;

  jf_lsc_ref_model model;
  jf_lsc_apb_host host;
  jf_lsc_tests tests;

  logic pair_rb_req;
  logic pair_isolate;

  `include "jf_lsc_env.svh"

  // run record
  longint edge_count = 0;
  longint edge_limit;
  longint start_edge = -1;
  longint end_edge = -1;
  longint report_edge = -1;
  longint fatal_edge = -1;
  longint isolate_edge = -1;
  int mismatch_rises = 0;
  int rollbacks = 0;
  string outcome = "done";
  string trace[$];
  logic [31:0] halt_pc;
  bit final_request = 0;
  bit final_done = 0;

  always @(posedge clk) begin
    if (rst_n) edge_count <= edge_count + 1;
  end

  // system port trace, device reads marked apart
  always @(posedge clk) begin
    if (rst_n && sys_req_valid && sys_req_ready) begin
      if (sys_req_write)
        trace.push_back(
            $sformatf(
            "W %0d %08h %08h %1h", edge_count + 1, sys_req_addr, sys_req_wdata, sys_req_strb));
      else if (is_device(sys_req_addr))
        trace.push_back($sformatf("D %0d %08h", edge_count + 1, sys_req_addr));
      else trace.push_back($sformatf("R %0d %08h", edge_count + 1, sys_req_addr));
    end
  end

  // first report at the pins, irq_o carries the internal faults
  logic last_mismatch = 0;
  always @(posedge clk) begin
    if (rst_n && start_edge >= 0) begin
      if (report_edge < 0 && (tb_if.mismatch || tb_if.fatal || tb_if.irq))
        report_edge = edge_count + 1;
      if (fatal_edge < 0 && tb_if.fatal) fatal_edge = edge_count + 1;
      if (tb_if.mismatch && !last_mismatch) mismatch_rises++;
      last_mismatch = tb_if.mismatch;
    end
  end

  // rollback sequencer
  int fcu_state = FCU_ACTIVE;
  int fcu_attempt = 0;
  int fcu_timer = 0;
  bit fcu_recur = 0;
  bit fcu_final = 0;
  logic [FCU_SYNC-1:0] mismatch_sync = '0;
  logic [FCU_SYNC-1:0] ack_sync = '0;
  logic mismatch_seen = 0;

  initial begin
    pair_rb_req  = 0;
    pair_isolate = 0;
  end

  always @(posedge clk) begin
    bit occurrence;
    bit ack;
    mismatch_sync = {mismatch_sync[FCU_SYNC-2:0], tb_if.mismatch};
    ack_sync = {ack_sync[FCU_SYNC-2:0], tb_if.rb_ack};
    occurrence = mismatch_sync[FCU_SYNC-1] && !mismatch_seen;
    mismatch_seen = mismatch_sync[FCU_SYNC-1];
    ack = ack_sync[FCU_SYNC-1];
    case (fcu_state)
      FCU_ACTIVE: begin
        if (occurrence) begin
          fcu_attempt = 1;
          fcu_recur   = 0;
          fcu_timer   = 0;
          fcu_final   = 0;
          fcu_state   = FCU_RB_REQ;
        end else if (final_request && !final_done && !ack) begin
          fcu_final = 1;
          fcu_timer = 0;
          fcu_state = FCU_RB_REQ;
        end
      end
      FCU_RB_REQ, FCU_RB_DROP: begin
        fcu_recur |= occurrence;
        fcu_timer++;
        if (fcu_timer >= FCU_TIMEOUT) begin
          fcu_state = FCU_ISOLATED;
        end else if (fcu_state == FCU_RB_REQ && ack) begin
          fcu_state = FCU_RB_DROP;
        end else if (fcu_state == FCU_RB_DROP && !ack) begin
          if (fcu_final) begin
            final_done = 1;
            fcu_state  = FCU_ACTIVE;
          end else begin
            rollbacks++;
            fcu_timer = 0;
            fcu_state = FCU_OBSERVE;
            if (fcu_recur) fcu_state = fcu_attempt < FCU_LIMIT ? FCU_RB_REQ : FCU_ISOLATED;
            if (fcu_recur && fcu_attempt < FCU_LIMIT) fcu_attempt++;
            fcu_recur = 0;
          end
        end
      end
      FCU_OBSERVE: begin
        fcu_timer++;
        if (occurrence) begin
          fcu_timer = 0;
          fcu_state = fcu_attempt < FCU_LIMIT ? FCU_RB_REQ : FCU_ISOLATED;
          if (fcu_attempt < FCU_LIMIT) fcu_attempt++;
        end else if (fcu_timer >= FCU_WINDOW) begin
          fcu_attempt = 0;
          fcu_state   = FCU_ACTIVE;
        end
      end
      default: ;
    endcase
    if (fcu_state == FCU_ISOLATED && isolate_edge < 0) isolate_edge = edge_count + 1;
    pair_rb_req  <= fcu_state == FCU_RB_REQ;
    pair_isolate <= fcu_state == FCU_ISOLATED;
  end

  function automatic bit core_idle(int c);
    if (c == 0) return g_core[0].core.pc == halt_pc && g_core[0].core.queue.size() == 0;
    return g_core[1].core.pc == halt_pc && g_core[1].core.queue.size() == 0;
  endfunction

  function automatic bit pair_quiet();
    return core_idle(0) && core_idle(1) && sys_pending == 0 && !sys_req_valid && !tb_if.mismatch &&
        fcu_state == FCU_ACTIVE && !pair_rb_req && !tb_if.rb_ack;
  endfunction

  task automatic wait_edges(int n);
    repeat (n) @(negedge clk);
  endtask

  // the run ends once the pair has sat at the halt with nothing in flight for QUIET_CYCLES
  task automatic run_to_end();
    int quiet = 0;
    while (edge_count < edge_limit) begin
      @(negedge clk);
      if (tb_if.fatal || pair_isolate) begin
        outcome = tb_if.fatal ? "failed" : "isolated";
        wait_edges(QUIET_CYCLES);
        return;
      end
      quiet = pair_quiet() ? quiet + 1 : 0;
      if (quiet == QUIET_CYCLES) begin
        end_edge = edge_count - longint'(QUIET_CYCLES);
        return;
      end
    end
    outcome = "limit";
  endtask

  // one more rollback writes the safe state into both cores for the final compare
  task automatic final_rollback();
    final_request = 1;
    while (!final_done && edge_count < edge_limit + 2 * FCU_TIMEOUT) @(negedge clk);
    if (!final_done) begin
      outcome = "unacknowledged";
      return;
    end
    while (!(run[0] && run[1]) && edge_count < edge_limit + 3 * FCU_TIMEOUT) @(negedge clk);
    wait_edges(QUIET_CYCLES);
  endtask

  localparam int NUM_READOUT = 16;
  localparam logic [11:0] READOUT[NUM_READOUT] = '{
      LSC_REG_CTRL,
      LSC_REG_STATUS,
      LSC_REG_BOOT_PC,
      LSC_REG_DEV0_BASE,
      LSC_REG_DEV0_MASK,
      LSC_REG_DEV1_BASE,
      LSC_REG_DEV1_MASK,
      LSC_REG_SYNDROME,
      LSC_REG_MISMATCH_CYCLE_LO,
      LSC_REG_MISMATCH_CYCLE_HI,
      LSC_REG_MISMATCH_COUNT,
      LSC_REG_ECC_CORRECTED,
      LSC_REG_BUS_ERROR,
      LSC_REG_SELFTEST,
      LSC_REG_IRQ_ENABLE,
      LSC_REG_IRQ_STATUS
  };

  task automatic write_record(string path);
    int fd;
    logic [31:0] value;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "campaign: cannot write %s", path);
    $fdisplay(fd, "outcome %s", outcome);
    $fdisplay(fd, "window %0d %0d", start_edge, end_edge);
    $fdisplay(fd, "report %0d fatal %0d isolate %0d mismatches %0d rollbacks %0d", report_edge,
              fatal_edge, isolate_edge, mismatch_rises, rollbacks);
    foreach (trace[k]) $fdisplay(fd, "%s", trace[k]);
    for (int k = 0; k < NUM_READOUT; k++) begin
      host.read(READOUT[k], value);
      $fdisplay(fd, "lsc %03h %08h", READOUT[k], value);
    end

    // the cycle counter is kept as its distance from the edge of the read
    host.read(LSC_REG_CYCLE_LO, value);
    $fdisplay(fd, "lsc %03h %08h", LSC_REG_CYCLE_LO, value - 32'(edge_count));
    host.read(LSC_REG_CYCLE_HI, value);
    $fdisplay(fd, "lsc %03h %08h", LSC_REG_CYCLE_HI, value);

    for (int k = 0; k < STATE_WORDS; k++)
      $fdisplay(fd, "core %0d %08h %08h", k, g_core[0].core.regs[k], g_core[1].core.regs[k]);
    $fdisplay(fd, "core pc %08h %08h", g_core[0].core.pc, g_core[1].core.pc);
    foreach (sys_mem[word]) $fdisplay(fd, "mem %08h %08h", {word, 2'b00}, sys_mem[word]);
    foreach (dev_log[k])
      $fdisplay(fd, "dev %08h %08h %1h", dev_log[k].addr, dev_log[k].data, dev_log[k].strb);
    $fdisplay(fd, "devices %0d %0d %0d", dev0_pops, dev1_reads, irq_acks);
    $fdisplay(fd, "end");
    $fclose(fd);
  endtask

  initial begin
    string path;
    jf_lsc_tests::prog_cfg_t workload;
    if (!$value$plusargs("OUT=%s", path)) $fatal(1, "campaign: +OUT= is missing");
    if (!$value$plusargs("LIMIT=%d", edge_limit)) edge_limit = 100_000;
    process::self().srandom(1);
    tb_if.in = '0;
    fault_clear();
    model = new(LAG, STATE_WORDS, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST, MAX_READS);
    host = new(tb_if);
    tests = new(tb_if, host, model, LAG, STATE_WORDS, MISC_W, IN_W, STORE_DEPTH, RETIRE_DIST,
                MAX_READS);

    // memory and device traffic under backpressure
    sys_cfg = '{85, 1, 6, 1, 4, 0, 0};
    workload = tests.default_program();
    workload.length = PROGRAM_LENGTH;
    workload.device_percent = 6;
    workload.device_write_percent = 5;
    tests.make_program(workload);
    halt_pc = tests.halt_pc;

    // start-up as software does it
    @(posedge rst_n);
    wait_edges(4);
    host.write(LSC_REG_DEV0_BASE, DEV0_BASE);
    host.write(LSC_REG_DEV0_MASK, DEV_MASK);
    host.write(LSC_REG_DEV1_BASE, DEV1_BASE);
    host.write(LSC_REG_DEV1_MASK, DEV_MASK);
    tests.set_device_view(DEV0_BASE, DEV_MASK, DEV1_BASE, DEV_MASK);
    host.write(LSC_REG_BOOT_PC, tests.boot_pc);
    host.write(LSC_REG_IRQ_ENABLE, 32'h7F);
    host.write(LSC_REG_CTRL, 32'h3);
    start_edge = edge_count;

    run_to_end();
    if (outcome == "done") final_rollback();
    write_record(path);
    $finish;
  end

endmodule
