bind jf_lsc jf_lsc_ctrl_timing_checker #(
    .STATE_WORDS(STATE_WORDS)
) u_ctrl_timing_checker (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .state  (u_ctrl.state_q),
    .rb_seen(u_ctrl.rb_seen)
);
