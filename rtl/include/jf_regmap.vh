// register offsets, 12-bit byte address
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_PARAMS = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_ALARM_TIMEOUT = 12'h00C;
localparam [11:0] REG_ALARM_ACK = 12'h010;
localparam [11:0] REG_ERR_CFG = 12'h014;
localparam [11:0] REG_ERR_PERIOD = 12'h018;
localparam [11:0] REG_ERR_MIN = 12'h01C;
localparam [11:0] REG_ERR_RELEASE = 12'h020;
localparam [11:0] REG_RST_TIMEOUT = 12'h024;
localparam [11:0] REG_RB_CFG = 12'h028;
localparam [11:0] REG_RB_WINDOW = 12'h02C;
localparam [11:0] REG_RB_TIMEOUT = 12'h030;
localparam [11:0] REG_TEST = 12'h034;
localparam [11:0] REG_LOCK = 12'h038;
localparam [11:0] REG_KEY = 12'h03C;
localparam [11:0] REG_ESC_PROF0 = 12'h040;
localparam [11:0] REG_EVENTS = 12'h050;
localparam [11:0] REG_EVENT_EN = 12'h054;
localparam [11:0] REG_INTFAULT = 12'h058;
localparam [11:0] REG_STATE = 12'h05C;
localparam [11:0] REG_PAIR_STATE = 12'h060;
localparam [11:0] REG_PAIR_ATTEMPT = 12'h064;
localparam [11:0] REG_LOG_STATUS = 12'h068;
localparam [11:0] REG_LOG_OVERFLOW = 12'h06C;
localparam [11:0] REG_LOG_HEAD = 12'h070;
localparam [11:0] REG_LOG_HEAD_TS_LO = 12'h074;
localparam [11:0] REG_LOG_HEAD_TS_HI = 12'h078;
localparam [11:0] REG_LOG_POP = 12'h07C;
localparam [11:0] REG_FF_INFO = 12'h080;
localparam [11:0] REG_FF_TS_LO = 12'h084;
localparam [11:0] REG_FF_TS_HI = 12'h088;
localparam [11:0] REG_STATUS0 = 12'h100;
localparam [11:0] REG_INJECT0 = 12'h140;
localparam [11:0] REG_LEVEL0 = 12'h180;
localparam [11:0] REG_POLICY0 = 12'h800;

// constants
localparam [31:0] ID_VALUE = 32'h4A46_4355;
localparam [31:0] KEY_FIRST = 32'h4B45_5931;
localparam [31:0] KEY_SECOND = 32'h4B45_5932;

// CTRL
localparam integer CTRL_ALARM_EN_BIT = 0;
localparam integer CTRL_RST_REQ_EN_BIT = 1;

// TEST
localparam integer TEST_MISMATCH_BIT = 0;
localparam integer TEST_PARITY_BIT = 1;

// RB_CFG
localparam integer RB_LIMIT_LSB = 0;
localparam integer RB_SPARE_LSB = 4;

// ESC_PROF
localparam integer ESC_THRESHOLD_LSB = 0;
localparam integer ESC_LEAK_LSB = 8;

// STATE
localparam integer STATE_FATAL_BIT = 0;
localparam integer STATE_ASSERTED_BIT = 1;
localparam integer STATE_PIN_BIT = 2;
localparam integer STATE_RELEASE_BIT = 3;
localparam integer STATE_ACK_SEEN_BIT = 4;
localparam integer STATE_ARMED_BIT = 5;
localparam integer STATE_PENDING_BIT = 6;
localparam integer STATE_RST_LSB = 8;
localparam integer STATE_GLOBAL_LSB = 12;
localparam integer STATE_ISOLATE_LSB = 16;

// log entry and first-fault fields
localparam integer ENTRY_INDEX_LSB = 0;
localparam integer ENTRY_SEV_LSB = 16;
localparam integer ENTRY_ESC_BIT = 20;
localparam integer ENTRY_VALID_BIT = 31;

// reset values
localparam [31:0] RST_ALARM_TIMEOUT = 32'h0000_0400;
localparam [31:0] RST_ERR_PERIOD = 32'h0000_0010;
localparam [31:0] RST_ERR_MIN = 32'h0000_0000;
localparam [31:0] RST_RST_TIMEOUT = 32'h0000_0400;
localparam [31:0] RST_RB_CFG = 32'h0000_0003;
localparam [31:0] RST_RB_WINDOW = 32'h0000_0100;
localparam [31:0] RST_RB_TIMEOUT = 32'h0000_0400;
localparam integer MIN_RB_WINDOW = 32;
