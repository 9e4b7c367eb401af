// pattern generator and signature register
localparam integer LB_PRPG_W = 32;
localparam [31:0] LB_PRPG_POLY = 32'h0040_0007;
localparam [31:0] LB_MISR32_POLY = 32'h0040_0007;
localparam [63:0] LB_MISR64_POLY = 64'hB000_0000_0000_0001;
localparam integer LB_MAX_CHAINS = 64;

// configuration fields
localparam integer LB_SHIFT_DIV_W = 5;
localparam integer LB_SE_SETTLE_W = 4;
localparam integer LB_CAPTURE_W = 3;
localparam integer LB_PERIOD_W = 32;
localparam integer LB_TIMEOUT_W = 24;
localparam integer LB_COUNT_W = 16;

// configuration limits
localparam integer LB_SHIFT_DIV_MIN = 2;
localparam integer LB_SHIFT_DIV_MAX = 16;
localparam integer LB_SE_SETTLE_MIN = 1;
localparam integer LB_CAPTURE_MIN = 1;
localparam integer LB_CAPTURE_MAX = 4;

// session states
localparam integer LB_STATE_W = 3;
localparam [2:0] LB_ST_IDLE = 3'd0;
localparam [2:0] LB_ST_REQUEST = 3'd1;
localparam [2:0] LB_ST_SETUP = 3'd2;
localparam [2:0] LB_ST_TEST = 3'd3;
localparam [2:0] LB_ST_COMPARE = 3'd4;
localparam [2:0] LB_ST_RESET = 3'd5;
localparam [2:0] LB_ST_RELEASE = 3'd6;

// outcomes
localparam integer LB_OUTCOME_W = 3;
localparam [2:0] LB_OUT_NONE = 3'd0;
localparam [2:0] LB_OUT_PASS = 3'd1;
localparam [2:0] LB_OUT_FAIL = 3'd2;
localparam [2:0] LB_OUT_TIMEOUT = 3'd3;
localparam [2:0] LB_OUT_ABORTED = 3'd4;

// internal faults, one bit each
localparam integer LB_INT_W = 4;
localparam integer LB_INT_CFG_PARITY = 0;
localparam integer LB_INT_STATE_PARITY = 1;
localparam integer LB_INT_ACK_SYNC = 2;
localparam integer LB_INT_RESET_SYNC = 3;

// events
localparam integer LB_EV_W = 4;
localparam integer LB_EV_DONE = 0;
localparam integer LB_EV_FAIL = 1;
localparam integer LB_EV_TIMEOUT = 2;
localparam integer LB_EV_ERROR = 3;

// hand-back of the CUT
localparam integer LB_HB_COUNT_W = 5;
localparam [4:0] LB_CUT_RESET_CYCLES = 5'd16;
localparam [4:0] LB_BOOT_SETTLE = 5'd15;
localparam integer LB_HB_W = 2;
localparam [1:0] LB_HB_OFF = 2'd0;
localparam [1:0] LB_HB_SETTLE = 2'd1;
localparam [1:0] LB_HB_HOLD = 2'd2;
localparam [1:0] LB_HB_UNCLAMP = 2'd3;

// sequencer phases
localparam integer LB_SEQ_W = 3;
localparam [2:0] LB_SEQ_IDLE = 3'd0;
localparam [2:0] LB_SEQ_SETUP = 3'd1;
localparam [2:0] LB_SEQ_SHIFT = 3'd2;
localparam [2:0] LB_SEQ_SETTLE_CAPTURE = 3'd3;
localparam [2:0] LB_SEQ_CAPTURE = 3'd4;
localparam [2:0] LB_SEQ_SETTLE_SHIFT = 3'd5;
localparam [2:0] LB_SEQ_DONE = 3'd6;
