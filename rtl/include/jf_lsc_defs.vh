// core interface widths
localparam integer WORD_W = 32;
localparam integer STRB_W = 4;
localparam integer IDX_W = 6;

// safe-state words, extended Hamming code
localparam integer ECC_W = 7;
localparam integer CODE_W = WORD_W + ECC_W;

// compare vector, one core's outputs of one cycle
localparam integer CMP_REQ_VALID = 0;
localparam integer CMP_REQ_WRITE = 1;
localparam integer CMP_REQ_ADDR_LSB = 2;
localparam integer CMP_REQ_WDATA_LSB = 34;
localparam integer CMP_REQ_STRB_LSB = 66;
localparam integer CMP_RET_VALID = 70;
localparam integer CMP_RET_PC_LSB = 71;
localparam integer CMP_RET_WR_EN = 103;
localparam integer CMP_RET_IDX_LSB = 104;
localparam integer CMP_RET_DATA_LSB = 110;
localparam integer CMP_RET_BUS = 142;
localparam integer CMP_MISC_LSB = 143;
localparam integer GROUP_W = 32;

// input vector, what M receives in one cycle
localparam integer INV_READY = 0;
localparam integer INV_RSP_VALID = 1;
localparam integer INV_RSP_DATA_LSB = 2;
localparam integer INV_RSP_ERROR = 34;
localparam integer INV_RUN = 35;
localparam integer INV_OTHER_LSB = 36;

// recovery states
localparam integer STATE_W = 3;
localparam [2:0] ST_STOPPED = 3'd0;
localparam [2:0] ST_RUN = 3'd1;
localparam [2:0] ST_FROZEN = 3'd2;
localparam [2:0] ST_DRAIN = 3'd3;
localparam [2:0] ST_RESTORE = 3'd4;
localparam [2:0] ST_ACKED = 3'd5;
localparam [2:0] ST_ISOLATED = 3'd6;
localparam [2:0] ST_FAILED = 3'd7;

// fatal causes, one bit each, the first CAUSE_W in STATUS.CAUSE and the
// rest in STATUS.CAUSE_HI
localparam integer CAUSE_W = 4;
localparam integer CAUSE_HI_W = 8;
localparam integer FATAL_W = CAUSE_W + CAUSE_HI_W;
localparam integer CAUSE_ECC = 0;
localparam integer CAUSE_QUEUE_PARITY = 1;
localparam integer CAUSE_STATE_PARITY = 2;
localparam integer CAUSE_REPLAY = 3;
localparam integer CAUSE_RESET_SYNC = 4;
localparam integer CAUSE_QUEUE_CONTROL = 5;
localparam integer CAUSE_REQUEST_PARITY = 6;
localparam integer CAUSE_PORT_PARITY = 7;
localparam integer CAUSE_READ_PARITY = 8;
localparam integer CAUSE_CONFIG_PARITY = 9;
localparam integer CAUSE_RESTORE_PARITY = 10;
localparam integer CAUSE_CONTROL_PARITY = 11;

// interrupt events
localparam integer EV_MISMATCH = 0;
localparam integer EV_FATAL = 1;
localparam integer EV_ISOLATED = 2;
localparam integer EV_BUS_ERROR = 3;
localparam integer EV_ECC_CORRECTED = 4;
localparam integer EV_SELFTEST_DONE = 5;
localparam integer EV_SYNC_ERROR = 6;
localparam integer NUM_EVENTS = 7;

// comparator self-test
localparam integer SELFTEST_PATTERNS = 33;
localparam integer SELFTEST_CYCLES = 35;
