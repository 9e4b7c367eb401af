module jf_lsc_bus_formal #(
    parameter int STORE_DEPTH = 4,
    parameter int MAX_READS = 1,
    parameter int LAG = 1,
    parameter bit FREE_RESET = 1'b0,
    parameter bit INVARIANTS = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        m_req_valid_i,
    input logic        m_req_write_i,
    input logic [31:0] m_req_addr_i,
    input logic [31:0] m_req_wdata_i,
    input logic [ 3:0] m_req_strb_i,
    input logic        m_ret_valid_i,
    input logic        m_ret_bus_i,
    input logic        leave_i,
    input logic        enter_i,
    input logic        withdraw_i,
    input logic [31:0] dev0_base_i,
    input logic [31:0] dev0_mask_i,
    input logic [31:0] dev1_base_i,
    input logic [31:0] dev1_mask_i,
    input logic        sys_req_ready_i,
    input logic        sys_rsp_valid_i,
    input logic [31:0] sys_rsp_data_i,
    input logic        sys_rsp_error_i,
    input logic        sys_wrsp_valid_i,
    input logic        sys_wrsp_error_i
);

  // delay stages, compare input, group flags and check register
  localparam int CHECK_DEPTH = LAG + 3;

  localparam int BUFFER_DEPTH = 2;
  localparam int READ_SLOTS = 8;
  localparam int WRITE_SLOTS = 1 << $clog2(STORE_DEPTH + BUFFER_DEPTH + 1);
  localparam int WSLOT_W = $clog2(WRITE_SLOTS);
  localparam int WTAG_W = WSLOT_W + 1;
  localparam int RSLOT_W = $clog2(READ_SLOTS);
  localparam int RTAG_W = RSLOT_W + 1;
  localparam int OUT_W = $clog2(MAX_READS + 2) + 1;
  localparam int OWED_W = 4;
  localparam int PTR_W = $clog2(STORE_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int FLIGHT_W = $clog2(MAX_READS + 2);

  localparam logic [1:0] REPLAY_NONE = 2'd0;
  localparam logic [1:0] REPLAY_FLIGHT = 2'd1;
  localparam logic [1:0] REPLAY_HELD = 2'd2;

  logic        stop;
  logic        commit;
  logic        chk_valid;
  logic        chk_req_fire;
  logic        chk_req_write;
  logic        chk_ret_valid;
  logic        chk_ret_bus;

  logic        m_req_ready_o;
  logic        m_fire_o;
  logic        m_rsp_valid_o;
  logic [31:0] m_rsp_data_o;
  logic        m_rsp_error_o;
  logic        sys_req_valid_o;
  logic        sys_req_write_o;
  logic [31:0] sys_req_addr_o;
  logic [31:0] sys_req_wdata_o;
  logic [ 3:0] sys_req_strb_o;
  logic        in_hold_o;
  logic        drained_o;
  logic        queue_parity_err_o;
  logic        replay_fatal_o;
  logic        replay_held_o;
  logic        bus_error_o;

  jf_lsc_bus #(
      .STORE_DEPTH(STORE_DEPTH),
      .MAX_READS  (MAX_READS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop_i            (stop),
      .m_req_valid_i     (m_req_valid_i),
      .m_req_write_i     (m_req_write_i),
      .m_req_addr_i      (m_req_addr_i),
      .m_req_wdata_i     (m_req_wdata_i),
      .m_req_strb_i      (m_req_strb_i),
      .m_req_ready_o     (m_req_ready_o),
      .m_fire_o          (m_fire_o),
      .m_rsp_valid_o     (m_rsp_valid_o),
      .m_rsp_data_o      (m_rsp_data_o),
      .m_rsp_error_o     (m_rsp_error_o),
      .commit_i          (commit),
      .chk_req_fire_i    (chk_req_fire),
      .chk_req_write_i   (chk_req_write),
      .chk_ret_valid_i   (chk_ret_valid),
      .chk_ret_bus_i     (chk_ret_bus),
      .dev0_base_i       (dev0_base_i),
      .dev0_mask_i       (dev0_mask_i),
      .dev1_base_i       (dev1_base_i),
      .dev1_mask_i       (dev1_mask_i),
      .sys_req_valid_o   (sys_req_valid_o),
      .sys_req_ready_i   (sys_req_ready_i),
      .sys_req_write_o   (sys_req_write_o),
      .sys_req_addr_o    (sys_req_addr_o),
      .sys_req_wdata_o   (sys_req_wdata_o),
      .sys_req_strb_o    (sys_req_strb_o),
      .sys_rsp_valid_i   (sys_rsp_valid_i),
      .sys_rsp_data_i    (sys_rsp_data_i),
      .sys_rsp_error_i   (sys_rsp_error_i),
      .sys_wrsp_valid_i  (sys_wrsp_valid_i),
      .sys_wrsp_error_i  (sys_wrsp_error_i),
      .in_hold_o         (in_hold_o),
      .drained_o         (drained_o),
      .queue_parity_err_o(queue_parity_err_o),
      .replay_fatal_o    (replay_fatal_o),
      .replay_held_o     (replay_held_o),
      .bus_error_o       (bus_error_o)
  );

  // the same checker that Verilator binds into the unit
  jf_lsc_bus_checker #(
      .STORE_DEPTH (STORE_DEPTH),
      .MAX_READS   (MAX_READS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .READ_SLOTS  (READ_SLOTS)
  ) u_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .stop         (stop),
      .req_valid    (m_req_valid_i),
      .req_ready    (m_req_ready_o),
      .req_write    (m_req_write_i),
      .req_addr     (m_req_addr_i),
      .req_wdata    (m_req_wdata_i),
      .req_strb     (m_req_strb_i),
      .rsp_valid    (m_rsp_valid_o),
      .commit       (commit),
      .chk_req_fire (chk_req_fire),
      .chk_req_write(chk_req_write),
      .chk_ret_valid(chk_ret_valid),
      .chk_ret_bus  (chk_ret_bus),
      .dev0_base    (dev0_base_i),
      .dev0_mask    (dev0_mask_i),
      .dev1_base    (dev1_base_i),
      .dev1_mask    (dev1_mask_i),
      .sys_req_valid(sys_req_valid_o),
      .sys_req_ready(sys_req_ready_i),
      .sys_req_write(sys_req_write_o),
      .sys_req_addr (sys_req_addr_o),
      .sys_req_wdata(sys_req_wdata_o),
      .sys_req_strb (sys_req_strb_o),
      .sys_rsp_valid(sys_rsp_valid_i),
      .queue_head_ready(u_dut.head_ok),
      .buffer_pop      (u_dut.pop),
      .buffer_valid    (u_dut.buf_valid)
  );

  // reset in the first step, and in any step for the reset tasks
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    if (FREE_RESET) begin
      assume (!first || !rst_n);
    end else begin
      assume (rst_n == !first);
    end
  end

  // recovery state as the bus unit sees it
  logic run_q;
  logic stop_q;
  logic failed_q;
  logic drained_seen_q;
  logic run_d;
  logic m_run;
  logic withdraw;

  assign m_run = run_q || stop_q;
  assign stop = stop_q;
  assign withdraw = run_q && chk_valid && withdraw_i;

  // Transitions: a mismatch or rb_req leaves RUN on any edge, and a fatal
  // cause enters FAILED on the next edge. Check: a clean check withdrawn by
  // its control parity counts as a mismatch one edge later. DRAIN moves on
  // only after it saw the bus idle, and RESTORE takes any length here.
  always @* begin
    if (run_q) run_d = !leave_i && !withdraw && !queue_parity_err_o && !replay_fatal_o;
    else run_d = enter_i && drained_seen_q && !failed_q && !stop_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      stop_q         <= 1'b0;
      failed_q       <= 1'b0;
      drained_seen_q <= 1'b0;
    end else begin
      run_q    <= run_d;
      stop_q   <= run_q && !run_d;
      failed_q <= failed_q || queue_parity_err_o || replay_fatal_o;
      if (run_q || stop_q) drained_seen_q <= 1'b0;
      else if (drained_o) drained_seen_q <= 1'b1;
    end
  end

  // Check: M's cycle reaches the check register LAG + 3 edges later, and the
  // stop edge clears every valid bit on the way. Each cycle also carries
  // whether its retire was a device read's, for the invariants only.
  logic [CHECK_DEPTH-1:0] pipe_valid_q;
  logic [CHECK_DEPTH-1:0] pipe_fire_q;
  logic [CHECK_DEPTH-1:0] pipe_write_q;
  logic [CHECK_DEPTH-1:0] pipe_ret_q;
  logic [CHECK_DEPTH-1:0] pipe_bus_q;
  logic [CHECK_DEPTH-1:0] pipe_dev_q;

  logic                   fire;
  logic                   retire_bus;
  logic                   retire_dev;
  logic                   retire_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_fire_q  <= '0;
      pipe_write_q <= '0;
      pipe_ret_q   <= '0;
      pipe_bus_q   <= '0;
      pipe_dev_q   <= '0;
    end else if (stop_q) begin
      pipe_valid_q <= '0;
      pipe_fire_q  <= '0;
      pipe_write_q <= '0;
      pipe_ret_q   <= '0;
      pipe_bus_q   <= '0;
      pipe_dev_q   <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[CHECK_DEPTH-2:0], m_run};
      pipe_fire_q  <= {pipe_fire_q[CHECK_DEPTH-2:0], fire};
      pipe_write_q <= {pipe_write_q[CHECK_DEPTH-2:0], fire && m_req_write_i};
      pipe_ret_q   <= {pipe_ret_q[CHECK_DEPTH-2:0], m_ret_valid_i};
      pipe_bus_q   <= {pipe_bus_q[CHECK_DEPTH-2:0], retire_bus};
      pipe_dev_q   <= {pipe_dev_q[CHECK_DEPTH-2:0], retire_dev};
    end
  end

  // Commit: a valid clean check commits while the state is RUN
  assign chk_valid = pipe_valid_q[CHECK_DEPTH-1];
  assign commit = run_q && chk_valid && !withdraw_i;
  assign chk_req_fire = pipe_fire_q[CHECK_DEPTH-1];
  assign chk_req_write = pipe_write_q[CHECK_DEPTH-1];
  assign chk_ret_valid = pipe_ret_q[CHECK_DEPTH-1];
  assign chk_ret_bus = pipe_bus_q[CHECK_DEPTH-1];

  // The core's side, by the checker's tags: writes retired, reads answered,
  // and per write the older reads still owed to the core. The open device
  // read is followed with flags, because younger reads may run its tag round
  // while it waits to retire.
  logic [WTAG_W-1:0] core_retired_q;
  logic [RTAG_W-1:0] core_answered_q;
  logic [OWED_W-1:0] write_owed_q        [WRITE_SLOTS];
  logic              core_dev_q;
  logic [RTAG_W-1:0] core_dev_tag_q;
  logic              core_dev_checked_q;
  logic              core_dev_issued_q;
  logic              core_dev_answered_q;
  logic              replay_first_q;

  logic              dev_fire;
  logic [OWED_W-1:0] oldest_owed;
  logic [OWED_W-1:0] owed_now;
  logic              oldest_write_due;
  logic              dev_due;
  logic              answer;
  logic [WTAG_W-1:0] core_retired_d;
  logic [RTAG_W-1:0] core_answered_d;

  function automatic logic in_device(logic [31:0] addr);
    return (((addr ^ dev0_base_i) & dev0_mask_i) == '0 && dev0_mask_i != '0) ||
        (((addr ^ dev1_base_i) & dev1_mask_i) == '0 && dev1_mask_i != '0);
  endfunction

  assign fire = m_req_valid_i && m_req_ready_o;
  assign dev_fire = fire && !m_req_write_i && in_device(m_req_addr_i);
  assign answer = m_rsp_valid_o && core_answered_q != u_checker.read_accept_q;
  assign oldest_owed = write_owed_q[core_retired_q[WSLOT_W-1:0]];
  assign oldest_write_due = core_retired_q != u_checker.write_accept_q &&
      (oldest_owed == '0 || (oldest_owed == 1'b1 && m_rsp_valid_o));
  assign dev_due = core_dev_answered_q || m_rsp_valid_o;
  assign owed_now = OWED_W'(RTAG_W'(u_checker.read_accept_q - core_answered_q)) - OWED_W'(answer);
  assign retire_bus = m_ret_valid_i && m_ret_bus_i;
  assign retire_dev = retire_bus && core_dev_q;
  assign retire_write = retire_bus && !core_dev_q;
  assign core_retired_d = core_retired_q + WTAG_W'(retire_write);
  assign core_answered_d = core_answered_q + RTAG_W'(answer);

  always @* begin
    // Core contract: no request and no retire while run is low
    assume (!m_req_valid_i || m_run);
    assume (!m_ret_valid_i || m_run);
    // Core contract: ret_bus marks a retire
    assume (!m_ret_bus_i || m_ret_valid_i);
    // Core contract: retires come in order and after the request was
    // accepted, and a load, device read or not, retires with its data
    assume (!retire_bus || (core_dev_q ? dev_due : oldest_write_due));
    // Core contract: every instruction older than a device read has retired
    // by its request
    assume (!dev_fire || (core_retired_d == u_checker.write_accept_q && !(core_dev_q && !retire_dev) &&
                          core_answered_d == u_checker.read_accept_q));
    // Device reads and replay: after a restart with a replay in place the
    // pair reaches the same device read first
    assume (!(fire && replay_first_q) || dev_fire);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_retired_q      <= '0;
      core_answered_q     <= '0;
      core_dev_q          <= 1'b0;
      core_dev_tag_q      <= '0;
      core_dev_checked_q  <= 1'b0;
      core_dev_issued_q   <= 1'b0;
      core_dev_answered_q <= 1'b0;
      replay_first_q      <= 1'b0;
      for (int i = 0; i < WRITE_SLOTS; i++) write_owed_q[i] <= '0;
    end else if (stop_q) begin
      // the core drops unfinished work, and the unit every response it owes
      core_retired_q  <= u_checker.write_base + u_checker.write_keep;
      core_answered_q <= u_checker.read_base;
      core_dev_q      <= 1'b0;
      replay_first_q  <= u_checker.replay_q != REPLAY_NONE || u_checker.issue_dev;
      for (int i = 0; i < WRITE_SLOTS; i++) write_owed_q[i] <= '0;
    end else begin
      core_retired_q  <= core_retired_d;
      core_answered_q <= core_answered_d;
      if (fire) replay_first_q <= 1'b0;

      // a response answers the oldest owed read
      for (int i = 0; i < WRITE_SLOTS; i++) begin
        if (m_rsp_valid_o && write_owed_q[i] != '0) write_owed_q[i] <= write_owed_q[i] - 1'b1;
      end
      if (fire && m_req_write_i) write_owed_q[u_checker.write_accept_q[WSLOT_W-1:0]] <= owed_now;

      if (dev_fire) begin
        core_dev_q          <= 1'b1;
        core_dev_tag_q      <= u_checker.read_accept_q;
        core_dev_checked_q  <= 1'b0;
        core_dev_issued_q   <= 1'b0;
        core_dev_answered_q <= 1'b0;
      end else if (retire_dev) begin
        core_dev_q <= 1'b0;
      end else if (core_dev_q) begin
        if (u_checker.check_read && u_checker.read_check_q == core_dev_tag_q)
          core_dev_checked_q <= 1'b1;
        if (u_checker.issue_dev || u_checker.replay_answer) core_dev_issued_q <= 1'b1;
        if (m_rsp_valid_o) core_dev_answered_q <= 1'b1;
      end
    end
  end

  // Register map: a write of the device regions is refused while the cores run
  logic [31:0] dev0_base_q;
  logic [31:0] dev0_mask_q;
  logic [31:0] dev1_base_q;
  logic [31:0] dev1_mask_q;

  always @(posedge clk) begin
    dev0_base_q <= dev0_base_i;
    dev0_mask_q <= dev0_mask_i;
    dev1_base_q <= dev1_base_i;
    dev1_mask_q <= dev1_mask_i;
  end

  always @* begin
    if (m_run) begin
      assume (dev0_base_i == dev0_base_q && dev0_mask_i == dev0_mask_q);
      assume (dev1_base_i == dev1_base_q && dev1_mask_i == dev1_mask_q);
    end
  end

  // tags and counts for the invariants
  logic [WTAG_W-1:0] write_accept;
  logic [WTAG_W-1:0] write_check;
  logic [WTAG_W-1:0] write_release;
  logic [WTAG_W-1:0] write_base;
  logic [RTAG_W-1:0] read_accept;
  logic [RTAG_W-1:0] read_check;
  logic [RTAG_W-1:0] read_base;
  logic              port_read;
  logic              dev_left;
  logic [       1:0] replay;

  assign write_accept = u_checker.write_accept_q;
  assign write_check = u_checker.write_check_q;
  assign write_release = u_checker.write_release_q;
  assign write_base = u_checker.write_base;
  assign read_accept = u_checker.read_accept_q;
  assign read_check = u_checker.read_check_q;
  assign read_base = u_checker.read_base;
  assign port_read = sys_req_valid_o && !sys_req_write_o;
  assign dev_left = core_dev_issued_q || u_checker.issue_dev || u_checker.replay_answer;
  assign replay = u_checker.replay_q;

  logic [            3:0] pipe_writes;
  logic [            3:0] pipe_reads;
  logic [            3:0] pipe_write_retires;
  logic [CHECK_DEPTH-1:0] pipe_devs;
  logic [CHECK_DEPTH-1:0] release_after_check;
  logic [CHECK_DEPTH-1:0] write_after_dev;
  logic [            4:0] fires_older;
  logic [            4:0] retires_from;
  logic [     RTAG_W-1:0] reads_before_dev;

  always @* begin
    pipe_writes = '0;
    pipe_reads = '0;
    pipe_write_retires = '0;
    pipe_devs = pipe_valid_q & pipe_dev_q;
    for (int s = 0; s < CHECK_DEPTH; s++) begin
      pipe_writes += 4'(pipe_valid_q[s] && pipe_fire_q[s] && pipe_write_q[s]);
      pipe_reads += 4'(pipe_valid_q[s] && pipe_fire_q[s] && !pipe_write_q[s]);
      pipe_write_retires += 4'(pipe_valid_q[s] && pipe_bus_q[s] && !pipe_dev_q[s]);
    end

    // a write retire commits after the check of its own request
    for (int s = 0; s < CHECK_DEPTH; s++) begin
      fires_older  = 5'(WTAG_W'(write_check - write_release));
      retires_from = '0;
      for (int t = s; t < CHECK_DEPTH; t++) begin
        if (t > s) fires_older += 5'(pipe_valid_q[t] && pipe_fire_q[t] && pipe_write_q[t]);
        retires_from += 5'(pipe_valid_q[t] && pipe_bus_q[t] && !pipe_dev_q[t]);
      end
      release_after_check[s] = retires_from <= fires_older;
    end

    // a write retire behind a device read retire commits after it
    for (int s = 0; s < CHECK_DEPTH; s++) begin
      write_after_dev[s] = !(pipe_valid_q[s] && pipe_bus_q[s] && !pipe_dev_q[s]);
      for (int t = s + 1; t < CHECK_DEPTH; t++) begin
        if (pipe_devs[t]) write_after_dev[s] = 1'b1;
      end
    end

    // reads whose checks come before the device read retire
    reads_before_dev = '0;
    for (int t = 1; t < CHECK_DEPTH; t++) begin
      for (int u = 0; u < t; u++) begin
        if (pipe_devs[u] && pipe_fire_q[t] && !pipe_write_q[t]) reads_before_dev += 1'b1;
      end
    end
  end

  // Invariants of the harness and the checker. They name no state of the
  // unit, so they hold whatever the unit's internals are.
  always @* begin
    if (INVARIANTS && rst_n && !first) begin
      inv_write_tags :
      assert (WTAG_W'(write_release - write_base) <= WTAG_W'(write_check - write_base) &&
              WTAG_W'(write_check - write_base) <= WTAG_W'(write_accept - write_base) &&
              WTAG_W'(write_accept - write_base) <= WTAG_W'(STORE_DEPTH + BUFFER_DEPTH) &&
              WTAG_W'(core_retired_q - write_release) <= WTAG_W'(write_accept - write_release));

      // reads answered to the core are those issued and no longer in flight
      inv_answered :
      assert (RTAG_W'(read_base - core_answered_q) <= RTAG_W'(read_accept - core_answered_q) &&
              RTAG_W'(read_base - core_answered_q) == RTAG_W'(u_checker.outstanding_q) +
              RTAG_W'(port_read) - RTAG_W'(u_checker.dropped_q) + RTAG_W'(u_checker.replay_answer));

      // checks and retires on their way match the tags
      inv_pipe_quiet :
      assert (((pipe_fire_q | pipe_ret_q) & ~pipe_valid_q) == '0 && (pipe_write_q & ~pipe_fire_q) == '0 &&
              (pipe_bus_q & ~pipe_ret_q) == '0 && (pipe_dev_q & ~pipe_bus_q) == '0 &&
              (pipe_devs & (pipe_devs - 1'b1)) == '0);
      if (run_q) begin
        inv_pipe_tags :
        assert (WTAG_W'(write_accept - write_check) == WTAG_W'(pipe_writes) &&
                RTAG_W'(read_accept - read_check) == RTAG_W'(pipe_reads) &&
                WTAG_W'(core_retired_q - write_release) == WTAG_W'(pipe_write_retires) &&
                release_after_check == '1);
      end
      if (!run_q && !stop_q) begin
        inv_pipe_idle :
        assert (pipe_valid_q == '0 && write_check == write_accept && write_release == write_accept &&
                core_retired_q == write_accept && read_check == read_accept && !core_dev_q);
      end
      if (run_q || drained_seen_q) begin
        inv_none_dropped : assert (u_checker.dropped_q == '0);
      end

      // the open device read is checked, then issued, then answered
      if (core_dev_q) begin
        inv_device_order :
        assert ((!core_dev_answered_q || core_dev_issued_q) && (!core_dev_issued_q || core_dev_checked_q) &&
                (core_dev_checked_q ||
                 RTAG_W'(core_dev_tag_q - read_check) < RTAG_W'(read_accept - read_check)) &&
                (dev_left || (RTAG_W'(core_dev_tag_q - read_base) < RTAG_W'(read_accept - read_base) &&
                              u_checker.read_dev_q[RSLOT_W'(core_dev_tag_q)])) &&
                (!core_dev_issued_q || core_dev_answered_q || replay == REPLAY_FLIGHT) &&
                (core_dev_answered_q || (core_answered_q == core_dev_tag_q && read_accept != core_dev_tag_q)));
      end
      if (!stop_q && pipe_devs != '0 && core_dev_q) begin
        inv_device_behind :
        assert (!core_dev_checked_q && RTAG_W'(core_dev_tag_q - read_check) >= reads_before_dev);
      end

      // A replay belongs to the open device read, to its retire on the way or
      // to the device read met first after a restart. It is held from the
      // answer until that retire commits, and no write retire overtakes it.
      if (!stop_q && (pipe_devs != '0 || (core_dev_q && core_dev_answered_q))) begin
        inv_replay_due : assert (replay == REPLAY_HELD);
      end
      if (!stop_q && replay != REPLAY_NONE) begin
        inv_replay_owner :
        assert ((core_dev_q || pipe_devs != '0 || replay_first_q) && write_after_dev == '1);
      end
      if (replay_first_q) begin
        inv_replay_restart :
        assert (!core_dev_q && core_retired_q == write_accept && read_accept == read_base &&
                (pipe_valid_q & (pipe_fire_q | pipe_bus_q)) == '0 && replay != REPLAY_NONE);
      end
    end
  end

  // Invariants on the unit's internal state, as the RTL stands: store queue,
  // request buffer and read tracker against the checker's tags. A change of
  // the request buffer needs inv_buffer_writes, inv_buffer_reads and
  // inv_buffer_checks adapted.
  logic                   head_write;
  logic                   head_read;
  logic                   tail_write;
  logic                   tail_read;
  logic                   head_dev;
  logic                   tail_dev;
  logic [            1:0] buffer_writes;
  logic [            1:0] buffer_reads;
  logic [     WTAG_W-1:0] head_write_tag;
  logic [     WTAG_W-1:0] tail_write_tag;
  logic [     RTAG_W-1:0] tail_read_tag;
  logic [     RTAG_W-1:0] read_ahead;
  logic [     RTAG_W-1:0] read_behind;
  logic [STORE_DEPTH-1:0] slots_ok;

  assign head_write = u_dut.u_reqbuf.head_valid_q && u_dut.u_reqbuf.head_q[0];
  assign head_read = u_dut.u_reqbuf.head_valid_q && !u_dut.u_reqbuf.head_q[0];
  assign tail_write = u_dut.u_reqbuf.tail_valid_q && u_dut.u_reqbuf.tail_q[0];
  assign tail_read = u_dut.u_reqbuf.tail_valid_q && !u_dut.u_reqbuf.tail_q[0];
  assign head_dev = u_dut.u_reqbuf.head_q[69];
  assign tail_dev = u_dut.u_reqbuf.tail_q[69];
  assign buffer_writes = 2'(head_write) + 2'(tail_write);
  assign buffer_reads = 2'(head_read) + 2'(tail_read);
  assign head_write_tag = write_base + WTAG_W'(u_dut.store_count_q);
  assign tail_write_tag = write_accept - 1'b1;
  assign tail_read_tag = read_accept - 1'b1;
  assign read_ahead = read_check - read_base;
  assign read_behind = read_base - read_check;

  // each slot from the read pointer on holds the next write tag
  always @* begin
    for (int i = 0; i < STORE_DEPTH; i++) begin
      slots_ok[i] =
          u_dut.store_valid_q[u_dut.store_rd_q + PTR_W'(i)] == (COUNT_W'(i) < u_dut.store_count_q) &&
          (COUNT_W'(i) >= u_dut.store_count_q ||
           (u_dut.store_addr_q[u_dut.store_rd_q + PTR_W'(i)] ==
            u_checker.write_addr_q[WSLOT_W'(write_base + WTAG_W'(i))] &&
            u_dut.store_wdata_q[u_dut.store_rd_q + PTR_W'(i)] ==
            u_checker.write_wdata_q[WSLOT_W'(write_base + WTAG_W'(i))] &&
            u_dut.store_strb_q[u_dut.store_rd_q + PTR_W'(i)] ==
            u_checker.write_strb_q[WSLOT_W'(write_base + WTAG_W'(i))]));
    end
  end

  logic parity_ok;
  always @* begin
    parity_ok = !u_dut.port_bad &&
        (!u_dut.u_reqbuf.head_valid_q || !(^u_dut.u_reqbuf.head_q)) &&
        (!u_dut.u_reqbuf.tail_valid_q || !(^u_dut.u_reqbuf.tail_q));
    for (int i = 0; i < STORE_DEPTH; i++) begin
      if (u_dut.store_valid_q[i] &&
          (u_dut.store_parity_q[i] != ^{1'b1, u_dut.store_addr_q[i], u_dut.store_wdata_q[i],
                                       u_dut.store_strb_q[i]}))
        parity_ok = 1'b0;
    end
  end

  always @* begin
    if (INVARIANTS && rst_n && !first) begin
      inv_store_count :
      assert (u_dut.store_count_q <= COUNT_W'(STORE_DEPTH) &&
              u_dut.store_wr_q == u_dut.store_rd_q + u_dut.store_count_q[PTR_W-1:0] &&
              WTAG_W'(write_accept - write_base) == WTAG_W'(u_dut.store_count_q) + WTAG_W'(buffer_writes) &&
              WTAG_W'(u_dut.checked_q) == WTAG_W'(write_check - write_base) &&
              WTAG_W'(u_dut.released_q) == WTAG_W'(write_release - write_base));
      inv_store_slots : assert (slots_ok == '1);
      inv_parity : assert (parity_ok);

      // Buffered writes follow the queue in tag order, each owes the core the
      // reads before it, and one behind a read is not retired.
      inv_buffer_writes :
      assert ((!u_dut.u_reqbuf.tail_valid_q || u_dut.u_reqbuf.head_valid_q) &&
              (!head_write ||
               (u_dut.u_reqbuf.head_q[68:1] == {u_checker.write_strb_q[WSLOT_W'(head_write_tag)],
                                                u_checker.write_wdata_q[WSLOT_W'(head_write_tag)],
                                                u_checker.write_addr_q[WSLOT_W'(head_write_tag)]} &&
                write_owed_q[WSLOT_W'(head_write_tag)] ==
                OWED_W'(RTAG_W'(read_accept - RTAG_W'(tail_read) - core_answered_q)))) &&
              (!tail_write ||
               (u_dut.u_reqbuf.tail_q[68:1] == {u_checker.write_strb_q[WSLOT_W'(tail_write_tag)],
                                                u_checker.write_wdata_q[WSLOT_W'(tail_write_tag)],
                                                u_checker.write_addr_q[WSLOT_W'(tail_write_tag)]} &&
                write_owed_q[WSLOT_W'(tail_write_tag)] == OWED_W'(RTAG_W'(read_accept - core_answered_q)) &&
                (!head_read || core_retired_q != write_accept))));

      // Buffered reads are the ones not yet issued, with the writes accepted
      // before each, and a buffered device read is the core's open one.
      inv_buffer_reads :
      assert (RTAG_W'(read_accept - read_base) == RTAG_W'(buffer_reads) &&
              (!head_read ||
               (u_dut.u_reqbuf.head_q[32:1] == u_checker.read_addr_q[RSLOT_W'(read_base)] &&
                head_dev == u_checker.read_dev_q[RSLOT_W'(read_base)] &&
                u_checker.read_writes_q[RSLOT_W'(read_base)] == write_accept - WTAG_W'(tail_write) &&
                (!head_dev || (core_dev_q && !dev_left && core_dev_tag_q == read_base)))) &&
              (!tail_read ||
               (u_dut.u_reqbuf.tail_q[32:1] == u_checker.read_addr_q[RSLOT_W'(tail_read_tag)] &&
                tail_dev == u_checker.read_dev_q[RSLOT_W'(tail_read_tag)] &&
                u_checker.read_writes_q[RSLOT_W'(tail_read_tag)] == write_accept &&
                (!tail_dev || (core_dev_q && !dev_left && core_dev_tag_q == tail_read_tag)))));

      // read checks go first to reads that left unchecked, then to the buffer
      inv_buffer_checks :
      assert ((read_behind != '0 && read_behind <= RTAG_W'(CHECK_DEPTH)) ?
              (u_dut.u_reqbuf.gone_q == 4'(read_behind) && !(head_read && u_dut.u_reqbuf.head_checked_q) &&
               !(tail_read && u_dut.u_reqbuf.tail_checked_q)) :
              (u_dut.u_reqbuf.gone_q == '0 && read_ahead <= RTAG_W'(buffer_reads) &&
               (!head_read || u_dut.u_reqbuf.head_checked_q == (read_ahead != '0)) &&
               (!tail_read || u_dut.u_reqbuf.tail_checked_q == (read_ahead > RTAG_W'(head_read)))));

      inv_reads :
      assert (u_dut.u_reads.out_q == FLIGHT_W'(u_checker.outstanding_q) &&
              u_dut.u_reads.flight_q == FLIGHT_W'(u_checker.outstanding_q) + FLIGHT_W'(port_read) &&
              u_dut.u_reads.drop_q == FLIGHT_W'(u_checker.dropped_q) &&
              u_checker.dropped_q <= u_checker.outstanding_q + OUT_W'(port_read) &&
              u_checker.outstanding_q + OUT_W'(port_read) <= OUT_W'(MAX_READS));
      // a head write passed over at the port is marked in the design
      inv_write_passed :
      assert ((!u_checker.write_passed_q || u_dut.write_first_q || u_checker.issue_write) &&
              (!u_checker.write_candidate_q || u_checker.issue_write || u_dut.write_first_q));

      inv_replay :
      assert (u_dut.u_reads.dev_q == (replay == REPLAY_FLIGHT || u_checker.issue_dev) &&
              u_dut.u_reads.replay_valid_q == (replay == REPLAY_HELD) && replay != 2'd3 &&
              (replay == REPLAY_NONE || u_checker.issue_dev ||
               u_dut.u_reads.replay_addr_q == u_checker.replay_addr_q) &&
              (!u_checker.issue_dev || u_dut.u_reads.replay_addr_q == sys_req_addr_o) &&
              (replay != REPLAY_FLIGHT || u_checker.outstanding_q + OUT_W'(port_read) != '0));
    end
  end

endmodule
