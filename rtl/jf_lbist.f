+incdir+include
jf_sync.v
jf_ack_sync.v
jf_reset_sync.v
jf_clock_gate.v
jf_copy_reg.v
jf_lbist_vote.v
jf_lbist_tmr.v
jf_lbist_prpg.v
jf_lbist_misr.v
jf_lbist_seq.v
jf_lbist_ctrl.v
jf_lbist_regs.v
jf_lbist.v
