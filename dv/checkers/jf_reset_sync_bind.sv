bind jf_fcu jf_reset_sync_checker u_reset_sync_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rst_sync_n    (rst_sync_n),
    .chain_a       (u_reset_sync.chain_a),
    .chain_b       (u_reset_sync.chain_b),
    .rst_sync_err_q(rst_sync_err_q)
);
