+incdir+include
jf_sync.v
jf_ack_sync.v
jf_reset_sync.v
jf_ram.v
jf_lsc_secded_enc.v
jf_lsc_secded_dec.v
jf_lsc_lag.v
jf_lsc_cmp.v
jf_lsc_bus_reqbuf.v
jf_lsc_bus_reads.v
jf_lsc_bus.v
jf_lsc_ckpt.v
jf_lsc_ctrl.v
jf_lsc_regs.v
jf_lsc.v
