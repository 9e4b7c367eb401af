  // deposits of the checked-group tests, applied between edges
  always @(negedge tb_if.clk) begin
    if (tests != null && tests.deposit_pending && edge_num >= tests.deposit_edge &&
        !(tests.deposit_flop inside {tests.FLOP_STAGE_VALID, tests.FLOP_STAGE_FIRE,
                                     tests.FLOP_STAGE_PARITY})) begin
      case (tests.deposit_flop)
        tests.FLOP_STORE_VALID: dut.u_bus.store_valid_q = dut.u_bus.store_valid_q ^ 1'b1;
        tests.FLOP_STORE_RD: dut.u_bus.store_rd_q = dut.u_bus.store_rd_q ^ 1'b1;
        tests.FLOP_STORE_WR: dut.u_bus.store_wr_q = dut.u_bus.store_wr_q ^ 1'b1;
        tests.FLOP_STORE_COUNT: dut.u_bus.store_count_q = dut.u_bus.store_count_q ^ 1'b1;
        tests.FLOP_CHECKED: dut.u_bus.checked_q = dut.u_bus.checked_q ^ 1'b1;
        tests.FLOP_RELEASED: dut.u_bus.released_q = dut.u_bus.released_q ^ 1'b1;
        tests.FLOP_WRITE_FIRST: dut.u_bus.write_first_q = !dut.u_bus.write_first_q;
        tests.FLOP_QUEUE_COPY: dut.u_bus.control_copy_n_q = dut.u_bus.control_copy_n_q ^ 1'b1;
        tests.FLOP_REQ_HEAD_PARITY:
        dut.u_bus.u_reqbuf.head_q[tests.deposit_bit] = !dut.u_bus.u_reqbuf.head_q[tests.deposit_bit];
        tests.FLOP_REQ_READY: dut.u_bus.u_reqbuf.ready_q = !dut.u_bus.u_reqbuf.ready_q;
        tests.FLOP_REQ_GONE: dut.u_bus.u_reqbuf.gone_q = dut.u_bus.u_reqbuf.gone_q ^ 1'b1;
        tests.FLOP_REQ_COPY:
        dut.u_bus.u_reqbuf.control_copy_n_q = dut.u_bus.u_reqbuf.control_copy_n_q ^ 1'b1;
        tests.FLOP_SYS_PARITY: dut.u_bus.sys_parity_q = !dut.u_bus.sys_parity_q;
        tests.FLOP_SYS_ADDR:
        dut.u_bus.sys_addr_q[tests.deposit_bit] = !dut.u_bus.sys_addr_q[tests.deposit_bit];
        tests.FLOP_READ_PARITY: dut.u_bus.u_reads.parity_q = !dut.u_bus.u_reads.parity_q;
        tests.FLOP_REPLAY_DATA: dut.u_bus.u_reads.replay_data_q = dut.u_bus.u_reads.replay_data_q ^ 1'b1;
        tests.FLOP_READ_FLIGHT: dut.u_bus.u_reads.flight_q = dut.u_bus.u_reads.flight_q ^ 1'b1;
        tests.FLOP_CONFIG_PARITY:
        dut.u_regs.config_parity_q[tests.deposit_bit] = !dut.u_regs.config_parity_q[tests.deposit_bit];
        tests.FLOP_BOOT_PC: dut.u_regs.boot_pc_q = dut.u_regs.boot_pc_q ^ 1'b1;
        tests.FLOP_DEV0_MASK: dut.u_regs.dev0_mask_q = dut.u_regs.dev0_mask_q ^ 1'b1;
        tests.FLOP_RESTORE_PARITY: dut.u_ckpt.restore_parity_q = !dut.u_ckpt.restore_parity_q;
        tests.FLOP_RESTORE_DATA: dut.u_ckpt.restore_data_q = dut.u_ckpt.restore_data_q ^ 1'b1;
        tests.FLOP_RESTORE_IDX: dut.u_ckpt.restore_idx_q = dut.u_ckpt.restore_idx_q ^ 1'b1;
        tests.FLOP_REGS_PARITY: dut.u_regs.control_parity_q = !dut.u_regs.control_parity_q;
        tests.FLOP_SCRUB_EN: dut.u_regs.scrub_en_q = !dut.u_regs.scrub_en_q;
        tests.FLOP_COUNT_COPY:
        dut.u_regs.mismatch_count_n_q = dut.u_regs.mismatch_count_n_q ^ 1'b1;
        tests.FLOP_CTRL_PARITY: dut.u_ctrl.control_parity_q = !dut.u_ctrl.control_parity_q;
        tests.FLOP_CTRL_FREEZE: dut.u_ctrl.freeze_mismatch_q = !dut.u_ctrl.freeze_mismatch_q;
        tests.FLOP_M_IN_PARITY: dut.u_lag.m_in_parity_q = !dut.u_lag.m_in_parity_q;
        tests.FLOP_CMP_VALID: dut.u_cmp.valid_q = !dut.u_cmp.valid_q;
        tests.FLOP_CMP_VALID_COPY: dut.u_cmp.valid_copy_n_q = !dut.u_cmp.valid_copy_n_q;
        tests.FLOP_FLAG_VALID: dut.u_cmp.flag_valid_q = !dut.u_cmp.flag_valid_q;
        tests.FLOP_FLAG_VALID_COPY: dut.u_cmp.flag_valid_copy_n_q = !dut.u_cmp.flag_valid_copy_n_q;
        tests.FLOP_CHK_VALID: dut.u_cmp.chk_valid_q = !dut.u_cmp.chk_valid_q;
        tests.FLOP_CHK_VALID_COPY: dut.u_cmp.chk_valid_copy_n_q = !dut.u_cmp.chk_valid_copy_n_q;
        tests.FLOP_SAFE_STEP: dut.u_ckpt.step_q = dut.u_ckpt.step_q ^ 1'b1;
        tests.FLOP_SAFE_SCRUB_PTR: dut.u_ckpt.scrub_ptr_q = dut.u_ckpt.scrub_ptr_q ^ 1'b1;
        tests.FLOP_SAFE_READ_VALID: dut.u_ckpt.read_valid_q = dut.u_ckpt.read_valid_q ^ 1'b1;
        tests.FLOP_SAFE_READ_SCRUB: dut.u_ckpt.read_scrub_q = dut.u_ckpt.read_scrub_q ^ 1'b1;
        tests.FLOP_SAFE_READ_BEAT: dut.u_ckpt.read_beat_q = dut.u_ckpt.read_beat_q ^ 1'b1;
        tests.FLOP_SAFE_READ_ZERO: dut.u_ckpt.read_zero_q = dut.u_ckpt.read_zero_q ^ 1'b1;
        tests.FLOP_SAFE_READ_ADDR: dut.u_ckpt.read_addr_q = dut.u_ckpt.read_addr_q ^ 1'b1;
        tests.FLOP_SAFE_READ_STALE: dut.u_ckpt.read_stale_q = dut.u_ckpt.read_stale_q ^ 1'b1;
        tests.FLOP_SAFE_INITIALIZED: dut.u_ckpt.initialized_q = dut.u_ckpt.initialized_q ^ 1'b1;
        tests.FLOP_SAFE_OWED: dut.u_ckpt.owed_q = dut.u_ckpt.owed_q ^ 1'b1;
        tests.FLOP_SAFE_COPY: dut.u_ckpt.control_copy_n_q = dut.u_ckpt.control_copy_n_q ^ 1'b1;
        tests.FLOP_RESTORE_PC: dut.u_ckpt.restore_pc_q = dut.u_ckpt.restore_pc_q ^ 1'b1;
        tests.FLOP_FREEZE_COPY:
        dut.u_ctrl.freeze_mismatch_n_q = dut.u_ctrl.freeze_mismatch_n_q ^ 1'b1;
        tests.FLOP_BUS_ERROR: dut.u_bus.bus_error_q = dut.u_bus.bus_error_q ^ 1'b1;
        tests.FLOP_BUS_ERROR_COPY: dut.u_bus.bus_error_n_q = dut.u_bus.bus_error_n_q ^ 1'b1;
        tests.FLOP_SELFTEST_BUSY: dut.u_cmp.busy_q = dut.u_cmp.busy_q ^ 1'b1;
        tests.FLOP_SELFTEST_STEP: dut.u_cmp.step_q = dut.u_cmp.step_q ^ 1'b1;
        tests.FLOP_SELFTEST_PASS: dut.u_cmp.pass_q = dut.u_cmp.pass_q ^ 1'b1;
        tests.FLOP_SELFTEST_COPY:
        dut.u_cmp.selftest_copy_n_q = dut.u_cmp.selftest_copy_n_q ^ 1'b1;
        tests.FLOP_XFER: dut.u_regs.xfer_q = dut.u_regs.xfer_q ^ 1'b1;
        tests.FLOP_RD_WORD: dut.u_regs.rd_word_q = dut.u_regs.rd_word_q ^ 1'b1;
        tests.FLOP_READ_BAD: dut.u_regs.read_bad_q = dut.u_regs.read_bad_q ^ 1'b1;
        tests.FLOP_XFER_PARITY: dut.u_regs.xfer_parity_q = dut.u_regs.xfer_parity_q ^ 1'b1;
        tests.FLOP_PREADY: dut.u_regs.pready_q = dut.u_regs.pready_q ^ 1'b1;
        tests.FLOP_PSLVERR: dut.u_regs.pslverr_q = dut.u_regs.pslverr_q ^ 1'b1;
        tests.FLOP_PRDATA:
        dut.u_regs.prdata_q[tests.deposit_bit] = !dut.u_regs.prdata_q[tests.deposit_bit];
        tests.FLOP_RESPONSE_PARITY:
        dut.u_regs.response_parity_q = dut.u_regs.response_parity_q ^ 1'b1;
        tests.FLOP_WR: dut.u_regs.wr_q = dut.u_regs.wr_q ^ 1'b1;
        tests.FLOP_WR_WORD: dut.u_regs.wr_word_q = dut.u_regs.wr_word_q ^ 1'b1;
        tests.FLOP_WR_DATA:
        dut.u_regs.wr_data_q[tests.deposit_bit] = !dut.u_regs.wr_data_q[tests.deposit_bit];
        tests.FLOP_WRITE_PARITY: dut.u_regs.write_parity_q = dut.u_regs.write_parity_q ^ 1'b1;
        tests.FLOP_CMD_START: dut.u_regs.cmd_start_q = dut.u_regs.cmd_start_q ^ 1'b1;
        tests.FLOP_CMD_START_COPY: dut.u_regs.cmd_start_n_q = dut.u_regs.cmd_start_n_q ^ 1'b1;
        tests.FLOP_CMD_SELFTEST: dut.u_regs.cmd_selftest_q = dut.u_regs.cmd_selftest_q ^ 1'b1;
        tests.FLOP_CMD_SELFTEST_COPY:
        dut.u_regs.cmd_selftest_n_q = dut.u_regs.cmd_selftest_n_q ^ 1'b1;
        tests.FLOP_START: dut.u_regs.start_q = dut.u_regs.start_q ^ 1'b1;
        tests.FLOP_START_COPY: dut.u_regs.start_n_q = dut.u_regs.start_n_q ^ 1'b1;
        tests.FLOP_SELFTEST_START:
        dut.u_regs.selftest_start_q = dut.u_regs.selftest_start_q ^ 1'b1;
        tests.FLOP_SELFTEST_START_COPY:
        dut.u_regs.selftest_start_n_q = dut.u_regs.selftest_start_n_q ^ 1'b1;
        tests.FLOP_FLAGS_BEHIND: dut.u_regs.flags_behind_q = dut.u_regs.flags_behind_q ^ 1'b1;
        tests.FLOP_FLAGS_BEHIND_COPY:
        dut.u_regs.flags_behind_n_q = dut.u_regs.flags_behind_n_q ^ 1'b1;
        tests.FLOP_SYS_WDATA:
        dut.u_bus.sys_wdata_q[tests.deposit_bit] = !dut.u_bus.sys_wdata_q[tests.deposit_bit];
        tests.FLOP_SYS_VALID: dut.u_bus.sys_valid_q = dut.u_bus.sys_valid_q ^ 1'b1;
        tests.FLOP_CTRL_MISMATCH: dut.u_ctrl.mismatch_q = dut.u_ctrl.mismatch_q ^ 1'b1;
        tests.FLOP_CTRL_FATAL: dut.u_ctrl.fatal_q = dut.u_ctrl.fatal_q ^ 1'b1;
        tests.FLOP_CTRL_RB_ACK: dut.u_ctrl.rb_ack_q = dut.u_ctrl.rb_ack_q ^ 1'b1;
        tests.FLOP_CTRL_CAUSE:
        dut.u_ctrl.cause_q[tests.deposit_bit] = !dut.u_ctrl.cause_q[tests.deposit_bit];
        default: tb_error($sformatf("testbench: no access to flop %0d", tests.deposit_flop));
      endcase
      tests.deposit_done = edge_num;
      tests.deposit_pending = 0;
    end
  end

  // delay stages exist up to LAG - 1 only
  for (genvar stage = 0; stage < 4; stage++) begin : g_stage_access
    if (stage < LAG) begin : g_present
      always @(negedge tb_if.clk) begin
        if (tests != null && tests.deposit_pending && edge_num >= tests.deposit_edge &&
            tests.deposit_flop inside {tests.FLOP_STAGE_VALID, tests.FLOP_STAGE_FIRE,
                                       tests.FLOP_STAGE_PARITY} && tests.deposit_bit == stage) begin
          case (tests.deposit_flop)
            tests.FLOP_STAGE_VALID:
            dut.u_lag.g_stage[stage].valid_q = !dut.u_lag.g_stage[stage].valid_q;
            tests.FLOP_STAGE_FIRE: dut.u_lag.g_stage[stage].fire_q = !dut.u_lag.g_stage[stage].fire_q;
            default: dut.u_lag.g_stage[stage].parity_q = !dut.u_lag.g_stage[stage].parity_q;
          endcase
          tests.deposit_done = edge_num;
          tests.deposit_pending = 0;
        end
      end
    end
  end

  // reset chain flops held low, one cycle per falling edge, after the tests set the count
  always @(negedge tb_if.clk) begin
    #1;
    if (tests != null && tests.chain_hold > 0) begin
      case (tests.chain_flop)
        tests.CHAIN_A_STAGE1: dut.u_reset_sync.u_chain_a.stage1_q = 1'b0;
        tests.CHAIN_A_STAGE2: dut.u_reset_sync.u_chain_a.stage2_q = 1'b0;
        tests.CHAIN_B_STAGE1: dut.u_reset_sync.u_chain_b.stage1_q = 1'b0;
        default: dut.u_reset_sync.u_chain_b.stage2_q = 1'b0;
      endcase
      tests.chain_hold--;
    end
  end

  // bound checkers off while a test holds a wrong value that outlives FAILED
  bit checkers_were_off = 0;
  always @(negedge tb_if.clk) begin
    if (tests != null && tests.checkers_off != checkers_were_off) begin
      if (tests.checkers_off) $assertoff;
      else $asserton;
      checkers_were_off = tests.checkers_off;
    end
  end
