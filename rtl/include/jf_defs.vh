// severities
localparam [1:0] SEV_IGNORE = 2'd0;
localparam [1:0] SEV_INTERRUPT = 2'd1;
localparam [1:0] SEV_RECOVERABLE = 2'd2;
localparam [1:0] SEV_FATAL = 2'd3;

// widths
localparam integer SEV_W = 2;
localparam integer PAIR_W = 3;
localparam integer PROFILE_W = 2;
localparam integer NUM_PROFILES = 4;
localparam integer FILTER_W = 4;
localparam integer BUCKET_W = 4;
localparam integer TIMER_W = 24;
localparam integer TS_W = 64;
localparam integer INDEX_W = 10;
localparam integer CODE_W = 3;
localparam integer ATTEMPT_W = 3;
localparam integer OVF_W = 32;

// policy word fields
localparam integer POL_SEV_LSB = 0;
localparam integer POL_PAIR_LSB = 4;
localparam integer POL_PROFILE_LSB = 8;
localparam integer POL_FILTER_LSB = 12;
localparam integer POL_MODE_BIT = 16;
localparam integer POL_W = SEV_W + PAIR_W + PROFILE_W + FILTER_W + 1;

// packed policy as stored per fault: {mode, filter, profile, pair, sev}
localparam integer PK_SEV_LSB = 0;
localparam integer PK_PAIR_LSB = PK_SEV_LSB + SEV_W;
localparam integer PK_PROFILE_LSB = PK_PAIR_LSB + PAIR_W;
localparam integer PK_FILTER_LSB = PK_PROFILE_LSB + PROFILE_W;
localparam integer PK_MODE_BIT = PK_FILTER_LSB + FILTER_W;

// occurrence code {escalated, severity}, zero means no occurrence
localparam integer CODE_ESC_BIT = 2;

// internal fault sources, logged at NUM_FAULTS + index
localparam integer INT_MISMATCH = 0;
localparam integer INT_CFG_PARITY = 1;
localparam integer INT_INPUT_PARITY = 2;
localparam integer INT_POLICY_PARITY = 3;
localparam integer INT_PAIR_PARITY = 4;
localparam integer INT_LOG_PARITY = 5;
localparam integer INT_VOTE = 6;
localparam integer INT_FAULT_SYNC = 7;
localparam integer INT_ACK_SYNC = 8;
localparam integer INT_RST_SYNC = 9;
localparam integer NUM_INT = 10;
localparam integer NUM_INT_SLOTS = 16;

// event bits
localparam integer EV_INTERRUPT = 0;
localparam integer EV_RB_DONE = 1;
localparam integer EV_PAIR_ISOLATED = 2;
localparam integer EV_LOG_NOT_EMPTY = 3;
localparam integer EV_LOG_OVERFLOW = 4;
localparam integer EV_LOCK_VIOLATION = 5;
localparam integer EV_RST_DONE = 6;
localparam integer EV_RST_TIMEOUT = 7;
localparam integer EV_INTERNAL = 8;
localparam integer NUM_EVENTS = 9;

// write-1-to-clear data shared by EVENTS and INTFAULT
localparam integer CLEAR_W = NUM_INT > NUM_EVENTS ? NUM_INT : NUM_EVENTS;

// pair sequencer states
localparam integer PAIR_STATE_W = 3;
localparam [2:0] PAIR_ACTIVE = 3'd0;
localparam [2:0] PAIR_RB_WAIT = 3'd1;
localparam [2:0] PAIR_RB_REQ = 3'd2;
localparam [2:0] PAIR_RB_DROP = 3'd3;
localparam [2:0] PAIR_OBSERVE = 3'd4;
localparam [2:0] PAIR_ISOLATED = 3'd5;
localparam [2:0] PAIR_FAILED = 3'd6;

// global rollback state
localparam integer GLOBAL_STATE_W = 3;
localparam [2:0] GLOBAL_NORMAL = 3'd0;
localparam [2:0] GLOBAL_ROLLBACK = 3'd1;
localparam [2:0] GLOBAL_DEGRADED = 3'd2;
localparam [2:0] GLOBAL_DEGRADED_ROLLBACK = 3'd3;
localparam [2:0] GLOBAL_SAFE_FAILURE = 3'd4;

// reset handshake states
localparam integer RST_STATE_W = 3;
localparam [2:0] RST_IDLE = 3'd0;
localparam [2:0] RST_WAIT_LOW = 3'd1;
localparam [2:0] RST_REQ = 3'd2;
localparam [2:0] RST_DROP = 3'd3;
localparam [2:0] RST_DONE = 3'd4;
