bind jf_log jf_log_checker #(
    .NUM_FAULTS(NUM_FAULTS),
    .LOG_DEPTH (LOG_DEPTH)
) u_log_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .vec_slot_occ(vec_slot_occ),
    .ts_a        (ts_a),
    .ts_b        (ts_b),
    .ts_c        (ts_c),
    .ts_vote     (ts_vote),
    .count_o     (count_o),
    .head_valid_o(head_valid_o),
    .fifo_full   (fifo_full),
    .fifo_write  (fifo_write),
    .fifo_pop    (u_fifo.pop),
    .write_index (write_index),
    .write_ts    (write_ts),
    .occupancy_q (u_queue.occupancy_q),
    .head_mask   (head_mask),
    .head_drop   (head_drop),
    .arrival_drop(arrival_drop),
    .tail_vec_q  (u_queue.tail_vec_q),
    .group_sum_q (u_overflow.group_sum_q),
    .part_sum_q  (u_overflow.part_sum_q),
    .total_q     (u_overflow.total_q),
    .parity_err_o(parity_err_o),
    .vote_err_o  (vote_err_o)
);
