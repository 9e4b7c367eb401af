+incdir+include
jf_sync.v
jf_ack_sync.v
jf_reset_sync.v
jf_ram.v
jf_copy_reg.v
jf_input.v
jf_policy.v
jf_reaction.v
jf_errout.v
jf_core.v
jf_rollback_pair.v
jf_rollback.v
jf_log_ts.v
jf_log_slots.v
jf_log_popcount.v
jf_log_find.v
jf_log_queue.v
jf_log_fifo.v
jf_log_overflow.v
jf_log_first.v
jf_log.v
jf_regs_word.v
jf_regs_apb.v
jf_regs_cfg.v
jf_regs_policy.v
jf_regs_event.v
jf_regs_rdmux.v
jf_regs.v
jf_fcu.v
