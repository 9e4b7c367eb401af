module lbist_regmap_dump;

  `include "jf_lbist_defs.vh"
  `include "jf_lbist_regmap.vh"

  localparam [31:0] SHIFT_CFG_RESET = (32'(LB_RST_SHIFT_DIV) << LB_SHIFT_CFG_DIV_LSB) |
      (32'(LB_RST_SE_SETTLE) << LB_SHIFT_CFG_SETTLE_LSB) |
      (32'(LB_RST_CAPTURE) << LB_SHIFT_CFG_CAPTURE_LSB);

  initial begin
    $display("REG_ID 0x%h", 32'(LB_REG_ID));
    $display("REG_PARAMS 0x%h", 32'(LB_REG_PARAMS));
    $display("REG_CTRL 0x%h", 32'(LB_REG_CTRL));
    $display("REG_SHIFT_CFG 0x%h", 32'(LB_REG_SHIFT_CFG));
    $display("REG_CHAIN_LEN 0x%h", 32'(LB_REG_CHAIN_LEN));
    $display("REG_PATTERNS 0x%h", 32'(LB_REG_PATTERNS));
    $display("REG_SEED 0x%h", 32'(LB_REG_SEED));
    $display("REG_SIGNATURE_LO 0x%h", 32'(LB_REG_SIGNATURE_LO));
    $display("REG_SIGNATURE_HI 0x%h", 32'(LB_REG_SIGNATURE_HI));
    $display("REG_CHAIN_MASK_LO 0x%h", 32'(LB_REG_CHAIN_MASK_LO));
    $display("REG_CHAIN_MASK_HI 0x%h", 32'(LB_REG_CHAIN_MASK_HI));
    $display("REG_PERIOD 0x%h", 32'(LB_REG_PERIOD));
    $display("REG_QUIESCE_TIMEOUT 0x%h", 32'(LB_REG_QUIESCE_TIMEOUT));
    $display("REG_STATUS 0x%h", 32'(LB_REG_STATUS));
    $display("REG_MISR_LO 0x%h", 32'(LB_REG_MISR_LO));
    $display("REG_MISR_HI 0x%h", 32'(LB_REG_MISR_HI));
    $display("REG_PATTERN_DONE 0x%h", 32'(LB_REG_PATTERN_DONE));
    $display("REG_RUN_COUNT 0x%h", 32'(LB_REG_RUN_COUNT));
    $display("REG_FAIL_COUNT 0x%h", 32'(LB_REG_FAIL_COUNT));
    $display("REG_MISSED_COUNT 0x%h", 32'(LB_REG_MISSED_COUNT));
    $display("REG_EVENT 0x%h", 32'(LB_REG_EVENT));
    $display("REG_IRQ_ENABLE 0x%h", 32'(LB_REG_IRQ_ENABLE));
    $display("REG_INTFAULT 0x%h", 32'(LB_REG_INTFAULT));
    $display("ID_VALUE 0x%h", 32'(LB_ID_VALUE));
    $display("PARAMS_NUM_CHAINS_LSB 0x%h", 32'(LB_PARAMS_NUM_CHAINS_LSB));
    $display("PARAMS_CHAIN_LEN_W_LSB 0x%h", 32'(LB_PARAMS_CHAIN_LEN_W_LSB));
    $display("PARAMS_PATTERN_W_LSB 0x%h", 32'(LB_PARAMS_PATTERN_W_LSB));
    $display("PARAMS_NUM_CHAINS_W 0x%h",
             32'(LB_PARAMS_CHAIN_LEN_W_LSB - LB_PARAMS_NUM_CHAINS_LSB));
    $display("PARAMS_CHAIN_LEN_W_W 0x%h",
             32'(LB_PARAMS_PATTERN_W_LSB - LB_PARAMS_CHAIN_LEN_W_LSB));
    $display("CTRL_START_BIT 0x%h", 32'(LB_CTRL_START_BIT));
    $display("CTRL_ABORT_BIT 0x%h", 32'(LB_CTRL_ABORT_BIT));
    $display("CTRL_PERIODIC_BIT 0x%h", 32'(LB_CTRL_PERIODIC_BIT));
    $display("CTRL_LOCK_BIT 0x%h", 32'(LB_CTRL_LOCK_BIT));
    $display("SHIFT_CFG_DIV_LSB 0x%h", 32'(LB_SHIFT_CFG_DIV_LSB));
    $display("SHIFT_CFG_DIV_W 0x%h", 32'(LB_SHIFT_DIV_W));
    $display("SHIFT_CFG_SETTLE_LSB 0x%h", 32'(LB_SHIFT_CFG_SETTLE_LSB));
    $display("SHIFT_CFG_SETTLE_W 0x%h", 32'(LB_SE_SETTLE_W));
    $display("SHIFT_CFG_CAPTURE_LSB 0x%h", 32'(LB_SHIFT_CFG_CAPTURE_LSB));
    $display("SHIFT_CFG_CAPTURE_W 0x%h", 32'(LB_CAPTURE_W));
    $display("SHIFT_DIV_MIN 0x%h", 32'(LB_SHIFT_DIV_MIN));
    $display("SHIFT_DIV_MAX 0x%h", 32'(LB_SHIFT_DIV_MAX));
    $display("SE_SETTLE_MIN 0x%h", 32'(LB_SE_SETTLE_MIN));
    $display("CAPTURE_MIN 0x%h", 32'(LB_CAPTURE_MIN));
    $display("CAPTURE_MAX 0x%h", 32'(LB_CAPTURE_MAX));
    $display("QUIESCE_TIMEOUT_W 0x%h", 32'(LB_TIMEOUT_W));
    $display("STATUS_STATE_LSB 0x%h", 32'(LB_STATUS_STATE_LSB));
    $display("STATUS_STATE_W 0x%h", 32'(LB_STATE_W));
    $display("STATUS_BUSY_BIT 0x%h", 32'(LB_STATUS_BUSY_BIT));
    $display("STATUS_OUTCOME_LSB 0x%h", 32'(LB_STATUS_OUTCOME_LSB));
    $display("STATUS_OUTCOME_W 0x%h", 32'(LB_OUTCOME_W));
    $display("STATUS_LOCKED_BIT 0x%h", 32'(LB_STATUS_LOCKED_BIT));
    $display("ST_IDLE 0x%h", 32'(LB_ST_IDLE));
    $display("ST_REQUEST 0x%h", 32'(LB_ST_REQUEST));
    $display("ST_SETUP 0x%h", 32'(LB_ST_SETUP));
    $display("ST_TEST 0x%h", 32'(LB_ST_TEST));
    $display("ST_COMPARE 0x%h", 32'(LB_ST_COMPARE));
    $display("ST_RESET 0x%h", 32'(LB_ST_RESET));
    $display("ST_RELEASE 0x%h", 32'(LB_ST_RELEASE));
    $display("OUT_NONE 0x%h", 32'(LB_OUT_NONE));
    $display("OUT_PASS 0x%h", 32'(LB_OUT_PASS));
    $display("OUT_FAIL 0x%h", 32'(LB_OUT_FAIL));
    $display("OUT_TIMEOUT 0x%h", 32'(LB_OUT_TIMEOUT));
    $display("OUT_ABORTED 0x%h", 32'(LB_OUT_ABORTED));
    $display("COUNT_W 0x%h", 32'(LB_COUNT_W));
    $display("EV_DONE 0x%h", 32'(LB_EV_DONE));
    $display("EV_FAIL 0x%h", 32'(LB_EV_FAIL));
    $display("EV_TIMEOUT 0x%h", 32'(LB_EV_TIMEOUT));
    $display("EV_ERROR 0x%h", 32'(LB_EV_ERROR));
    $display("EV_W 0x%h", 32'(LB_EV_W));
    $display("INT_CFG_PARITY 0x%h", 32'(LB_INT_CFG_PARITY));
    $display("INT_STATE_PARITY 0x%h", 32'(LB_INT_STATE_PARITY));
    $display("INT_ACK_SYNC 0x%h", 32'(LB_INT_ACK_SYNC));
    $display("INT_RESET_SYNC 0x%h", 32'(LB_INT_RESET_SYNC));
    $display("INT_W 0x%h", 32'(LB_INT_W));
    $display("RST_SHIFT_CFG 0x%h", SHIFT_CFG_RESET);
    $display("RST_CHAIN_LEN 0x%h", 32'(LB_RST_CHAIN_LEN));
    $display("RST_PATTERNS 0x%h", 32'(LB_RST_PATTERNS));
    $display("RST_SEED 0x%h", 32'(LB_RST_SEED));
    $display("RST_QUIESCE_TIMEOUT 0x%h", 32'(LB_RST_QUIESCE_TIMEOUT));
    $finish;
  end

endmodule
