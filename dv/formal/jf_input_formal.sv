module jf_input_formal #(
    parameter int NUM_FAULTS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_FAULTS-1:0] fault_i,
    input logic [  NUM_FAULTS-1:0] inject_i,
    input logic [NUM_FAULTS*4-1:0] filter_len_i,
    input logic [  NUM_FAULTS-1:0] level_mode_i,
    input logic [  NUM_FAULTS-1:0] enable_i,
    input logic [  NUM_FAULTS-1:0] status_clear_i
);

  `include "jf_defs.vh"

  logic [NUM_FAULTS-1:0] level_o;
  logic [NUM_FAULTS-1:0] gated_o;
  logic [NUM_FAULTS-1:0] occ_o;
  logic [NUM_FAULTS-1:0] status_o;
  logic                  parity_err_o;

  jf_input #(
      .NUM_FAULTS(NUM_FAULTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault_i       (fault_i),
      .inject_i      (inject_i),
      .filter_len_i  (filter_len_i),
      .level_mode_i  (level_mode_i),
      .enable_i      (enable_i),
      .status_clear_i(status_clear_i),
      .level_o       (level_o),
      .gated_o       (gated_o),
      .occ_o         (occ_o),
      .status_o      (status_o),
      .parity_err_o  (parity_err_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // previous cycle
  logic [NUM_FAULTS-1:0] set_prev;
  logic [NUM_FAULTS-1:0] keep_prev;
  logic [NUM_FAULTS-1:0] status_prev;
  logic [NUM_FAULTS-1:0] gated_prev;
  logic [NUM_FAULTS-1:0] level_prev;
  logic [NUM_FAULTS-1:0] enable_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_prev    <= '0;
      keep_prev   <= '0;
      status_prev <= '0;
      gated_prev  <= '0;
      level_prev  <= '0;
      enable_prev <= '0;
    end else begin
      set_prev    <= enable_i & (occ_o | (level_mode_i & gated_o));
      keep_prev   <= status_o & ~status_clear_i;
      status_prev <= status_o;
      gated_prev  <= gated_o;
      level_prev  <= level_o;
      enable_prev <= enable_i;
    end
  end

  always @* begin
    if (rst_n) begin
      // an enabled occurrence, or an enabled level-mode fault held high, sets status
      p_status_set : assert ((set_prev & ~status_o) == '0);
      p_status_sticky : assert ((keep_prev & ~status_o) == '0);
      p_status_cause : assert ((status_o & ~status_prev & ~set_prev) == '0);

      // an occurrence is a rising edge of the gated level
      p_occ_rise : assert (occ_o == (gated_o & ~gated_prev));
      p_gated_level : assert (gated_o == (level_o & enable_prev));
      p_parity_quiet : assert (!parity_err_o);
    end
  end

  always @* begin
    if (rst_n) begin
      c_status_from_occ : cover (status_o[0] && !status_prev[0] && !level_mode_i[0]);
      c_status_with_clear : cover (status_o[1] && status_prev[1] && (set_prev[1]));
    end
  end

endmodule
