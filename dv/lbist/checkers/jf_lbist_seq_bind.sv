bind jf_lbist_seq jf_lbist_seq_checker #(
    .CHAIN_LEN_W(CHAIN_LEN_W),
    .PATTERN_W  (PATTERN_W)
) u_seq_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase_q),
    .shift_div   (shift_div_i),
    .se_settle   (se_settle_i),
    .capture     (capture_i),
    .chain_len   (chain_len_i),
    .patterns    (patterns_i),
    .start       (start_i),
    .stop        (stop_i),
    .clk_en      (clk_en_o),
    .scan_en     (scan_en_o),
    .step        (prpg_step_o),
    .sample      (sample_o),
    .compact     (compact_o),
    .done        (done_o),
    .pattern_done(pattern_done_o)
);
