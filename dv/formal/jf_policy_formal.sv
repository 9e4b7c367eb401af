module jf_policy_formal #(
    parameter int NUM_FAULTS = 16,
    parameter int NUM_PAIRS  = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_FAULTS-1:0] occ_i,
    input logic [  NUM_FAULTS-1:0] gated_i,
    input logic [NUM_FAULTS*2-1:0] severity_i,
    input logic [NUM_FAULTS*3-1:0] pair_i,
    input logic [NUM_FAULTS*2-1:0] profile_i,
    input logic [  NUM_FAULTS-1:0] level_mode_i,
    input logic [            15:0] esc_threshold_i,
    input logic [            95:0] esc_leak_i,
    input logic [             3:0] esc_restart_i
);

  `include "jf_defs.vh"

  logic                         fatal_req_o;
  logic                         int_occ_o;
  logic [        NUM_PAIRS-1:0] rec_occ_o;
  logic [        NUM_PAIRS-1:0] rec_level_o;
  logic [NUM_FAULTS*CODE_W-1:0] code_o;
  logic                         parity_err_o;

  jf_policy #(
      .NUM_FAULTS(NUM_FAULTS),
      .NUM_PAIRS (NUM_PAIRS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .occ_i          (occ_i),
      .gated_i        (gated_i),
      .severity_i     (severity_i),
      .pair_i         (pair_i),
      .profile_i      (profile_i),
      .level_mode_i   (level_mode_i),
      .esc_threshold_i(esc_threshold_i),
      .esc_leak_i     (esc_leak_i),
      .esc_restart_i  (esc_restart_i),
      .fatal_req_o    (fatal_req_o),
      .int_occ_o      (int_occ_o),
      .rec_occ_o      (rec_occ_o),
      .rec_level_o    (rec_level_o),
      .code_o         (code_o),
      .parity_err_o   (parity_err_o)
  );

  // reset in the first step only
  logic first = 1'b1;
  always @(posedge clk) first <= 1'b0;

  always @* begin
    assume (rst_n == !first);
  end

  // per-fault causes one cycle back
  logic [NUM_FAULTS-1:0] fatal_cause;
  logic [NUM_FAULTS-1:0] fatal_cause_prev;
  logic [NUM_FAULTS-1:0] fatal_occ;
  logic [NUM_FAULTS-1:0] fatal_occ_prev;
  logic [NUM_FAULTS*SEV_W-1:0] severity_prev;

  always @* begin
    for (int i = 0; i < NUM_FAULTS; i++) begin
      logic [SEV_W-1:0] severity;
      logic             enable;
      logic             presented;
      severity = severity_i[i*SEV_W+:SEV_W];
      enable = severity != SEV_IGNORE;
      presented = enable & (occ_i[i] | (level_mode_i[i] & gated_i[i]));
      fatal_cause[i] = presented & (severity == SEV_RECOVERABLE || severity == SEV_FATAL);
      fatal_occ[i] = occ_i[i] & (severity == SEV_FATAL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_cause_prev <= '0;
      fatal_occ_prev   <= '0;
      severity_prev    <= '0;
    end else begin
      fatal_cause_prev <= fatal_cause;
      fatal_occ_prev   <= fatal_occ;
      severity_prev    <= severity_i;
    end
  end

  always @* begin
    if (rst_n) begin
      // an interrupt fault is never raised to fatal
      p_fatal_needs_cause : assert (!fatal_req_o || |fatal_cause_prev);

      // a fatal occurrence requests fatal and is never escalated
      p_fatal_occ_requests : assert (!(|fatal_occ_prev) || fatal_req_o);
      p_parity_quiet : assert (!parity_err_o);
    end
  end

  for (genvar i = 0; i < NUM_FAULTS; i++) begin : g_fault
    logic [CODE_W-1:0] code;
    logic [ SEV_W-1:0] policy;
    assign code   = code_o[i*CODE_W+:CODE_W];
    assign policy = severity_prev[i*SEV_W+:SEV_W];

    always @* begin
      if (rst_n) begin
        if (fatal_occ_prev[i]) begin
          p_fatal_code : assert (code == {1'b0, SEV_FATAL});
        end
        // escalation raises by exactly one level, never from fatal
        if (code[CODE_ESC_BIT]) begin
          p_escalation_one_level :
          assert ((policy == SEV_INTERRUPT || policy == SEV_RECOVERABLE) &&
                                           code[SEV_W-1:0] == policy + 1'b1);
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      c_escalated_to_fatal : cover (fatal_req_o && !(|fatal_occ_prev) && code_o[CODE_ESC_BIT]);
      c_escalated_interrupt : cover (code_o[CODE_W+:CODE_W] == {1'b1, SEV_RECOVERABLE});
    end
  end

endmodule
