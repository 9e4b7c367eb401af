+incdir+../../../../rtl/include
../../../../rtl/jf_clock_gate.v
../../../../rtl/jf_lbist_prpg.v
../../../../rtl/jf_lbist_misr.v
../../../../rtl/jf_lbist_regs.v
jf_lbist_data_tb.sv
