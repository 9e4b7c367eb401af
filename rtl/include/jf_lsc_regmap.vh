// register offsets, 12-bit byte address
localparam [11:0] LSC_REG_ID = 12'h000;
localparam [11:0] LSC_REG_PARAMS = 12'h004;
localparam [11:0] LSC_REG_CTRL = 12'h008;
localparam [11:0] LSC_REG_STATUS = 12'h00C;
localparam [11:0] LSC_REG_BOOT_PC = 12'h010;
localparam [11:0] LSC_REG_DEV0_BASE = 12'h014;
localparam [11:0] LSC_REG_DEV0_MASK = 12'h018;
localparam [11:0] LSC_REG_DEV1_BASE = 12'h01C;
localparam [11:0] LSC_REG_DEV1_MASK = 12'h020;
localparam [11:0] LSC_REG_SYNDROME = 12'h024;
localparam [11:0] LSC_REG_MISMATCH_CYCLE_LO = 12'h028;
localparam [11:0] LSC_REG_MISMATCH_CYCLE_HI = 12'h02C;
localparam [11:0] LSC_REG_MISMATCH_COUNT = 12'h030;
localparam [11:0] LSC_REG_ECC_CORRECTED = 12'h034;
localparam [11:0] LSC_REG_BUS_ERROR = 12'h038;
localparam [11:0] LSC_REG_SELFTEST = 12'h03C;
localparam [11:0] LSC_REG_IRQ_ENABLE = 12'h040;
localparam [11:0] LSC_REG_IRQ_STATUS = 12'h044;
localparam [11:0] LSC_REG_CYCLE_LO = 12'h048;
localparam [11:0] LSC_REG_CYCLE_HI = 12'h04C;

// constants
localparam [31:0] LSC_ID_VALUE = 32'h4A46_4C53;

// PARAMS
localparam integer LSC_PARAMS_LAG_LSB = 0;
localparam integer LSC_PARAMS_MAX_READS_LSB = 4;
localparam integer LSC_PARAMS_STORE_DEPTH_LSB = 8;
localparam integer LSC_PARAMS_RETIRE_DIST_LSB = 13;
localparam integer LSC_PARAMS_STATE_WORDS_LSB = 16;

// CTRL
localparam integer LSC_CTRL_RUN_BIT = 0;
localparam integer LSC_CTRL_SCRUB_EN_BIT = 1;

// STATUS
localparam integer LSC_STATUS_STATE_LSB = 0;
localparam integer LSC_STATUS_CAUSE_LSB = 8;
localparam integer LSC_STATUS_REPLAY_BIT = 16;
localparam integer LSC_STATUS_HOLD_BIT = 17;
localparam integer LSC_STATUS_CAUSE_HI_LSB = 24;

// SYNDROME
localparam integer LSC_SYNDROME_VALID_BIT = 31;

// BUS_ERROR
localparam integer LSC_BUS_ERROR_WRITE_BIT = 0;

// SELFTEST
localparam integer LSC_SELFTEST_START_BIT = 0;
localparam integer LSC_SELFTEST_BUSY_BIT = 1;
localparam integer LSC_SELFTEST_DONE_BIT = 2;
localparam integer LSC_SELFTEST_PASS_BIT = 3;

// reset values
localparam [31:0] LSC_RST_BOOT_PC = 32'h0000_0000;
