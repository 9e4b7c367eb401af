# jf_lbist_ctrl against its mutant, from reset, with every register of the
# unit compared through observed_o
[gold]
read_verilog -I gold/rtl/include gold/rtl/jf_sync.v gold/rtl/jf_ack_sync.v gold/rtl/jf_copy_reg.v gold/rtl/jf_lbist_vote.v gold/rtl/jf_lbist_tmr.v gold/rtl/jf_lbist_ctrl.v gold/dv/mutants/jf_mutant_lbist_ctrl_env.v

[gate]
read_verilog -I gate/rtl/include gate/rtl/jf_sync.v gate/rtl/jf_ack_sync.v gate/rtl/jf_copy_reg.v gate/rtl/jf_lbist_vote.v gate/rtl/jf_lbist_tmr.v gate/rtl/jf_lbist_ctrl.v gate/dv/mutants/jf_mutant_lbist_ctrl_env.v

[script]
hierarchy -top jf_mutant_lbist_ctrl_env
proc
# the synchronizer chains and the voted copies are kept apart for synthesis,
# not here
setattr -unset keep_hierarchy c:*
flatten
connect -nounset -set peek_state u_ctrl.state_q
connect -nounset -set peek_state_parity u_ctrl.state_parity_q
connect -nounset -set peek_count u_ctrl.count_q
connect -nounset -set peek_aborted u_ctrl.aborted_q
connect -nounset -set peek_elapsed u_ctrl.elapsed_q
connect -nounset -set peek_req u_ctrl.req_q
connect -nounset -set peek_hb u_ctrl.hb_q
connect -nounset -set peek_hb_count u_ctrl.hb_count_q
connect -nounset -set peek_timer_on u_ctrl.timer_on_q
connect -nounset -set peek_remaining u_ctrl.remaining_q
connect -nounset -set peek_at_one u_ctrl.at_one_q
connect -nounset -set peek_gate u_ctrl.gate_q
connect -nounset -set peek_test_mode u_ctrl.test_mode_q
connect -nounset -set peek_iso u_ctrl.iso_q
connect -nounset -set peek_cut_rst_n u_ctrl.cut_rst_n_q
connect -nounset -set peek_load u_ctrl.load_q
connect -nounset -set peek_outcome u_ctrl.outcome_q
connect -nounset -set peek_fail u_ctrl.fail_q
connect -nounset -set peek_timeout u_ctrl.timeout_q
connect -nounset -set peek_error u_ctrl.error_q
connect -nounset -set peek_session_done u_ctrl.session_done_q
connect -nounset -set peek_run_start u_ctrl.run_start_q
connect -nounset -set peek_missed u_ctrl.missed_q
connect -nounset -set peek_int_fault u_ctrl.int_fault_q
connect -nounset -set peek_ack_held[0] u_ctrl.u_ack_sync.held_a_q
connect -nounset -set peek_ack_held[1] u_ctrl.u_ack_sync.held_b_q
connect -nounset -set peek_ack_held[2] u_ctrl.u_ack_sync.level_q
connect -nounset -set peek_ack_held[3] u_ctrl.u_ack_sync.differ_q
connect -nounset -set peek_ack_held[4] u_ctrl.u_ack_sync.last_a_q
connect -nounset -set peek_ack_chains[0] u_ctrl.u_ack_sync.u_chain_a.stage1_q
connect -nounset -set peek_ack_chains[1] u_ctrl.u_ack_sync.u_chain_a.stage2_q
connect -nounset -set peek_ack_chains[2] u_ctrl.u_ack_sync.u_chain_b.stage1_q
connect -nounset -set peek_ack_chains[3] u_ctrl.u_ack_sync.u_chain_b.stage2_q
prep -top jf_mutant_lbist_ctrl_env

[match *]
gold-nomatch u_ctrl.*
gold-nomatch peek_*
gold-nomatch started
gold-nomatch registers
gold-nomatch unit_rst_n
gold-nomatch live*

[partition *]
merge *_o

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
