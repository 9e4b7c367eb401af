# jf_lsc_ckpt with 16 state words against its mutant, from reset, with every
# register of the unit and every word of its RAM compared through observed_o.
# With the whole state compared, induction of depth 2 closes the proof.
[gold]
read_verilog -I gold/rtl/include gold/rtl/jf_ram.v gold/rtl/jf_lsc_secded_enc.v gold/rtl/jf_lsc_secded_dec.v gold/rtl/jf_lsc_ckpt.v gold/dv/mutants/jf_mutant_lsc_ckpt_env.v

[gate]
read_verilog -I gate/rtl/include gate/rtl/jf_ram.v gate/rtl/jf_lsc_secded_enc.v gate/rtl/jf_lsc_secded_dec.v gate/rtl/jf_lsc_ckpt.v gate/dv/mutants/jf_mutant_lsc_ckpt_env.v

[script]
hierarchy -top jf_mutant_lsc_ckpt_env
proc
flatten
memory -nomap
memory_map
connect -nounset -set peek_pc_code u_ckpt.pc_code_q
connect -nounset -set peek_step u_ckpt.step_q
connect -nounset -set peek_scrub_ptr u_ckpt.scrub_ptr_q
connect -nounset -set peek_initialized u_ckpt.initialized_q
connect -nounset -set peek_read_valid u_ckpt.read_valid_q
connect -nounset -set peek_read_scrub u_ckpt.read_scrub_q
connect -nounset -set peek_read_beat u_ckpt.read_beat_q
connect -nounset -set peek_read_zero u_ckpt.read_zero_q
connect -nounset -set peek_read_addr u_ckpt.read_addr_q
connect -nounset -set peek_read_stale u_ckpt.read_stale_q
connect -nounset -set peek_owed u_ckpt.owed_q
connect -nounset -set peek_restore_valid u_ckpt.restore_valid_q
connect -nounset -set peek_restore_pc u_ckpt.restore_pc_q
connect -nounset -set peek_restore_idx u_ckpt.restore_idx_q
connect -nounset -set peek_restore_data u_ckpt.restore_data_q
connect -nounset -set peek_restore_parity u_ckpt.restore_parity_q
connect -nounset -set peek_control_copy_n u_ckpt.control_copy_n_q
connect -nounset -set peek_control_err u_ckpt.control_err_q
connect -nounset -set peek_ram_read u_ckpt.u_ram.g_flops.rd_data_q
connect -nounset -set peek_ram[38:0] u_ckpt.u_ram.g_flops.mem_q[0]
connect -nounset -set peek_ram[77:39] u_ckpt.u_ram.g_flops.mem_q[1]
connect -nounset -set peek_ram[116:78] u_ckpt.u_ram.g_flops.mem_q[2]
connect -nounset -set peek_ram[155:117] u_ckpt.u_ram.g_flops.mem_q[3]
connect -nounset -set peek_ram[194:156] u_ckpt.u_ram.g_flops.mem_q[4]
connect -nounset -set peek_ram[233:195] u_ckpt.u_ram.g_flops.mem_q[5]
connect -nounset -set peek_ram[272:234] u_ckpt.u_ram.g_flops.mem_q[6]
connect -nounset -set peek_ram[311:273] u_ckpt.u_ram.g_flops.mem_q[7]
connect -nounset -set peek_ram[350:312] u_ckpt.u_ram.g_flops.mem_q[8]
connect -nounset -set peek_ram[389:351] u_ckpt.u_ram.g_flops.mem_q[9]
connect -nounset -set peek_ram[428:390] u_ckpt.u_ram.g_flops.mem_q[10]
connect -nounset -set peek_ram[467:429] u_ckpt.u_ram.g_flops.mem_q[11]
connect -nounset -set peek_ram[506:468] u_ckpt.u_ram.g_flops.mem_q[12]
connect -nounset -set peek_ram[545:507] u_ckpt.u_ram.g_flops.mem_q[13]
connect -nounset -set peek_ram[584:546] u_ckpt.u_ram.g_flops.mem_q[14]
connect -nounset -set peek_ram[623:585] u_ckpt.u_ram.g_flops.mem_q[15]
prep -top jf_mutant_lsc_ckpt_env

[match *]
gold-nomatch u_ckpt.*
gold-nomatch peek_*
gold-nomatch started

[partition *]
merge *_o

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
