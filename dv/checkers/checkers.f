jf_input_checker.sv
jf_input_bind.sv
jf_policy_checker.sv
jf_policy_bind.sv
jf_core_checker.sv
jf_core_bind.sv
jf_rollback_checker.sv
jf_rollback_bind.sv
jf_log_checker.sv
jf_log_bind.sv
jf_regs_checker.sv
jf_regs_bind.sv
jf_reset_sync_checker.sv
jf_reset_sync_bind.sv
jf_ack_sync_checker.sv
jf_ack_sync_bind.sv
jf_input_formal_sva.sv
jf_policy_formal_sva.sv
jf_core_formal_sva.sv
jf_rollback_formal_sva.sv
jf_log_formal_sva.sv
jf_formal_sva_bind.sv
jf_cover_points.sv
jf_cover_points_bind.sv
