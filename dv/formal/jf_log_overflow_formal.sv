module jf_log_overflow_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] head_mask_i,
    input logic        head_drop_i,
    input logic [31:0] arrival_mask_i,
    input logic        arrival_drop_i,
    input logic        clear_i
);

  `include "jf_defs.vh"

  localparam int DROP_W = 7;

  logic [OVF_W-1:0] count_o;
  logic             grew_o;
  logic             parity_bad_o;

  // one group, as at NUM_FAULTS 16
  jf_log_overflow #(
      .NUM_GROUPS(1)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_mask_i   (head_mask_i),
      .head_drop_i   (head_drop_i),
      .arrival_mask_i(arrival_mask_i),
      .arrival_drop_i(arrival_drop_i),
      .clear_i       (clear_i),
      .count_o       (count_o),
      .grew_o        (grew_o),
      .parity_bad_o  (parity_bad_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // reference count: occurrences counted at edge t are added at t + 3
  logic [DROP_W-1:0] dropped;
  logic [DROP_W-1:0] dropped_hist[3];
  logic [ OVF_W-1:0] ref_count;
  logic [   OVF_W:0] ref_sum;
  logic              ref_grew;

  assign dropped = DROP_W'($countones(
      head_mask_i & {32{head_drop_i}}
  )) + DROP_W'($countones(
      arrival_mask_i & {32{arrival_drop_i}}
  ));
  assign ref_sum = {1'b0, ref_count} + (OVF_W + 1)'(dropped_hist[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) dropped_hist[i] <= '0;
      ref_count <= '0;
      ref_grew  <= 1'b0;
    end else begin
      dropped_hist[0] <= dropped;
      dropped_hist[1] <= dropped_hist[0];
      dropped_hist[2] <= dropped_hist[1];
      if (clear_i) ref_count <= OVF_W'(dropped_hist[2]);
      else ref_count <= ref_sum[OVF_W] ? '1 : ref_sum[OVF_W-1:0];
      ref_grew <= dropped_hist[2] != '0;
    end
  end

  always @* begin
    if (rst_n) begin
      p_count : assert (count_o == ref_count);
      p_grew : assert (grew_o == ref_grew);
      p_parity_quiet : assert (!parity_bad_o);

      // pipeline stages, which make the count inductive
      p_stage_group : assert (u_dut.group_sum_q == dropped_hist[0]);
      p_stage_part : assert (u_dut.part_sum_q == 9'(dropped_hist[1]));
      p_stage_total : assert (u_dut.total_q == 11'(dropped_hist[2]));
    end
  end

  always @* begin
    if (rst_n) begin
      c_grew_twice : cover (grew_o && count_o > 32'd64);
      c_clear_keeps_addition : cover (clear_i && dropped_hist[2] == 7'd40);
    end
  end

endmodule
