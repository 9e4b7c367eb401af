# jf_log occurrence queue at NUM_FAULTS 16, with the FIFO full flag free and
# the timestamp counting up without a wrap:
# every occurrence of a freely chosen slot is written, counted as overflow or
# still queued, exactly once, and a queued entry drains one occurrence on every
# edge the FIFO has room, by k-induction; cover shows the cases are reachable.
# The upset task inverts any one control flop output of either copy, or the
# parity flop, on any cycle and proves every output equal to a second queue
# without upsets, by k-induction.
[tasks]
prove
cover
upset

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
upset: mode prove
upset: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang --top jf_log_queue_formal jf_defs.vh jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_queue_formal.sv
prove: prep -top jf_log_queue_formal
cover: read_slang --top jf_log_queue_formal jf_defs.vh jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_queue_formal.sv
cover: prep -top jf_log_queue_formal
upset: read_slang --top jf_log_queue_upset_formal jf_defs.vh jf_log_slots.v jf_log_find.v jf_copy_reg.v jf_log_queue.v jf_log_queue_upset_formal.sv
upset: prep -top jf_log_queue_upset_formal
upset: flatten
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.occupancy_q -port Q -portbit 0 -ctrl upset_sel 5 1
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.occupancy_q -port Q -portbit 1 -ctrl upset_sel 5 2
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 0 -ctrl upset_sel 5 3
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 1 -ctrl upset_sel 5 4
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 2 -ctrl upset_sel 5 5
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 3 -ctrl upset_sel 5 6
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 4 -ctrl upset_sel 5 7
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 5 -ctrl upset_sel 5 8
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 6 -ctrl upset_sel 5 9
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 7 -ctrl upset_sel 5 10
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 8 -ctrl upset_sel 5 11
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.next_index_q -port Q -portbit 9 -ctrl upset_sel 5 12
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_occupancy_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 13
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_occupancy_b.value_q -port Q -portbit 1 -ctrl upset_sel 5 14
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 15
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 1 -ctrl upset_sel 5 16
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 2 -ctrl upset_sel 5 17
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 3 -ctrl upset_sel 5 18
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 4 -ctrl upset_sel 5 19
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 5 -ctrl upset_sel 5 20
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 6 -ctrl upset_sel 5 21
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 7 -ctrl upset_sel 5 22
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 8 -ctrl upset_sel 5 23
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.u_next_index_b.value_q -port Q -portbit 9 -ctrl upset_sel 5 24
upset: mutate -mode inv -module jf_log_queue_upset_formal -cell $driver$u_dut.control_par_q -port Q -portbit 0 -ctrl upset_sel 5 25

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_copy_reg.v
../../rtl/jf_log_slots.v
../../rtl/jf_log_find.v
../../rtl/jf_log_queue.v
jf_log_queue_formal.sv
jf_log_queue_upset_formal.sv
