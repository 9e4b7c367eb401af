module jf_lsc #(
    parameter integer LAG = 2,
    parameter integer STATE_WORDS = 40,
    parameter integer MISC_W = 64,
    parameter integer IN_W = 16,
    parameter integer STORE_DEPTH = 8,
    parameter integer RETIRE_DIST = 2,
    parameter integer MAX_READS = 4
) (
    input  wire              clk,
    input  wire              rst_n,
    // main core
    input  wire              m_req_valid_i,
    output wire              m_req_ready_o,
    input  wire              m_req_write_i,
    input  wire [      31:0] m_req_addr_i,
    input  wire [      31:0] m_req_wdata_i,
    input  wire [       3:0] m_req_strb_i,
    output wire              m_rsp_valid_o,
    output wire [      31:0] m_rsp_data_o,
    output wire              m_rsp_error_o,
    input  wire              m_ret_valid_i,
    input  wire [      31:0] m_ret_pc_i,
    input  wire              m_ret_wr_en_i,
    input  wire [       5:0] m_ret_wr_idx_i,
    input  wire [      31:0] m_ret_wr_data_i,
    input  wire              m_ret_bus_i,
    input  wire [MISC_W-1:0] m_misc_i,
    output wire [  IN_W-1:0] m_in_o,
    output wire              m_run_o,
    output wire              m_restore_valid_o,
    output wire              m_restore_pc_o,
    output wire [       5:0] m_restore_idx_o,
    output wire [      31:0] m_restore_data_o,
    // checker core
    input  wire              c_req_valid_i,
    output wire              c_req_ready_o,
    input  wire              c_req_write_i,
    input  wire [      31:0] c_req_addr_i,
    input  wire [      31:0] c_req_wdata_i,
    input  wire [       3:0] c_req_strb_i,
    output wire              c_rsp_valid_o,
    output wire [      31:0] c_rsp_data_o,
    output wire              c_rsp_error_o,
    input  wire              c_ret_valid_i,
    input  wire [      31:0] c_ret_pc_i,
    input  wire              c_ret_wr_en_i,
    input  wire [       5:0] c_ret_wr_idx_i,
    input  wire [      31:0] c_ret_wr_data_i,
    input  wire              c_ret_bus_i,
    input  wire [MISC_W-1:0] c_misc_i,
    output wire [  IN_W-1:0] c_in_o,
    output wire              c_run_o,
    output wire              c_restore_valid_o,
    output wire              c_restore_pc_o,
    output wire [       5:0] c_restore_idx_o,
    output wire [      31:0] c_restore_data_o,
    // system bus
    output wire              sys_req_valid_o,
    input  wire              sys_req_ready_i,
    output wire              sys_req_write_o,
    output wire [      31:0] sys_req_addr_o,
    output wire [      31:0] sys_req_wdata_o,
    output wire [       3:0] sys_req_strb_o,
    input  wire              sys_rsp_valid_i,
    input  wire [      31:0] sys_rsp_data_i,
    input  wire              sys_rsp_error_i,
    input  wire              sys_wrsp_valid_i,
    input  wire              sys_wrsp_error_i,
    input  wire [  IN_W-1:0] in_i,
    // register access
    input  wire              psel,
    input  wire              penable,
    input  wire              pwrite,
    input  wire [      11:0] paddr,
    input  wire [      31:0] pwdata,
    input  wire [       3:0] pstrb,
    input  wire [       2:0] pprot,
    output wire              pready,
    output wire [      31:0] prdata,
    output wire              pslverr,
    output wire              irq_o,
    // Jackfish-FCU
    output wire              mismatch_o,
    output wire              fatal_o,
    input  wire              rb_req_i,
    output wire              rb_ack_o,
    input  wire              pair_isolate_i
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CMP_W = CMP_MISC_LSB + MISC_W;
  localparam integer NUM_GROUPS = (CMP_W + GROUP_W - 1) / GROUP_W;

  wire                  rst_sync_n;
  wire                  reset_sync_err;

  // compare vectors
  wire [     CMP_W-1:0] m_vec;
  wire [     CMP_W-1:0] c_vec;
  wire [     CMP_W-1:0] dm_vec;
  wire                  dm_fire;
  wire                  dm_valid;
  wire                  dm_parity;

  // what M receives
  wire                  m_fire;
  wire                  m_req_ready;
  wire                  m_rsp_valid;
  wire [          31:0] m_rsp_data;
  wire                  m_rsp_error;
  wire                  m_run;
  wire                  in_hold;
  wire                  hold_set;

  // check results
  wire                  mismatch_now;
  wire [NUM_GROUPS-1:0] group_flags;
  wire                  chk_valid;
  wire                  chk_clean;
  wire                  chk_req_fire;
  wire                  chk_req_write;
  wire                  chk_ret_valid;
  wire                  chk_ret_bus;
  wire                  chk_ret_wr_en;
  wire [     IDX_W-1:0] chk_ret_idx;
  wire [    CODE_W-1:0] chk_ret_data;
  wire [    CODE_W-1:0] chk_ret_pc;

  // recovery control
  wire [   STATE_W-1:0] state;
  wire [   FATAL_W-1:0] cause;
  wire                  stop;
  wire                  commit;
  wire                  restore;
  wire                  restore_init;
  wire                  freeze_mismatch;
  wire                  sync_error;

  // bus unit status
  wire                  drained;
  wire                  queue_parity_err;
  wire                  queue_control_err;
  wire                  request_err;
  wire                  port_err;
  wire                  read_err;
  wire                  replay_fatal;
  wire                  replay_held;
  wire                  bus_error;

  // safe state
  wire                  restore_valid;
  wire                  restore_pc;
  wire [     IDX_W-1:0] restore_idx;
  wire [    WORD_W-1:0] restore_data;
  wire                  restore_done;
  wire                  restore_err;
  wire                  ecc_corrected;
  wire                  ecc_fatal;

  // registers
  wire                  start;
  wire                  scrub_en;
  wire [          31:0] boot_pc;
  wire [          31:0] dev0_base;
  wire [          31:0] dev0_mask;
  wire [          31:0] dev1_base;
  wire [          31:0] dev1_mask;
  wire                  config_err;
  wire                  selftest_start;
  wire                  selftest_busy;
  wire                  selftest_done;
  wire                  selftest_pass;
  wire                  selftest_err;

  jf_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n),
      .error_o(reset_sync_err)
  );

  // core outputs in compare order
  assign m_vec = {
    m_misc_i,
    m_ret_bus_i,
    m_ret_wr_data_i,
    m_ret_wr_idx_i,
    m_ret_wr_en_i,
    m_ret_pc_i,
    m_ret_valid_i,
    m_req_strb_i,
    m_req_wdata_i,
    m_req_addr_i,
    m_req_write_i,
    m_req_valid_i
  };

  assign c_vec = {
    c_misc_i,
    c_ret_bus_i,
    c_ret_wr_data_i,
    c_ret_wr_idx_i,
    c_ret_wr_en_i,
    c_ret_pc_i,
    c_ret_valid_i,
    c_req_strb_i,
    c_req_wdata_i,
    c_req_addr_i,
    c_req_write_i,
    c_req_valid_i
  };

  jf_lsc_lag #(
      .LAG   (LAG),
      .MISC_W(MISC_W),
      .IN_W  (IN_W)
  ) u_lag (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .stop_i       (stop),
      .m_vec_i      (m_vec),
      .m_fire_i     (m_fire),
      .m_run_i      (m_run),
      .in_i         (in_i),
      .in_hold_i    (in_hold),
      .m_req_ready_i(m_req_ready),
      .m_rsp_valid_i(m_rsp_valid),
      .m_rsp_data_i (m_rsp_data),
      .m_rsp_error_i(m_rsp_error),
      .m_in_o       (m_in_o),
      .dm_vec_o     (dm_vec),
      .dm_fire_o    (dm_fire),
      .dm_valid_o   (dm_valid),
      .dm_parity_o  (dm_parity),
      .c_req_ready_o(c_req_ready_o),
      .c_rsp_valid_o(c_rsp_valid_o),
      .c_rsp_data_o (c_rsp_data_o),
      .c_rsp_error_o(c_rsp_error_o),
      .c_in_o       (c_in_o),
      .c_run_o      (c_run_o)
  );

  jf_lsc_cmp #(
      .MISC_W(MISC_W)
  ) u_cmp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .stop_i          (stop),
      .dm_vec_i        (dm_vec),
      .dm_fire_i       (dm_fire),
      .dm_valid_i      (dm_valid),
      .dm_parity_i     (dm_parity),
      .c_vec_i         (c_vec),
      .selftest_start_i(selftest_start),
      .mismatch_now_o  (mismatch_now),
      .group_flags_o   (group_flags),
      .chk_valid_o     (chk_valid),
      .chk_clean_o     (chk_clean),
      .chk_req_fire_o  (chk_req_fire),
      .chk_req_write_o (chk_req_write),
      .chk_ret_valid_o (chk_ret_valid),
      .chk_ret_bus_o   (chk_ret_bus),
      .chk_ret_wr_en_o (chk_ret_wr_en),
      .chk_ret_idx_o   (chk_ret_idx),
      .chk_ret_data_o  (chk_ret_data),
      .chk_ret_pc_o    (chk_ret_pc),
      .selftest_busy_o (selftest_busy),
      .selftest_done_o (selftest_done),
      .selftest_pass_o (selftest_pass),
      .selftest_err_o  (selftest_err)
  );

  jf_lsc_bus #(
      .STORE_DEPTH(STORE_DEPTH),
      .MAX_READS  (MAX_READS)
  ) u_bus (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .stop_i             (stop),
      .m_req_valid_i      (m_req_valid_i),
      .m_req_write_i      (m_req_write_i),
      .m_req_addr_i       (m_req_addr_i),
      .m_req_wdata_i      (m_req_wdata_i),
      .m_req_strb_i       (m_req_strb_i),
      .m_req_ready_o      (m_req_ready),
      .m_fire_o           (m_fire),
      .m_rsp_valid_o      (m_rsp_valid),
      .m_rsp_data_o       (m_rsp_data),
      .m_rsp_error_o      (m_rsp_error),
      .commit_i           (commit),
      .chk_req_fire_i     (chk_req_fire),
      .chk_req_write_i    (chk_req_write),
      .chk_ret_valid_i    (chk_ret_valid),
      .chk_ret_bus_i      (chk_ret_bus),
      .dev0_base_i        (dev0_base),
      .dev0_mask_i        (dev0_mask),
      .dev1_base_i        (dev1_base),
      .dev1_mask_i        (dev1_mask),
      .sys_req_valid_o    (sys_req_valid_o),
      .sys_req_ready_i    (sys_req_ready_i),
      .sys_req_write_o    (sys_req_write_o),
      .sys_req_addr_o     (sys_req_addr_o),
      .sys_req_wdata_o    (sys_req_wdata_o),
      .sys_req_strb_o     (sys_req_strb_o),
      .sys_rsp_valid_i    (sys_rsp_valid_i),
      .sys_rsp_data_i     (sys_rsp_data_i),
      .sys_rsp_error_i    (sys_rsp_error_i),
      .sys_wrsp_valid_i   (sys_wrsp_valid_i),
      .sys_wrsp_error_i   (sys_wrsp_error_i),
      .in_hold_o          (in_hold),
      .hold_set_o         (hold_set),
      .drained_o          (drained),
      .queue_parity_err_o (queue_parity_err),
      .queue_control_err_o(queue_control_err),
      .request_err_o      (request_err),
      .port_err_o         (port_err),
      .read_err_o         (read_err),
      .replay_fatal_o     (replay_fatal),
      .replay_held_o      (replay_held),
      .bus_error_o        (bus_error)
  );

  jf_lsc_ckpt #(
      .STATE_WORDS(STATE_WORDS)
  ) u_ckpt (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .commit_i       (commit),
      .chk_ret_valid_i(chk_ret_valid),
      .chk_ret_wr_en_i(chk_ret_wr_en),
      .chk_ret_idx_i  (chk_ret_idx),
      .chk_ret_data_i (chk_ret_data),
      .chk_ret_pc_i   (chk_ret_pc),
      .restore_i      (restore),
      .restore_init_i (restore_init),
      .boot_pc_i      (boot_pc),
      .scrub_en_i     (scrub_en),
      .restore_valid_o(restore_valid),
      .restore_pc_o   (restore_pc),
      .restore_idx_o  (restore_idx),
      .restore_data_o (restore_data),
      .restore_done_o (restore_done),
      .restore_err_o  (restore_err),
      .ecc_corrected_o(ecc_corrected),
      .ecc_fatal_o    (ecc_fatal)
  );

  jf_lsc_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .rb_req_i           (rb_req_i),
      .pair_isolate_i     (pair_isolate_i),
      .mismatch_now_i     (mismatch_now),
      .chk_valid_i        (chk_valid),
      .chk_clean_i        (chk_clean),
      .start_i            (start),
      .drained_i          (drained),
      .restore_done_i     (restore_done),
      .ecc_fatal_i        (ecc_fatal),
      .queue_parity_err_i (queue_parity_err),
      .replay_fatal_i     (replay_fatal),
      .reset_sync_err_i   (reset_sync_err),
      .queue_control_err_i(queue_control_err),
      .request_err_i      (request_err),
      .port_err_i         (port_err),
      .read_err_i         (read_err),
      .config_err_i       (config_err),
      .restore_err_i      (restore_err),
      .state_o            (state),
      .cause_o            (cause),
      .run_o              (m_run),
      .stop_o             (stop),
      .commit_o           (commit),
      .restore_o          (restore),
      .restore_init_o     (restore_init),
      .freeze_mismatch_o  (freeze_mismatch),
      .sync_error_o       (sync_error),
      .mismatch_o         (mismatch_o),
      .fatal_o            (fatal_o),
      .rb_ack_o           (rb_ack_o)
  );

  jf_lsc_regs #(
      .LAG        (LAG),
      .STATE_WORDS(STATE_WORDS),
      .STORE_DEPTH(STORE_DEPTH),
      .RETIRE_DIST(RETIRE_DIST),
      .MAX_READS  (MAX_READS),
      .NUM_GROUPS (NUM_GROUPS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .state_i          (state),
      .cause_i          (cause),
      .replay_held_i    (replay_held),
      .in_hold_i        (hold_set),
      .freeze_mismatch_i(freeze_mismatch),
      .group_flags_i    (group_flags),
      .ecc_corrected_i  (ecc_corrected),
      .bus_error_i      (bus_error),
      .sync_error_i     (sync_error),
      .selftest_busy_i  (selftest_busy),
      .selftest_done_i  (selftest_done),
      .selftest_pass_i  (selftest_pass),
      .selftest_err_i   (selftest_err),
      .start_o          (start),
      .scrub_en_o       (scrub_en),
      .boot_pc_o        (boot_pc),
      .dev0_base_o      (dev0_base),
      .dev0_mask_o      (dev0_mask),
      .dev1_base_o      (dev1_base),
      .dev1_mask_o      (dev1_mask),
      .config_err_o     (config_err),
      .selftest_start_o (selftest_start),
      .irq_o            (irq_o)
  );

  // M's inputs, also fed to the delay line
  assign m_req_ready_o = m_req_ready;
  assign m_rsp_valid_o = m_rsp_valid;
  assign m_rsp_data_o = m_rsp_data;
  assign m_rsp_error_o = m_rsp_error;
  assign m_run_o = m_run;

  // both cores take the same restore stream
  assign m_restore_valid_o = restore_valid;
  assign m_restore_pc_o = restore_pc;
  assign m_restore_idx_o = restore_idx;
  assign m_restore_data_o = restore_data;
  assign c_restore_valid_o = restore_valid;
  assign c_restore_pc_o = restore_pc;
  assign c_restore_idx_o = restore_idx;
  assign c_restore_data_o = restore_data;

endmodule
