bind jf_lsc_ckpt jf_lsc_ckpt_checker #(
    .STATE_WORDS(STATE_WORDS)
) u_ckpt_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (commit_i),
    .ret_valid    (chk_ret_valid_i),
    .ret_wr_en    (chk_ret_wr_en_i),
    .ret_idx      (chk_ret_idx_i),
    .ret_data     (chk_ret_data_i),
    .ret_pc       (chk_ret_pc_i),
    .restore      (restore_i),
    .restore_init (restore_init_i),
    .boot_pc      (boot_pc_i),
    .restore_valid(restore_valid_o),
    .restore_pc   (restore_pc_o),
    .restore_idx  (restore_idx_o),
    .restore_data (restore_data_o),
    .restore_done (restore_done_o),
    .ecc_fatal    (ecc_fatal_o),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .pc_code      (pc_code_q)
);
