jf_lsc_ctrl_checker.sv
jf_lsc_ckpt_code_pkg.sv
jf_lsc_ckpt_checker.sv
jf_lsc_ctrl_bind.sv
jf_lsc_ckpt_bind.sv
jf_lsc_ctrl_timing_checker.sv
jf_lsc_ctrl_timing_bind.sv
jf_lsc_cover_points.sv
jf_lsc_bus_checker.sv jf_lsc_bus_bind.sv
