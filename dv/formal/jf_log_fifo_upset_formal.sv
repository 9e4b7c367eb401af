module jf_log_fifo_upset_formal #(
    parameter int LOG_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        write_i,
    input logic [ 3:0] write_data_i,
    input logic        pop_i,
    input logic [ 4:0] upset_sel
);

  localparam int WORD_W = 78;
  localparam int COUNT_W = 7;
  localparam int NUM_SITES = 31;

  // Four data bits with their parity are enough to tell entries apart, and keep the
  // solver away from the unused width of the word.
  logic [WORD_W-1:0] write_word_i;
  assign write_word_i = {^write_data_i, {(WORD_W - 5) {1'b0}}, write_data_i};

  logic [COUNT_W-1:0] count_o;
  logic               full_o;
  logic               head_valid_o;
  logic [ WORD_W-1:0] head_word_o;
  logic               parity_bad_o;
  logic [COUNT_W-1:0] ref_count_o;
  logic               ref_full_o;
  logic               ref_head_valid_o;
  logic [ WORD_W-1:0] ref_head_word_o;
  logic               ref_parity_bad_o;

  // the sby script inverts one control flop output of u_dut per cycle, chosen by upset_sel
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

  jf_log_fifo #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_i     (write_i),
      .write_word_i(write_word_i),
      .pop_i       (pop_i),
      .count_o     (ref_count_o),
      .full_o      (ref_full_o),
      .head_valid_o(ref_head_valid_o),
      .head_word_o (ref_head_word_o),
      .parity_bad_o(ref_parity_bad_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  logic upset;
  assign upset = upset_sel != '0 && upset_sel <= 5'(NUM_SITES);

  // the queue never writes a full FIFO
  always @* begin
    assume (rst_n == !first);
    assume (!(write_i && ref_full_o));
  end

  // The store is not reset, so both stores start from the same unknown words.
  // Outputs can then differ only through the upsets.
  for (genvar word = 0; word < LOG_DEPTH; word++) begin : g_store
    always @* begin
      if (first) begin
        assume (u_dut.u_ram.g_flops.mem_q[word] == u_ref.u_ram.g_flops.mem_q[word]);
      end
    end
  end

  always @* begin
    if (first) begin
      assume (u_dut.u_ram.g_flops.rd_data_q == u_ref.u_ram.g_flops.rd_data_q);
    end
  end

  // Control words as read in the upset copy, with the bit that the script inverts
  // for each value of upset_sel: copy A 1 to 15, copy B 16 to 30, parity 31.
  localparam int CONTROL_W = 15;
  logic [CONTROL_W-1:0] dut_a;
  logic [CONTROL_W-1:0] dut_b;
  logic [CONTROL_W-1:0] ref_a;
  logic [CONTROL_W-1:0] ref_b;
  logic [CONTROL_W-1:0] flip_a;
  logic [CONTROL_W-1:0] flip_b;
  logic                 flip_par;

  assign dut_a = {u_dut.bypass_q, u_dut.head_valid_q, u_dut.write_ptr_q, u_dut.read_ptr_q, u_dut.count_q};
  assign dut_b = {
    u_dut.u_bypass_b.value_q, u_dut.u_head_valid_b.value_q, u_dut.u_write_ptr_b.value_q, u_dut.u_read_ptr_b.value_q, u_dut.u_count_b.value_q
  };
  assign ref_a = {u_ref.bypass_q, u_ref.head_valid_q, u_ref.write_ptr_q, u_ref.read_ptr_q, u_ref.count_q};
  assign ref_b = {
    u_ref.u_bypass_b.value_q, u_ref.u_head_valid_b.value_q, u_ref.u_write_ptr_b.value_q, u_ref.u_read_ptr_b.value_q, u_ref.u_count_b.value_q
  };

  always @* begin
    flip_a = '0;
    flip_b = '0;
    flip_par = 1'b0;
    if (upset_sel >= 5'd1 && upset_sel <= 5'd15) flip_a[upset_sel-5'd1] = 1'b1;
    if (upset_sel >= 5'd16 && upset_sel <= 5'd30) flip_b[upset_sel-5'd16] = 1'b1;
    if (upset_sel == 5'd31) flip_par = 1'b1;
  end

  // any single control bit upset per cycle leaves every output as in the reference
  always @* begin
    if (rst_n) begin
      p_count : assert (count_o == ref_count_o);
      p_full : assert (full_o == ref_full_o);
      p_head_valid : assert (head_valid_o == ref_head_valid_o);
      p_head_word : assert (head_word_o == ref_head_word_o);
      p_detected : assert (parity_bad_o == (upset || ref_parity_bad_o));

      // the reference keeps its copies equal and its parity right
      p_ref_copies : assert (ref_a == ref_b);
      p_ref_parity : assert (u_ref.control_par_q == ^ref_a);

      // the upset copy holds the reference state apart from the bit read inverted
      p_state_a : assert (dut_a == (ref_a ^ flip_a));
      p_state_b : assert (dut_b == (ref_b ^ flip_b));
      p_state_par : assert (u_dut.control_par_q == (u_ref.control_par_q ^ flip_par));
      p_state_words : assert (u_dut.head_q == u_ref.head_q && u_dut.second_q == u_ref.second_q &&
          u_dut.bypass_word_q == u_ref.bypass_word_q &&
          u_dut.u_ram.g_flops.rd_data_q == u_ref.u_ram.g_flops.rd_data_q);
    end
  end

  for (genvar word = 0; word < LOG_DEPTH; word++) begin : g_store_equal
    always @* begin
      if (rst_n) begin
        p_store : assert (u_dut.u_ram.g_flops.mem_q[word] == u_ref.u_ram.g_flops.mem_q[word]);
      end
    end
  end

  always @* begin
    if (rst_n) begin
      c_upset_full : cover (upset && ref_full_o && pop_i);
      c_upset_wrap : cover (upset && ref_count_o >= 7'd3 && u_ref.read_ptr_q == 3'd7);
    end
  end

endmodule
