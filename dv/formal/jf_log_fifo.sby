# jf_log FIFO at LOG_DEPTH 8: count bounds and steps, and every word leaves in
# the order written and unchanged, by k-induction; cover shows a tracked word
# written into the last free place and a read pointer wrap. The upset task
# inverts any one control flop output of either copy, or the parity flop, on any
# cycle and proves every output equal to a second FIFO without upsets, by
# k-induction.
[tasks]
prove
cover
upset

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
upset: mode prove
upset: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang --top jf_log_fifo_formal jf_defs.vh jf_ram.v jf_copy_reg.v jf_log_fifo.v jf_log_fifo_formal.sv
prove: prep -top jf_log_fifo_formal
cover: read_slang --top jf_log_fifo_formal jf_defs.vh jf_ram.v jf_copy_reg.v jf_log_fifo.v jf_log_fifo_formal.sv
cover: prep -top jf_log_fifo_formal
upset: read_slang --top jf_log_fifo_upset_formal jf_defs.vh jf_ram.v jf_copy_reg.v jf_log_fifo.v jf_log_fifo_upset_formal.sv
upset: prep -top jf_log_fifo_upset_formal
upset: flatten
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 0 -ctrl upset_sel 5 1
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 1 -ctrl upset_sel 5 2
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 2 -ctrl upset_sel 5 3
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 3 -ctrl upset_sel 5 4
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 4 -ctrl upset_sel 5 5
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 5 -ctrl upset_sel 5 6
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.count_q -port Q -portbit 6 -ctrl upset_sel 5 7
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.read_ptr_q -port Q -portbit 0 -ctrl upset_sel 5 8
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.read_ptr_q -port Q -portbit 1 -ctrl upset_sel 5 9
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.read_ptr_q -port Q -portbit 2 -ctrl upset_sel 5 10
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.write_ptr_q -port Q -portbit 0 -ctrl upset_sel 5 11
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.write_ptr_q -port Q -portbit 1 -ctrl upset_sel 5 12
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.write_ptr_q -port Q -portbit 2 -ctrl upset_sel 5 13
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.head_valid_q -port Q -portbit 0 -ctrl upset_sel 5 14
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.bypass_q -port Q -portbit 0 -ctrl upset_sel 5 15
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 16
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 1 -ctrl upset_sel 5 17
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 2 -ctrl upset_sel 5 18
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 3 -ctrl upset_sel 5 19
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 4 -ctrl upset_sel 5 20
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 5 -ctrl upset_sel 5 21
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_count_b.value_q -port Q -portbit 6 -ctrl upset_sel 5 22
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_read_ptr_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 23
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_read_ptr_b.value_q -port Q -portbit 1 -ctrl upset_sel 5 24
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_read_ptr_b.value_q -port Q -portbit 2 -ctrl upset_sel 5 25
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_write_ptr_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 26
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_write_ptr_b.value_q -port Q -portbit 1 -ctrl upset_sel 5 27
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_write_ptr_b.value_q -port Q -portbit 2 -ctrl upset_sel 5 28
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_head_valid_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 29
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.u_bypass_b.value_q -port Q -portbit 0 -ctrl upset_sel 5 30
upset: mutate -mode inv -module jf_log_fifo_upset_formal -cell $driver$u_dut.control_par_q -port Q -portbit 0 -ctrl upset_sel 5 31

[files]
../../rtl/include/jf_defs.vh
../../rtl/jf_ram.v
../../rtl/jf_copy_reg.v
../../rtl/jf_log_fifo.v
jf_log_fifo_formal.sv
jf_log_fifo_upset_formal.sv
