module lsc_regmap_dump #(
    parameter integer MAX_MISC_W = 128
);

  `include "jf_lsc_defs.vh"
  `include "jf_lsc_regmap.vh"

  localparam integer MAX_GROUPS = (CMP_MISC_LSB + MAX_MISC_W + GROUP_W - 1) / GROUP_W;

  initial begin
    $display("REG_ID 0x%h", 32'(LSC_REG_ID));
    $display("REG_PARAMS 0x%h", 32'(LSC_REG_PARAMS));
    $display("REG_CTRL 0x%h", 32'(LSC_REG_CTRL));
    $display("REG_STATUS 0x%h", 32'(LSC_REG_STATUS));
    $display("REG_BOOT_PC 0x%h", 32'(LSC_REG_BOOT_PC));
    $display("REG_DEV0_BASE 0x%h", 32'(LSC_REG_DEV0_BASE));
    $display("REG_DEV0_MASK 0x%h", 32'(LSC_REG_DEV0_MASK));
    $display("REG_DEV1_BASE 0x%h", 32'(LSC_REG_DEV1_BASE));
    $display("REG_DEV1_MASK 0x%h", 32'(LSC_REG_DEV1_MASK));
    $display("REG_SYNDROME 0x%h", 32'(LSC_REG_SYNDROME));
    $display("REG_MISMATCH_CYCLE_LO 0x%h", 32'(LSC_REG_MISMATCH_CYCLE_LO));
    $display("REG_MISMATCH_CYCLE_HI 0x%h", 32'(LSC_REG_MISMATCH_CYCLE_HI));
    $display("REG_MISMATCH_COUNT 0x%h", 32'(LSC_REG_MISMATCH_COUNT));
    $display("REG_ECC_CORRECTED 0x%h", 32'(LSC_REG_ECC_CORRECTED));
    $display("REG_BUS_ERROR 0x%h", 32'(LSC_REG_BUS_ERROR));
    $display("REG_SELFTEST 0x%h", 32'(LSC_REG_SELFTEST));
    $display("REG_IRQ_ENABLE 0x%h", 32'(LSC_REG_IRQ_ENABLE));
    $display("REG_IRQ_STATUS 0x%h", 32'(LSC_REG_IRQ_STATUS));
    $display("REG_CYCLE_LO 0x%h", 32'(LSC_REG_CYCLE_LO));
    $display("REG_CYCLE_HI 0x%h", 32'(LSC_REG_CYCLE_HI));
    $display("ID_VALUE 0x%h", 32'(LSC_ID_VALUE));
    $display("PARAMS_LAG_LSB 0x%h", 32'(LSC_PARAMS_LAG_LSB));
    $display("PARAMS_MAX_READS_LSB 0x%h", 32'(LSC_PARAMS_MAX_READS_LSB));
    $display("PARAMS_STORE_DEPTH_LSB 0x%h", 32'(LSC_PARAMS_STORE_DEPTH_LSB));
    $display("PARAMS_RETIRE_DIST_LSB 0x%h", 32'(LSC_PARAMS_RETIRE_DIST_LSB));
    $display("PARAMS_STATE_WORDS_LSB 0x%h", 32'(LSC_PARAMS_STATE_WORDS_LSB));
    $display("PARAMS_LAG_W 0x%h", 32'(LSC_PARAMS_MAX_READS_LSB - LSC_PARAMS_LAG_LSB));
    $display("PARAMS_MAX_READS_W 0x%h", 32'(LSC_PARAMS_STORE_DEPTH_LSB - LSC_PARAMS_MAX_READS_LSB));
    $display("PARAMS_STORE_DEPTH_W 0x%h",
             32'(LSC_PARAMS_RETIRE_DIST_LSB - LSC_PARAMS_STORE_DEPTH_LSB));
    $display("PARAMS_RETIRE_DIST_W 0x%h",
             32'(LSC_PARAMS_STATE_WORDS_LSB - LSC_PARAMS_RETIRE_DIST_LSB));
    $display("CTRL_RUN_BIT 0x%h", 32'(LSC_CTRL_RUN_BIT));
    $display("CTRL_SCRUB_EN_BIT 0x%h", 32'(LSC_CTRL_SCRUB_EN_BIT));
    $display("STATUS_STATE_LSB 0x%h", 32'(LSC_STATUS_STATE_LSB));
    $display("STATUS_STATE_W 0x%h", 32'(STATE_W));
    $display("STATUS_CAUSE_LSB 0x%h", 32'(LSC_STATUS_CAUSE_LSB));
    $display("STATUS_CAUSE_W 0x%h", 32'(CAUSE_W));
    $display("STATUS_REPLAY_BIT 0x%h", 32'(LSC_STATUS_REPLAY_BIT));
    $display("STATUS_HOLD_BIT 0x%h", 32'(LSC_STATUS_HOLD_BIT));
    $display("ST_STOPPED 0x%h", 32'(ST_STOPPED));
    $display("ST_RUN 0x%h", 32'(ST_RUN));
    $display("ST_FROZEN 0x%h", 32'(ST_FROZEN));
    $display("ST_DRAIN 0x%h", 32'(ST_DRAIN));
    $display("ST_RESTORE 0x%h", 32'(ST_RESTORE));
    $display("ST_ACKED 0x%h", 32'(ST_ACKED));
    $display("ST_ISOLATED 0x%h", 32'(ST_ISOLATED));
    $display("ST_FAILED 0x%h", 32'(ST_FAILED));
    $display("CAUSE_ECC 0x%h", 32'(CAUSE_ECC));
    $display("CAUSE_QUEUE_PARITY 0x%h", 32'(CAUSE_QUEUE_PARITY));
    $display("CAUSE_STATE_PARITY 0x%h", 32'(CAUSE_STATE_PARITY));
    $display("CAUSE_REPLAY 0x%h", 32'(CAUSE_REPLAY));
    $display("STATUS_CAUSE_HI_LSB 0x%h", 32'(LSC_STATUS_CAUSE_HI_LSB));
    $display("STATUS_CAUSE_HI_W 0x%h", 32'(CAUSE_HI_W));
    $display("CAUSE_HI_RESET_SYNC 0x%h", 32'(CAUSE_RESET_SYNC - CAUSE_W));
    $display("CAUSE_HI_QUEUE_CONTROL 0x%h", 32'(CAUSE_QUEUE_CONTROL - CAUSE_W));
    $display("CAUSE_HI_REQUEST_PARITY 0x%h", 32'(CAUSE_REQUEST_PARITY - CAUSE_W));
    $display("CAUSE_HI_PORT_PARITY 0x%h", 32'(CAUSE_PORT_PARITY - CAUSE_W));
    $display("CAUSE_HI_READ_PARITY 0x%h", 32'(CAUSE_READ_PARITY - CAUSE_W));
    $display("CAUSE_HI_CONFIG_PARITY 0x%h", 32'(CAUSE_CONFIG_PARITY - CAUSE_W));
    $display("CAUSE_HI_RESTORE_PARITY 0x%h", 32'(CAUSE_RESTORE_PARITY - CAUSE_W));
    $display("CAUSE_HI_CONTROL_PARITY 0x%h", 32'(CAUSE_CONTROL_PARITY - CAUSE_W));
    $display("SYNDROME_GROUPS 0x%h", 32'(MAX_GROUPS));
    $display("SYNDROME_VALID_BIT 0x%h", 32'(LSC_SYNDROME_VALID_BIT));
    $display("BUS_ERROR_WRITE_BIT 0x%h", 32'(LSC_BUS_ERROR_WRITE_BIT));
    $display("SELFTEST_START_BIT 0x%h", 32'(LSC_SELFTEST_START_BIT));
    $display("SELFTEST_BUSY_BIT 0x%h", 32'(LSC_SELFTEST_BUSY_BIT));
    $display("SELFTEST_DONE_BIT 0x%h", 32'(LSC_SELFTEST_DONE_BIT));
    $display("SELFTEST_PASS_BIT 0x%h", 32'(LSC_SELFTEST_PASS_BIT));
    $display("EV_MISMATCH 0x%h", 32'(EV_MISMATCH));
    $display("EV_FATAL 0x%h", 32'(EV_FATAL));
    $display("EV_ISOLATED 0x%h", 32'(EV_ISOLATED));
    $display("EV_BUS_ERROR 0x%h", 32'(EV_BUS_ERROR));
    $display("EV_ECC_CORRECTED 0x%h", 32'(EV_ECC_CORRECTED));
    $display("EV_SELFTEST_DONE 0x%h", 32'(EV_SELFTEST_DONE));
    $display("EV_SYNC_ERROR 0x%h", 32'(EV_SYNC_ERROR));
    $display("NUM_EVENTS 0x%h", 32'(NUM_EVENTS));
    $display("RST_BOOT_PC 0x%h", 32'(LSC_RST_BOOT_PC));
    $finish;
  end

endmodule
