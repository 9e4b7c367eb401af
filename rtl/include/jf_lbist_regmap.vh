// register offsets, 12-bit byte address
localparam [11:0] LB_REG_ID = 12'h000;
localparam [11:0] LB_REG_PARAMS = 12'h004;
localparam [11:0] LB_REG_CTRL = 12'h008;
localparam [11:0] LB_REG_SHIFT_CFG = 12'h00C;
localparam [11:0] LB_REG_CHAIN_LEN = 12'h010;
localparam [11:0] LB_REG_PATTERNS = 12'h014;
localparam [11:0] LB_REG_SEED = 12'h018;
localparam [11:0] LB_REG_SIGNATURE_LO = 12'h01C;
localparam [11:0] LB_REG_SIGNATURE_HI = 12'h020;
localparam [11:0] LB_REG_CHAIN_MASK_LO = 12'h024;
localparam [11:0] LB_REG_CHAIN_MASK_HI = 12'h028;
localparam [11:0] LB_REG_PERIOD = 12'h02C;
localparam [11:0] LB_REG_QUIESCE_TIMEOUT = 12'h030;
localparam [11:0] LB_REG_STATUS = 12'h034;
localparam [11:0] LB_REG_MISR_LO = 12'h038;
localparam [11:0] LB_REG_MISR_HI = 12'h03C;
localparam [11:0] LB_REG_PATTERN_DONE = 12'h040;
localparam [11:0] LB_REG_RUN_COUNT = 12'h044;
localparam [11:0] LB_REG_FAIL_COUNT = 12'h048;
localparam [11:0] LB_REG_MISSED_COUNT = 12'h04C;
localparam [11:0] LB_REG_EVENT = 12'h050;
localparam [11:0] LB_REG_IRQ_ENABLE = 12'h054;
localparam [11:0] LB_REG_INTFAULT = 12'h058;

// constants
localparam [31:0] LB_ID_VALUE = 32'h4A46_4C42;

// PARAMS
localparam integer LB_PARAMS_NUM_CHAINS_LSB = 0;
localparam integer LB_PARAMS_CHAIN_LEN_W_LSB = 8;
localparam integer LB_PARAMS_PATTERN_W_LSB = 16;

// CTRL
localparam integer LB_CTRL_START_BIT = 0;
localparam integer LB_CTRL_ABORT_BIT = 1;
localparam integer LB_CTRL_PERIODIC_BIT = 2;
localparam integer LB_CTRL_LOCK_BIT = 3;

// SHIFT_CFG
localparam integer LB_SHIFT_CFG_DIV_LSB = 0;
localparam integer LB_SHIFT_CFG_SETTLE_LSB = 8;
localparam integer LB_SHIFT_CFG_CAPTURE_LSB = 16;

// STATUS
localparam integer LB_STATUS_STATE_LSB = 0;
localparam integer LB_STATUS_BUSY_BIT = 4;
localparam integer LB_STATUS_OUTCOME_LSB = 8;
localparam integer LB_STATUS_LOCKED_BIT = 12;

// reset values
localparam [4:0] LB_RST_SHIFT_DIV = 5'd2;
localparam [3:0] LB_RST_SE_SETTLE = 4'd1;
localparam [2:0] LB_RST_CAPTURE = 3'd2;
localparam [31:0] LB_RST_SEED = 32'h0000_0001;
localparam [23:0] LB_RST_QUIESCE_TIMEOUT = 24'd1024;
localparam integer LB_RST_CHAIN_LEN = 1;
localparam integer LB_RST_PATTERNS = 1;
