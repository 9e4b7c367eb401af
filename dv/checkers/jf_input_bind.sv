bind jf_input jf_input_checker #(
    .NUM_FAULTS(NUM_FAULTS)
) u_input_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable_i      (enable_i),
    .level_mode_i  (level_mode_i),
    .status_clear_i(status_clear_i),
    .filter_len_i  (filter_len_i),
    .sync_a        (sync_a),
    .sync_b        (sync_b),
    .count_q       (count_q),
    .level_q       (level_q),
    .gated_q       (gated_q),
    .occ_q         (occ_q),
    .status_q      (status_q),
    .parity_q      (parity_q),
    .parity_err_q  (parity_err_q),
    .sync_err_q    (sync_err_q)
);
