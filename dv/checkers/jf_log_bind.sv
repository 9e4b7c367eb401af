bind jf_log jf_log_checker #(
    .NUM_FAULTS(NUM_FAULTS),
    .LOG_DEPTH (LOG_DEPTH)
) u_log_checker (
    .clk(clk),
    .rst_n(rst_n),
    .vec_slot_occ(vec_slot_occ),
    .ts_a(ts_a),
    .ts_b(ts_b),
    .ts_c(ts_c),
    .ts_vote(ts_vote),
    .count_o(count_o),
    .head_valid_o(head_valid_o),
    .fifo_full(fifo_full),
    .fifo_write(fifo_write),
    .fifo_pop(u_fifo.pop),
    .fifo_word(write_word),
    .head_word(u_fifo.head_q),
    .second_word(u_fifo.second_q),
    .read_ptr(u_fifo.read_ptr_q),
    .write_ptr(u_fifo.write_ptr_q),
    .write_index(write_index),
    .write_ts(write_ts),
    .occupancy_q(u_queue.occupancy_q),
    .queue_control_a({u_queue.occupancy_q, u_queue.next_index_q}),
    .queue_control_b({u_queue.u_occupancy_b.value_q, u_queue.u_next_index_b.value_q}),
    .fifo_control_a({
      u_fifo.count_q, u_fifo.read_ptr_q, u_fifo.write_ptr_q, u_fifo.head_valid_q, u_fifo.bypass_q
    }),
    .fifo_control_b({
      u_fifo.u_count_b.value_q,
      u_fifo.u_read_ptr_b.value_q,
      u_fifo.u_write_ptr_b.value_q,
      u_fifo.u_head_valid_b.value_q,
      u_fifo.u_bypass_b.value_q
    }),
    .head_mask(head_mask),
    .head_drop(head_drop),
    .arrival_drop(arrival_drop),
    .tail_vec_q(u_queue.tail_vec_q),
    .group_sum_q(u_overflow.group_sum_q),
    .part_sum_q(u_overflow.part_sum_q),
    .total_q(u_overflow.total_q),
    .internal_q(internal_q),
    .internal_par_q(internal_par_q),
    .parity_err_o(parity_err_o),
    .vote_err_o(vote_err_o)
);
