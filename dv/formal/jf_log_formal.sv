module jf_log_formal #(
    parameter int NUM_FAULTS = 16,
    parameter int LOG_DEPTH  = 8,
    parameter bit CHECK_FLOW = 1'b1,
    parameter bit DEPOSIT    = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_FAULTS*3-1:0] code_i,
    input logic [             6:0] internal_i,
    input logic                    pop_i,
    input logic                    ff_clear_i,
    input logic                    overflow_clear_i,
    input logic                    watch_pick
);

  `include "jf_defs.vh"

  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int COUNT_W = 7;
  localparam [TS_W-1:0] TS_RESET = {{(TS_W - 2) {1'b1}}, 2'b00};
  localparam [31:0] DEPOSIT_LOW = 32'hFFFF_FFFC;

  logic [COUNT_W-1:0] count_o;
  logic               head_valid_o;
  logic [INDEX_W-1:0] head_index_o;
  logic [  SEV_W-1:0] head_sev_o;
  logic               head_esc_o;
  logic [   TS_W-1:0] head_ts_o;
  logic [  OVF_W-1:0] overflow_o;
  logic               overflow_grew_o;
  logic               ff_valid_o;
  logic [INDEX_W-1:0] ff_index_o;
  logic [  SEV_W-1:0] ff_sev_o;
  logic               ff_esc_o;
  logic [   TS_W-1:0] ff_ts_o;
  logic               parity_err_o;
  logic               vote_err_o;

  jf_log #(
      .NUM_FAULTS(NUM_FAULTS),
      .LOG_DEPTH (LOG_DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .code_i          (code_i),
      .internal_i      (internal_i),
      .pop_i           (pop_i),
      .ff_clear_i      (ff_clear_i),
      .overflow_clear_i(overflow_clear_i),
      .count_o         (count_o),
      .head_valid_o    (head_valid_o),
      .head_index_o    (head_index_o),
      .head_sev_o      (head_sev_o),
      .head_esc_o      (head_esc_o),
      .head_ts_o       (head_ts_o),
      .overflow_o      (overflow_o),
      .overflow_grew_o (overflow_grew_o),
      .ff_valid_o      (ff_valid_o),
      .ff_index_o      (ff_index_o),
      .ff_sev_o        (ff_sev_o),
      .ff_esc_o        (ff_esc_o),
      .ff_ts_o         (ff_ts_o),
      .parity_err_o    (parity_err_o),
      .vote_err_o      (vote_err_o)
  );

  // reset in the first step only, or no reset from a deposited timestamp
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  // codes as the classifier makes them, an escalated code always has a severity
  always @* begin
    assume (rst_n == !(first && !DEPOSIT));
    for (int i = 0; i < NUM_FAULTS; i++) begin
      assume (code_i[i*CODE_W+:CODE_W] == '0 || code_i[i*CODE_W+:SEV_W] != SEV_IGNORE);
    end
  end

  // reference timestamp, reads t - 3 in cycle t
  logic [TS_W-1:0] ref_ts;
  logic [TS_W-1:0] ts_prev;
  logic            ts_prev_valid;

  if (DEPOSIT) begin : g_deposit
    always @(posedge clk) begin
      ref_ts        <= ref_ts + 1'b1;
      ts_prev       <= u_dut.ts_vote;
      ts_prev_valid <= !first;
    end
    always @* begin
      if (first) begin
        assume (ref_ts[31:0] == DEPOSIT_LOW);
        assume (!ts_prev_valid);
        assume (u_dut.ts_a == ref_ts && u_dut.ts_b == ref_ts && u_dut.ts_c == ref_ts);
      end
    end
  end else begin : g_reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_ts        <= TS_RESET;
        ts_prev       <= TS_RESET;
        ts_prev_valid <= 1'b0;
      end else begin
        ref_ts        <= ref_ts + 1'b1;
        ts_prev       <= u_dut.ts_vote;
        ts_prev_valid <= 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      p_ts_reference : assert (u_dut.ts_vote == ref_ts);
      p_ts_copies_agree : assert (u_dut.ts_a == u_dut.ts_b && u_dut.ts_b == u_dut.ts_c);
      if (ts_prev_valid) begin
        p_ts_step : assert (u_dut.ts_vote == ts_prev + 1'b1);
      end
    end
  end

  // FIFO and queue bounds
  logic [COUNT_W-1:0] count_prev;
  logic               write_prev;
  logic               popped;
  logic               popped_prev;

  assign popped = pop_i & (count_o != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev  <= '0;
      write_prev  <= 1'b0;
      popped_prev <= 1'b0;
    end else begin
      count_prev  <= count_o;
      write_prev  <= u_dut.fifo_write;
      popped_prev <= popped;
    end
  end

  if (!DEPOSIT) begin : g_bounds
    always @* begin
      if (rst_n) begin
        p_count_bound : assert (count_o <= COUNT_W'(LOG_DEPTH));
        p_full : assert (u_dut.fifo_full == (count_o == COUNT_W'(LOG_DEPTH)));
        p_no_write_full : assert (!(u_dut.fifo_write && u_dut.fifo_full));
        p_count_step :
        assert (count_o == count_prev + COUNT_W'(write_prev) - COUNT_W'(popped_prev));
        p_head_valid : assert (head_valid_o == (count_o != '0));
        p_queue_bound : assert (u_dut.u_queue.occupancy_q <= 2'd2);
      end
    end
  end

  if (CHECK_FLOW) begin : g_flow
    // one presented cycle, recorded the first time watch_pick is high
    logic [    NUM_INT-1:0] internal_prev;
    logic [    NUM_INT-1:0] internal_rise;
    logic                   watch_armed;
    logic [NUM_SLOTS*3-1:0] watch_codes;
    logic [       TS_W-1:0] watch_ts;
    logic [     CODE_W-1:0] watch_code;

    assign internal_rise = internal_i & ~internal_prev;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        internal_prev <= '0;
        watch_armed   <= 1'b0;
        watch_codes   <= '0;
        watch_ts      <= '0;
      end else begin
        internal_prev <= internal_i;
        if (watch_pick && !watch_armed) begin
          watch_armed <= 1'b1;
          for (int i = 0; i < NUM_FAULTS; i++) watch_codes[i*3+:3] <= code_i[i*CODE_W+:CODE_W];
          for (int i = 0; i < NUM_INT; i++) begin
            watch_codes[(NUM_FAULTS+i)*3+:3] <= internal_rise[i] ? {1'b0, SEV_FATAL} : 3'b000;
          end
          watch_ts <= ref_ts;
        end
      end
    end

    always @* begin
      watch_code = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (u_dut.write_index == INDEX_W'(i)) watch_code = watch_codes[i*3+:3];
      end
    end

    // last entry written
    logic               last_valid;
    logic [INDEX_W-1:0] last_index;
    logic [   TS_W-1:0] last_ts;
    logic [   TS_W-1:0] write_step;

    assign write_step = u_dut.write_ts - last_ts;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid <= 1'b0;
        last_index <= '0;
        last_ts    <= '0;
      end else if (u_dut.fifo_write) begin
        last_valid <= 1'b1;
        last_index <= u_dut.write_index;
        last_ts    <= u_dut.write_ts;
      end
    end

    always @* begin
      if (rst_n && u_dut.fifo_write) begin
        // entries come from the presented vector with its timestamp
        p_write_past : assert ($signed(ref_ts - u_dut.write_ts) > 0);
        if (watch_armed && u_dut.write_ts == watch_ts) begin
          p_write_presented : assert (watch_code != '0 && u_dut.write_code == watch_code);
        end

        // timestamp order, rising index within one timestamp
        if (last_valid) begin
          p_write_order :
          assert (($signed(
              write_step
          ) > 0) || (write_step == '0 && u_dut.write_index > last_index));
        end
      end
    end

    always @* begin
      if (rst_n) begin
        c_full : cover (count_o == COUNT_W'(LOG_DEPTH) && u_dut.head_drop);
        c_arrival_overflow : cover (u_dut.arrival_drop);
        c_watched_written :
        cover (u_dut.fifo_write && watch_armed && u_dut.write_ts == watch_ts &&
                                   u_dut.write_index > INDEX_W'(NUM_FAULTS));
      end
    end
  end

endmodule
