bind jf_fcu jf_ack_sync_checker #(
    .WIDTH(NUM_PAIRS + 2)
) u_ack_sync_checker (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .chain_a       (u_ack_sync.chain_a),
    .chain_b       (u_ack_sync.chain_b),
    .held_a        (u_ack_sync.held_a_q),
    .held_b        (u_ack_sync.held_b_q),
    .level         (u_ack_sync.level_o),
    .ack_sync_err_q(ack_sync_err_q)
);
