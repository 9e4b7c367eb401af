# jf_lsc_cmp with an 8-bit misc field against its mutant, from reset, with
# every register of the comparator compared through observed_o. The clean bit,
# the carried data and the PC are compared only with a valid check or flag
# stage, because that is how the controller and the safe state read them. With the whole state compared, induction of depth 2 closes the
# proof. The engine is yices, because bitwuzla does not finish the induction
# within the time a mutant is given.
[gold]
read_verilog -I gold/rtl/include gold/rtl/jf_lsc_secded_enc.v gold/rtl/jf_lsc_cmp.v gold/dv/mutants/jf_mutant_lsc_cmp_env.v

[gate]
read_verilog -I gate/rtl/include gate/rtl/jf_lsc_secded_enc.v gate/rtl/jf_lsc_cmp.v gate/dv/mutants/jf_mutant_lsc_cmp_env.v

[script]
hierarchy -top jf_mutant_lsc_cmp_env
proc
flatten
connect -nounset -set peek_m u_cmp.m_q
connect -nounset -set peek_c u_cmp.c_q
connect -nounset -set peek_fire u_cmp.fire_q
connect -nounset -set peek_valid u_cmp.valid_q
connect -nounset -set peek_parity u_cmp.parity_q
connect -nounset -set peek_overlap u_cmp.overlap_q
connect -nounset -set peek_group u_cmp.group_q
connect -nounset -set peek_flag_valid u_cmp.flag_valid_q
connect -nounset -set peek_parity_err u_cmp.parity_err_q
connect -nounset -set peek_flag_ctl u_cmp.flag_ctl_q
connect -nounset -set peek_flag_ctl_parity u_cmp.flag_ctl_parity_q
connect -nounset -set peek_flag_data u_cmp.flag_data_q
connect -nounset -set peek_flag_pc u_cmp.flag_pc_q
connect -nounset -set peek_chk_valid u_cmp.chk_valid_q
connect -nounset -set peek_chk_clean u_cmp.chk_clean_q
connect -nounset -set peek_chk_ctl u_cmp.chk_ctl_q
connect -nounset -set peek_chk_ctl_parity u_cmp.chk_ctl_parity_q
connect -nounset -set peek_chk_data u_cmp.chk_data_q
connect -nounset -set peek_chk_pc u_cmp.chk_pc_q
connect -nounset -set peek_busy u_cmp.busy_q
connect -nounset -set peek_step u_cmp.step_q
connect -nounset -set peek_pass u_cmp.pass_q
connect -nounset -set peek_valid_copy_n u_cmp.valid_copy_n_q
connect -nounset -set peek_flag_valid_copy_n u_cmp.flag_valid_copy_n_q
connect -nounset -set peek_chk_valid_copy_n u_cmp.chk_valid_copy_n_q
connect -nounset -set peek_lag_err u_cmp.lag_err_q
connect -nounset -set peek_selftest_copy_n u_cmp.selftest_copy_n_q
prep -top jf_mutant_lsc_cmp_env

[match *]
gold-nomatch u_cmp.*
gold-nomatch peek_*
gold-nomatch chk_clean
gold-nomatch flag_valid
gold-nomatch chk_ret_data
gold-nomatch chk_ret_pc
gold-nomatch started

[partition *]
merge *_o

[strategy sby]
use sby
engine smtbmc yices
depth 2
