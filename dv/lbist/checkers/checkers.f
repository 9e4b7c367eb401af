jf_lbist_seq_checker.sv
jf_lbist_seq_bind.sv
jf_lbist_ctrl_checker.sv
jf_lbist_ctrl_bind.sv
jf_lbist_cover.sv
jf_lbist_props.sv
