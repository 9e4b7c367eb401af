module jf_regs_cfg (
    clk,
    rst_n,
    wr_data_i,
    we_ctrl_i,
    we_alarm_timeout_i,
    we_err_cfg_i,
    we_err_period_i,
    we_err_min_i,
    we_rst_timeout_i,
    we_rb_cfg_i,
    we_rb_window_i,
    we_rb_timeout_i,
    we_test_parity_i,
    we_prof_i,
    we_event_en_i,
    alarm_en_o,
    rst_req_en_o,
    alarm_timeout_o,
    rst_timeout_o,
    err_mode_o,
    err_period_o,
    err_min_o,
    rb_limit_o,
    rb_spares_o,
    rb_window_o,
    rb_timeout_o,
    esc_threshold_o,
    esc_leak_o,
    event_en_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  `include "jf_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTRL_W = 2;
  localparam integer RB_CFG_W = ATTEMPT_W + PAIR_W;
  localparam integer PROF_W = TIMER_W + BUCKET_W;
  localparam [RB_CFG_W-1:0] RB_CFG_RESET = {
    RST_RB_CFG[RB_SPARE_LSB+:PAIR_W], RST_RB_CFG[RB_LIMIT_LSB+:ATTEMPT_W]
  };

  input wire clk;
  input wire rst_n;
  input wire [31:0] wr_data_i;
  input wire we_ctrl_i;
  input wire we_alarm_timeout_i;
  input wire we_err_cfg_i;
  input wire we_err_period_i;
  input wire we_err_min_i;
  input wire we_rst_timeout_i;
  input wire we_rb_cfg_i;
  input wire we_rb_window_i;
  input wire we_rb_timeout_i;
  input wire we_test_parity_i;
  input wire [NUM_PROFILES-1:0] we_prof_i;
  input wire we_event_en_i;
  output wire alarm_en_o;
  output wire rst_req_en_o;
  output wire [TIMER_W-1:0] alarm_timeout_o;
  output wire [TIMER_W-1:0] rst_timeout_o;
  output wire err_mode_o;
  output wire [TIMER_W-1:0] err_period_o;
  output wire [TIMER_W-1:0] err_min_o;
  output wire [ATTEMPT_W-1:0] rb_limit_o;
  output wire [PAIR_W-1:0] rb_spares_o;
  output wire [TIMER_W-1:0] rb_window_o;
  output wire [TIMER_W-1:0] rb_timeout_o;
  output wire [NUM_PROFILES*BUCKET_W-1:0] esc_threshold_o;
  output wire [NUM_PROFILES*TIMER_W-1:0] esc_leak_o;
  output wire [NUM_EVENTS-1:0] event_en_o;
  output wire parity_bad_o;

  wire [CTRL_W-1:0] ctrl;
  wire [RB_CFG_W-1:0] rb_cfg;
  wire [NUM_PROFILES-1:0] prof_bad;
  wire [10:0] word_bad;

  // TEST.PARITY corrupts the stored parity of CTRL
  jf_regs_word #(
      .WIDTH(CTRL_W),
      .RESET({CTRL_W{1'b0}})
  ) u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_ctrl_i),
      .d_i   (wr_data_i[CTRL_W-1:0]),
      .flip_i(we_test_parity_i),
      .q_o   (ctrl),
      .bad_o (word_bad[0])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_ALARM_TIMEOUT[TIMER_W-1:0])
  ) u_alarm_timeout (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_alarm_timeout_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (alarm_timeout_o),
      .bad_o (word_bad[1])
  );

  jf_regs_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_err_cfg (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_err_cfg_i),
      .d_i   (wr_data_i[0]),
      .flip_i(1'b0),
      .q_o   (err_mode_o),
      .bad_o (word_bad[2])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_ERR_PERIOD[TIMER_W-1:0])
  ) u_err_period (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_err_period_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (err_period_o),
      .bad_o (word_bad[3])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_ERR_MIN[TIMER_W-1:0])
  ) u_err_min (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_err_min_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (err_min_o),
      .bad_o (word_bad[4])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_RST_TIMEOUT[TIMER_W-1:0])
  ) u_rst_timeout (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_rst_timeout_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (rst_timeout_o),
      .bad_o (word_bad[5])
  );

  jf_regs_word #(
      .WIDTH(RB_CFG_W),
      .RESET(RB_CFG_RESET)
  ) u_rb_cfg (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_rb_cfg_i),
      .d_i   ({wr_data_i[RB_SPARE_LSB+:PAIR_W], wr_data_i[RB_LIMIT_LSB+:ATTEMPT_W]}),
      .flip_i(1'b0),
      .q_o   (rb_cfg),
      .bad_o (word_bad[6])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_RB_WINDOW[TIMER_W-1:0])
  ) u_rb_window (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_rb_window_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (rb_window_o),
      .bad_o (word_bad[7])
  );

  jf_regs_word #(
      .WIDTH(TIMER_W),
      .RESET(RST_RB_TIMEOUT[TIMER_W-1:0])
  ) u_rb_timeout (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_rb_timeout_i),
      .d_i   (wr_data_i[TIMER_W-1:0]),
      .flip_i(1'b0),
      .q_o   (rb_timeout_o),
      .bad_o (word_bad[8])
  );

  jf_regs_word #(
      .WIDTH(NUM_EVENTS),
      .RESET({NUM_EVENTS{1'b0}})
  ) u_event_en (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (we_event_en_i),
      .d_i   (wr_data_i[NUM_EVENTS-1:0]),
      .flip_i(1'b0),
      .q_o   (event_en_o),
      .bad_o (word_bad[9])
  );

  // escalation profiles
  genvar k;
  generate
    for (k = 0; k < NUM_PROFILES; k = k + 1) begin : g_prof
      wire [PROF_W-1:0] prof;

      jf_regs_word #(
          .WIDTH(PROF_W),
          .RESET({PROF_W{1'b0}})
      ) u_prof (
          .clk   (clk),
          .rst_n (rst_n),
          .we_i  (we_prof_i[k]),
          .d_i   ({wr_data_i[ESC_LEAK_LSB+:TIMER_W], wr_data_i[ESC_THRESHOLD_LSB+:BUCKET_W]}),
          .flip_i(1'b0),
          .q_o   (prof),
          .bad_o (prof_bad[k])
      );

      assign esc_threshold_o[k*BUCKET_W+:BUCKET_W] = prof[BUCKET_W-1:0];
      assign esc_leak_o[k*TIMER_W+:TIMER_W] = prof[BUCKET_W+:TIMER_W];
    end
  endgenerate

  assign word_bad[10] = |prof_bad;

  assign alarm_en_o   = ctrl[CTRL_ALARM_EN_BIT];
  assign rst_req_en_o = ctrl[CTRL_RST_REQ_EN_BIT];
  assign rb_limit_o   = rb_cfg[ATTEMPT_W-1:0];
  assign rb_spares_o  = rb_cfg[ATTEMPT_W+:PAIR_W];
  assign parity_bad_o = |word_bad;

endmodule
