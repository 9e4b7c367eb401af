module jf_ack_sync_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] d_i
);

  logic [1:0] level_o;
  logic [1:0] error_o;

  jf_ack_sync #(
      .WIDTH(2)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_i    (d_i),
      .level_o(level_o),
      .error_o(error_o)
  );

  // chain B is cut in the proof script, so it can show any value at any time
  logic [1:0] chain_a;
  logic [1:0] chain_b;
  logic [1:0] differ;

  assign chain_a = u_dut.chain_a;
  assign chain_b = u_dut.chain_b;
  assign differ  = chain_a ^ chain_b;

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // previous cycle
  logic [1:0] chain_a_prev;
  logic [1:0] chain_b_prev;
  logic [1:0] sample_prev;
  logic [1:0] b_late_q;
  logic [1:0] a_late_q;
  logic [1:0] both_moved_prev;
  logic [1:0] level_prev;

  logic [1:0] both_moved;
  logic [1:0] same_twice;
  logic [1:0] one_late;
  logic [1:0] sample;
  logic [1:0] b_late;
  logic [1:0] a_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_a_prev    <= '0;
      chain_b_prev    <= '0;
      sample_prev     <= '0;
      b_late_q        <= '1;
      a_late_q        <= '1;
      both_moved_prev <= '0;
      level_prev      <= '0;
    end else begin
      chain_a_prev    <= chain_a;
      chain_b_prev    <= chain_b;
      sample_prev     <= sample;
      b_late_q        <= b_late;
      a_late_q        <= a_late;
      both_moved_prev <= both_moved;
      level_prev      <= level_o;
    end
  end

  // chains apart: both moved is a late chain catching up, both held is a broken chain
  assign both_moved = differ & (chain_a ^ chain_a_prev) & (chain_b ^ chain_b_prev);
  assign same_twice = differ & ~(chain_a ^ chain_a_prev) & ~(chain_b ^ chain_b_prev);
  assign one_late = ~differ | ~(chain_a ^ chain_b_prev) | ~(chain_b ^ chain_a_prev);

  // next level: the chains' common value, else the level kept or inverted on a swap
  assign sample = (differ & (level_o ^ both_moved)) | (~differ & chain_a);

  // one chain has shown the other's previous sample in every cycle since reset
  assign b_late = b_late_q & ~(chain_b ^ chain_a_prev);
  assign a_late = a_late_q & ~(chain_a ^ chain_b_prev);

  always @* begin
    if (rst_n) begin
      // the held copies never part without an upset, and the level follows the sample
      p_copies_equal : assert (u_dut.held_a_q == u_dut.held_b_q);
      p_level : assert (level_o == sample_prev);

      // a chain one cycle late is followed
      p_late_b : assert ((b_late_q & (level_o ^ chain_b_prev)) == '0);
      p_late_a : assert ((a_late_q & (level_o ^ chain_a_prev)) == '0);

      // the error comes only from the same difference twice, never from a
      // chain one cycle late
      p_error : assert (error_o == same_twice);
      p_error_late : assert ((error_o & one_late) == '0);

      // history the proof needs
      p_history :
      assert (u_dut.differ_q == (chain_a_prev ^ chain_b_prev) && u_dut.last_a_q == chain_a_prev);
    end
  end

  always @* begin
    if (rst_n) begin
      c_error : cover (error_o[0]);
      c_level_after_swap : cover (level_o[1] && !level_prev[1] && both_moved_prev[1]);
      c_late_b_pulse : cover (b_late_q[0] && level_o[0] && !level_prev[0] && !chain_b[0]);
    end
  end

endmodule
