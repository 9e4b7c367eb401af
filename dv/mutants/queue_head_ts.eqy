# jf_log_queue and jf_log_fifo at 16 faults and depth 8, joined as in jf_log,
# against the mutant, from reset. The queue's write timestamp reaches only the
# FIFO in jf_log, so the FIFO is compared in its place. Every register of both
# is compared through observed_o.
[gold]
read_verilog -I gold/rtl/include gold/rtl/jf_ram.v gold/rtl/jf_copy_reg.v gold/rtl/jf_log_slots.v gold/rtl/jf_log_find.v gold/rtl/jf_log_queue.v gold/rtl/jf_log_fifo.v gold/dv/mutants/jf_mutant_drain_env.v

[gate]
read_verilog -I gate/rtl/include gate/rtl/jf_ram.v gate/rtl/jf_copy_reg.v gate/rtl/jf_log_slots.v gate/rtl/jf_log_find.v gate/rtl/jf_log_queue.v gate/rtl/jf_log_fifo.v gate/dv/mutants/jf_mutant_drain_env.v

[script]
hierarchy -top jf_mutant_drain_env
proc
setattr -unset keep_hierarchy
flatten
memory -nomap
memory_map
connect -nounset -set peek_head_vec u_queue.head_vec_q
connect -nounset -set peek_head_par u_queue.head_par_q
connect -nounset -set peek_head_ts u_queue.head_ts_q
connect -nounset -set peek_head_ts_par u_queue.head_ts_par_q
connect -nounset -set peek_tail_vec u_queue.tail_vec_q
connect -nounset -set peek_tail_par u_queue.tail_par_q
connect -nounset -set peek_tail_ts u_queue.tail_ts_q
connect -nounset -set peek_tail_ts_par u_queue.tail_ts_par_q
connect -nounset -set peek_occupancy u_queue.occupancy_q
connect -nounset -set peek_next_index u_queue.next_index_q
connect -nounset -set peek_queue_control_par u_queue.control_par_q
connect -nounset -set peek_count u_fifo.count_q
connect -nounset -set peek_read_ptr u_fifo.read_ptr_q
connect -nounset -set peek_write_ptr u_fifo.write_ptr_q
connect -nounset -set peek_head_valid u_fifo.head_valid_q
connect -nounset -set peek_head u_fifo.head_q
connect -nounset -set peek_second u_fifo.second_q
connect -nounset -set peek_bypass u_fifo.bypass_q
connect -nounset -set peek_bypass_word u_fifo.bypass_word_q
connect -nounset -set peek_fifo_control_par u_fifo.control_par_q
connect -nounset -set peek_ram_read u_fifo.u_ram.g_flops.rd_data_q
connect -nounset -set peek_ram[77:0] u_fifo.u_ram.g_flops.mem_q[0]
connect -nounset -set peek_ram[155:78] u_fifo.u_ram.g_flops.mem_q[1]
connect -nounset -set peek_ram[233:156] u_fifo.u_ram.g_flops.mem_q[2]
connect -nounset -set peek_ram[311:234] u_fifo.u_ram.g_flops.mem_q[3]
connect -nounset -set peek_ram[389:312] u_fifo.u_ram.g_flops.mem_q[4]
connect -nounset -set peek_ram[467:390] u_fifo.u_ram.g_flops.mem_q[5]
connect -nounset -set peek_ram[545:468] u_fifo.u_ram.g_flops.mem_q[6]
connect -nounset -set peek_ram[623:546] u_fifo.u_ram.g_flops.mem_q[7]
prep -top jf_mutant_drain_env

[match *]
gold-nomatch u_queue.*
gold-nomatch u_fifo.*
gold-nomatch peek_*
gold-nomatch queue_valid
gold-nomatch fifo_full
gold-nomatch write_ts
gold-nomatch write_ts_par
gold-nomatch write_word
gold-nomatch started

[partition *]
merge *_o

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
