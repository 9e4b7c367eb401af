module jf_log_fifo_formal #(
    parameter int LOG_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        write_i,
    input logic [77:0] write_word_i,
    input logic        pop_i,
    input logic        track_pick
);

  localparam int WORD_W = 78;
  localparam int COUNT_W = 7;

  logic [COUNT_W-1:0] count_o;
  logic               full_o;
  logic               head_valid_o;
  logic [ WORD_W-1:0] head_word_o;
  logic               parity_bad_o;

  jf_log_fifo #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_i     (write_i),
      .write_word_i(write_word_i),
      .pop_i       (pop_i),
      .count_o     (count_o),
      .full_o      (full_o),
      .head_valid_o(head_valid_o),
      .head_word_o (head_word_o),
      .parity_bad_o(parity_bad_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  // the queue never writes a full FIFO
  always @* begin
    assume (rst_n == !first);
    assume (!(write_i && full_o));
  end

  localparam int ADDR_W = $clog2(LOG_DEPTH);

  logic [ WORD_W-1:0] stored_tracked;
  logic [ WORD_W-1:0] stored_third;

  logic               popped;
  logic [COUNT_W-1:0] count_prev;
  logic               write_prev;
  logic               popped_prev;

  assign popped = pop_i && count_o != '0;

  // one written word, followed until it is popped
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [COUNT_W-1:0] depth;
  logic [ WORD_W-1:0] word;

  assign stored_tracked = u_dut.u_ram.g_flops.mem_q[u_dut.read_ptr_q+ADDR_W'(ahead)];
  assign stored_third   = u_dut.u_ram.g_flops.mem_q[u_dut.read_ptr_q+ADDR_W'(2)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_prev  <= '0;
      write_prev  <= 1'b0;
      popped_prev <= 1'b0;
      tracking    <= 1'b0;
      ahead       <= '0;
      depth       <= '0;
      word        <= '0;
    end else begin
      count_prev  <= count_o;
      write_prev  <= write_i;
      popped_prev <= popped;
      if (!tracking) begin
        if (write_i && track_pick) begin
          tracking <= 1'b1;
          ahead    <= count_o - COUNT_W'(popped);
          depth    <= count_o - COUNT_W'(popped);
          word     <= write_word_i;
        end
      end else if (popped) begin
        if (ahead == '0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      p_count_bound : assert (count_o <= COUNT_W'(LOG_DEPTH));
      p_full : assert (full_o == (count_o == COUNT_W'(LOG_DEPTH)));
      p_count_step : assert (count_o == count_prev + COUNT_W'(write_prev) - COUNT_W'(popped_prev));
      p_head_valid : assert (head_valid_o == (count_o != '0));

      // words leave in the order written, unchanged
      if (tracking && ahead == '0) begin
        p_head_tracked : assert (head_valid_o && head_word_o == word);
      end

      // where the tracked word and the read-ahead word are kept, which makes
      // the order inductive
      p_pointers : assert (u_dut.write_ptr_q == u_dut.read_ptr_q + ADDR_W'(count_o));
      p_tracked_held : assert (!tracking || ahead < count_o);
      if (tracking && ahead == 7'd1) begin
        p_tracked_second : assert (u_dut.second_q == word);
      end
      if (tracking && ahead >= 7'd2) begin
        p_tracked_stored : assert (stored_tracked == word);
      end
      if (count_o >= 7'd3) begin
        p_read_ahead : assert (u_dut.third_word == stored_third);
      end
      p_bypass : assert (!u_dut.bypass_q || count_o == 7'd3);
    end
  end

  always @* begin
    if (rst_n) begin
      c_full_pop_write : cover (full_o && popped && tracking);
      c_tracked_last : cover (tracking && ahead == '0 && depth == COUNT_W'(LOG_DEPTH - 1));
      c_wrapped : cover (tracking && ahead == '0 && depth >= 7'd3 && u_dut.read_ptr_q == 3'd7);
    end
  end

endmodule
