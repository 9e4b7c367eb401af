# jf_lbist_regs at the min build against its mutant, from reset, with every
# register of the unit compared through observed_o, the read word and its
# error flag only in the wait state of a read, the one cycle that reads them
[gold]
read_verilog -I gold/rtl/include gold/rtl/jf_lbist_regs.v gold/dv/mutants/jf_mutant_lbist_regs_env.v

[gate]
read_verilog -I gate/rtl/include gate/rtl/jf_lbist_regs.v gate/dv/mutants/jf_mutant_lbist_regs_env.v

[script]
hierarchy -top jf_mutant_lbist_regs_env
proc
flatten
connect -nounset -set peek_xfer u_regs.xfer_q
connect -nounset -set peek_pready u_regs.pready_q
connect -nounset -set peek_pslverr u_regs.pslverr_q
connect -nounset -set peek_prdata u_regs.prdata_q
connect -nounset -set peek_rd_word u_regs.rd_word_q
connect -nounset -set peek_read_bad u_regs.read_bad_q
connect -nounset -set peek_wr_data u_regs.wr_data_q
connect -nounset -set peek_wr_word u_regs.wr_word_q
connect -nounset -set peek_wr u_regs.wr_q
connect -nounset -set peek_start_cmd u_regs.start_cmd_q
connect -nounset -set peek_abort_cmd u_regs.abort_cmd_q
connect -nounset -set peek_wr_parity u_regs.wr_parity_q
connect -nounset -set peek_cmd_parity u_regs.cmd_parity_q
connect -nounset -set peek_periodic u_regs.periodic_q
connect -nounset -set peek_lock u_regs.lock_q
connect -nounset -set peek_shift_div u_regs.shift_div_q
connect -nounset -set peek_se_settle u_regs.se_settle_q
connect -nounset -set peek_capture u_regs.capture_q
connect -nounset -set peek_chain_len u_regs.chain_len_q
connect -nounset -set peek_patterns u_regs.patterns_q
connect -nounset -set peek_seed u_regs.seed_q
connect -nounset -set peek_signature_lo u_regs.signature_lo_q
connect -nounset -set peek_chain_mask_lo u_regs.chain_mask_lo_q
connect -nounset -set peek_period u_regs.period_q
connect -nounset -set peek_quiesce_timeout u_regs.quiesce_timeout_q
connect -nounset -set peek_irq_enable u_regs.irq_enable_q
connect -nounset -set peek_parity u_regs.parity_q
connect -nounset -set peek_parity_err u_regs.parity_err_q
connect -nounset -set peek_done u_regs.done_q
connect -nounset -set peek_run_count u_regs.run_count_q
connect -nounset -set peek_fail_count u_regs.fail_count_q
connect -nounset -set peek_missed_count u_regs.missed_count_q
connect -nounset -set peek_intfault u_regs.intfault_q
connect -nounset -set peek_irq u_regs.irq_q
prep -top jf_mutant_lbist_regs_env

[match *]
gold-nomatch u_regs.*
gold-nomatch peek_*
gold-nomatch started
gold-nomatch read_wait

[partition *]
merge *_o

[strategy sby]
use sby
engine abc pdr
