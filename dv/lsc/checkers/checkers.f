jf_lsc_ctrl_checker.sv
jf_lsc_ckpt_checker.sv
jf_lsc_ctrl_bind.sv
jf_lsc_ckpt_bind.sv
