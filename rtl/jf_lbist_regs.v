module jf_lbist_regs #(
    parameter integer NUM_CHAINS = 32,
    parameter integer CHAIN_LEN_W = 10,
    parameter integer PATTERN_W = 20,
    parameter integer MISR_W = 32
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    state_i,
    busy_i,
    outcome_i,
    fail_i,
    timeout_i,
    error_i,
    session_done_i,
    run_start_i,
    missed_i,
    int_fault_i,
    misr_i,
    pattern_done_i,
    start_cmd_o,
    abort_cmd_o,
    periodic_o,
    period_o,
    quiesce_timeout_o,
    shift_div_o,
    se_settle_o,
    capture_o,
    chain_len_o,
    patterns_o,
    seed_o,
    signature_o,
    chain_mask_o,
    cfg_parity_err_o,
    clear_fail_o,
    clear_timeout_o,
    clear_error_o,
    irq_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  `include "jf_lbist_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the map is one block of words from ID to INTFAULT
  localparam integer WORD_SEL_W = 5;
  localparam [9:0] LAST_WORD = LB_REG_INTFAULT[11:2];

  localparam [WORD_SEL_W-1:0] W_ID = LB_REG_ID[6:2];
  localparam [WORD_SEL_W-1:0] W_PARAMS = LB_REG_PARAMS[6:2];
  localparam [WORD_SEL_W-1:0] W_CTRL = LB_REG_CTRL[6:2];
  localparam [WORD_SEL_W-1:0] W_SHIFT_CFG = LB_REG_SHIFT_CFG[6:2];
  localparam [WORD_SEL_W-1:0] W_CHAIN_LEN = LB_REG_CHAIN_LEN[6:2];
  localparam [WORD_SEL_W-1:0] W_PATTERNS = LB_REG_PATTERNS[6:2];
  localparam [WORD_SEL_W-1:0] W_SEED = LB_REG_SEED[6:2];
  localparam [WORD_SEL_W-1:0] W_SIGNATURE_LO = LB_REG_SIGNATURE_LO[6:2];
  localparam [WORD_SEL_W-1:0] W_SIGNATURE_HI = LB_REG_SIGNATURE_HI[6:2];
  localparam [WORD_SEL_W-1:0] W_CHAIN_MASK_LO = LB_REG_CHAIN_MASK_LO[6:2];
  localparam [WORD_SEL_W-1:0] W_CHAIN_MASK_HI = LB_REG_CHAIN_MASK_HI[6:2];
  localparam [WORD_SEL_W-1:0] W_PERIOD = LB_REG_PERIOD[6:2];
  localparam [WORD_SEL_W-1:0] W_QUIESCE_TIMEOUT = LB_REG_QUIESCE_TIMEOUT[6:2];
  localparam [WORD_SEL_W-1:0] W_STATUS = LB_REG_STATUS[6:2];
  localparam [WORD_SEL_W-1:0] W_MISR_LO = LB_REG_MISR_LO[6:2];
  localparam [WORD_SEL_W-1:0] W_MISR_HI = LB_REG_MISR_HI[6:2];
  localparam [WORD_SEL_W-1:0] W_PATTERN_DONE = LB_REG_PATTERN_DONE[6:2];
  localparam [WORD_SEL_W-1:0] W_RUN_COUNT = LB_REG_RUN_COUNT[6:2];
  localparam [WORD_SEL_W-1:0] W_FAIL_COUNT = LB_REG_FAIL_COUNT[6:2];
  localparam [WORD_SEL_W-1:0] W_MISSED_COUNT = LB_REG_MISSED_COUNT[6:2];
  localparam [WORD_SEL_W-1:0] W_EVENT = LB_REG_EVENT[6:2];
  localparam [WORD_SEL_W-1:0] W_IRQ_ENABLE = LB_REG_IRQ_ENABLE[6:2];
  localparam [WORD_SEL_W-1:0] W_INTFAULT = LB_REG_INTFAULT[6:2];

  localparam HAS_HI = NUM_CHAINS == 64;
  localparam integer MASK_LO_W = HAS_HI ? 32 : NUM_CHAINS;

  localparam [31:0] PARAMS_VALUE = (NUM_CHAINS << LB_PARAMS_NUM_CHAINS_LSB) |
      (CHAIN_LEN_W << LB_PARAMS_CHAIN_LEN_W_LSB) | (PATTERN_W << LB_PARAMS_PATTERN_W_LSB);

  localparam [CHAIN_LEN_W-1:0] RST_CHAIN_LEN = LB_RST_CHAIN_LEN[CHAIN_LEN_W-1:0];
  localparam [PATTERN_W-1:0] RST_PATTERNS = LB_RST_PATTERNS[PATTERN_W-1:0];

  // one parity bit per configuration word and IRQ_ENABLE
  localparam integer PAR_W = 10;
  localparam integer P_CTRL = 0;
  localparam integer P_SHIFT_CFG = 1;
  localparam integer P_CHAIN_LEN = 2;
  localparam integer P_PATTERNS = 3;
  localparam integer P_SEED = 4;
  localparam integer P_SIGNATURE_LO = 5;
  localparam integer P_CHAIN_MASK_LO = 6;
  localparam integer P_PERIOD = 7;
  localparam integer P_QUIESCE_TIMEOUT = 8;
  localparam integer P_IRQ_ENABLE = 9;

  // transfer states
  localparam integer XFER_W = 2;
  localparam [XFER_W-1:0] XFER_IDLE = 2'd0;
  localparam [XFER_W-1:0] XFER_WRITE = 2'd1;
  localparam [XFER_W-1:0] XFER_READ_WAIT = 2'd2;
  localparam [XFER_W-1:0] XFER_READ_DATA = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire psel;
  // setup is taken from psel alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  // only the privilege bit of pprot is checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;
  input wire [LB_STATE_W-1:0] state_i;
  input wire busy_i;
  input wire [LB_OUTCOME_W-1:0] outcome_i;
  input wire fail_i;
  input wire timeout_i;
  input wire error_i;
  input wire session_done_i;
  input wire run_start_i;
  input wire missed_i;
  input wire [LB_INT_W-1:0] int_fault_i;
  input wire [MISR_W-1:0] misr_i;
  input wire [PATTERN_W-1:0] pattern_done_i;
  output wire start_cmd_o;
  output wire abort_cmd_o;
  output wire periodic_o;
  output wire [LB_PERIOD_W-1:0] period_o;
  output wire [LB_TIMEOUT_W-1:0] quiesce_timeout_o;
  output wire [LB_SHIFT_DIV_W-1:0] shift_div_o;
  output wire [LB_SE_SETTLE_W-1:0] se_settle_o;
  output wire [LB_CAPTURE_W-1:0] capture_o;
  output wire [CHAIN_LEN_W-1:0] chain_len_o;
  output wire [PATTERN_W-1:0] patterns_o;
  output wire [LB_PRPG_W-1:0] seed_o;
  output wire [MISR_W-1:0] signature_o;
  output wire [NUM_CHAINS-1:0] chain_mask_o;
  output wire cfg_parity_err_o;
  output wire clear_fail_o;
  output wire clear_timeout_o;
  output wire clear_error_o;
  output wire irq_o;

  // transfer
  reg  [        XFER_W-1:0] xfer_q;
  reg  [        XFER_W-1:0] xfer_d;
  reg                       pready_q;
  reg                       pslverr_q;
  reg  [              31:0] prdata_q;
  reg  [    WORD_SEL_W-1:0] rd_word_q;
  reg                       read_bad_q;
  reg  [              31:0] wr_data_q;
  reg  [    WORD_SEL_W-1:0] wr_word_q;
  reg                       wr_q;
  reg                       start_cmd_q;
  reg                       abort_cmd_q;
  reg                       wr_parity_q;
  reg                       cmd_parity_q;

  // configuration
  reg                       periodic_q;
  reg                       lock_q;
  reg  [LB_SHIFT_DIV_W-1:0] shift_div_q;
  reg  [LB_SE_SETTLE_W-1:0] se_settle_q;
  reg  [  LB_CAPTURE_W-1:0] capture_q;
  reg  [   CHAIN_LEN_W-1:0] chain_len_q;
  reg  [     PATTERN_W-1:0] patterns_q;
  reg  [     LB_PRPG_W-1:0] seed_q;
  reg  [              31:0] signature_lo_q;
  reg  [     MASK_LO_W-1:0] chain_mask_lo_q;
  reg  [   LB_PERIOD_W-1:0] period_q;
  reg  [  LB_TIMEOUT_W-1:0] quiesce_timeout_q;
  reg  [       LB_EV_W-1:0] irq_enable_q;
  reg  [         PAR_W-1:0] parity_q;
  reg                       parity_err_q;

  // status, counters and interrupt
  reg                       done_q;
  reg  [    LB_COUNT_W-1:0] run_count_q;
  reg  [    LB_COUNT_W-1:0] fail_count_q;
  reg  [    LB_COUNT_W-1:0] missed_count_q;
  reg  [      LB_INT_W-1:0] intfault_q;
  reg                       irq_q;

  wire                      start;
  wire                      start_write;
  wire                      start_read;
  wire [               9:0] word;
  wire [    WORD_SEL_W-1:0] word_sel;
  wire                      mapped;
  wire                      hi_absent;
  wire                      read_only;
  wire                      cfg_word;
  wire                      periodic_change;
  wire                      periodic_stop;
  wire                      cfg_closed;
  wire [LB_SHIFT_DIV_W-1:0] new_shift_div;
  wire [  LB_CAPTURE_W-1:0] new_capture;
  wire                      range_bad;
  wire                      write_bad;
  wire                      write_ok;
  wire                      start_cmd_d;
  wire                      abort_cmd_d;
  wire                      ctrl_parity_d;
  wire                      write_parity_bad;

  wire                      we_ctrl;
  wire                      we_shift_cfg;
  wire                      we_chain_len;
  wire                      we_patterns;
  wire                      we_seed;
  wire                      we_signature_lo;
  wire                      we_chain_mask_lo;
  // upper words exist at 64 chains only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      we_signature_hi;
  wire                      we_chain_mask_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      we_period;
  wire                      we_quiesce_timeout;
  wire                      we_irq_enable;
  wire [       LB_EV_W-1:0] event_clear;
  wire [      LB_INT_W-1:0] intfault_clear;

  wire [              31:0] signature_hi;
  wire [              31:0] chain_mask_hi;
  wire [              31:0] misr_hi;
  wire                      hi_parity_bad;
  wire [         PAR_W-1:0] parity_now;
  wire [       LB_EV_W-1:0] events;
  wire                      fail_done;
  reg  [              31:0] read_value;

  assign start = (xfer_q == XFER_IDLE) & psel;
  assign start_write = start & pwrite;
  assign start_read = start & ~pwrite;

  // address decode
  assign word = paddr[11:2];
  assign word_sel = paddr[6:2];
  assign mapped = (paddr[1:0] == 2'b00) & (word <= LAST_WORD);
  assign hi_absent = ~HAS_HI & ((word_sel == W_SIGNATURE_HI) | (word_sel == W_CHAIN_MASK_HI));
  assign read_only = (word_sel == W_ID) | (word_sel == W_PARAMS) | (word_sel == W_STATUS) |
      (word_sel == W_MISR_LO) | (word_sel == W_MISR_HI) | (word_sel == W_PATTERN_DONE) |
      (word_sel == W_RUN_COUNT) | (word_sel == W_FAIL_COUNT) | (word_sel == W_MISSED_COUNT);

  // A CTRL write that changes PERIODIC is a configuration write, while START,
  // ABORT and LOCK stay open in every state and after the lock.
  assign periodic_change = (word_sel == W_CTRL) & (pwdata[LB_CTRL_PERIODIC_BIT] != periodic_q);
  assign cfg_word = (word_sel == W_SHIFT_CFG) | (word_sel == W_CHAIN_LEN) |
      (word_sel == W_PATTERNS) | (word_sel == W_SEED) | (word_sel == W_SIGNATURE_LO) |
      (word_sel == W_SIGNATURE_HI) | (word_sel == W_CHAIN_MASK_LO) |
      (word_sel == W_CHAIN_MASK_HI) | (word_sel == W_PERIOD) | (word_sel == W_QUIESCE_TIMEOUT) |
      periodic_change;

  // Clearing PERIODIC or writing a zero PERIOD is let through while busy, so
  // that periodic sessions can always be stopped. No session reads either.
  assign periodic_stop = ((word_sel == W_CTRL) & periodic_q & ~pwdata[LB_CTRL_PERIODIC_BIT]) |
      ((word_sel == W_PERIOD) & (pwdata == 32'd0));

  // busy_i also covers a start accepted in this cycle, so a write let through
  // lands at the latest on the edge the session starts
  assign cfg_closed = (busy_i & ~periodic_stop) | lock_q;

  // range checks on the field only
  assign new_shift_div = pwdata[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W];
  assign new_capture = pwdata[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W];
  assign range_bad = ((word_sel == W_SHIFT_CFG) & ((new_shift_div < LB_SHIFT_DIV_MIN[LB_SHIFT_DIV_W-1:0]) |
      (new_shift_div > LB_SHIFT_DIV_MAX[LB_SHIFT_DIV_W-1:0]) |
      (pwdata[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W] < LB_SE_SETTLE_MIN[LB_SE_SETTLE_W-1:0]) |
      (new_capture < LB_CAPTURE_MIN[LB_CAPTURE_W-1:0]) |
      (new_capture > LB_CAPTURE_MAX[LB_CAPTURE_W-1:0]))) |
      ((word_sel == W_CHAIN_LEN) & (pwdata[CHAIN_LEN_W-1:0] == {CHAIN_LEN_W{1'b0}})) |
      ((word_sel == W_PATTERNS) & (pwdata[PATTERN_W-1:0] == {PATTERN_W{1'b0}})) |
      ((word_sel == W_SEED) & (pwdata == 32'd0));

  assign write_bad = ~mapped | hi_absent | read_only | (pstrb != 4'hF) | ~pprot[0] |
      (cfg_word & cfg_closed) | range_bad;
  assign write_ok = start_write & ~write_bad;

  // transfer state
  always @(*) begin
    case (xfer_q)
      XFER_IDLE:      xfer_d = start ? (pwrite ? XFER_WRITE : XFER_READ_WAIT) : XFER_IDLE;
      XFER_WRITE:     xfer_d = XFER_IDLE;
      XFER_READ_WAIT: xfer_d = XFER_READ_DATA;
      XFER_READ_DATA: xfer_d = XFER_IDLE;
      default:        xfer_d = XFER_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_q       <= XFER_IDLE;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= 32'd0;
      rd_word_q    <= {WORD_SEL_W{1'b0}};
      read_bad_q   <= 1'b0;
      wr_data_q    <= 32'd0;
      wr_word_q    <= {WORD_SEL_W{1'b0}};
      wr_q         <= 1'b0;
      start_cmd_q  <= 1'b0;
      abort_cmd_q  <= 1'b0;
      wr_parity_q  <= 1'b0;
      cmd_parity_q <= 1'b0;
    end else begin
      xfer_q <= xfer_d;
      pready_q <= start_write | (xfer_q == XFER_READ_WAIT);
      pslverr_q <= (start_write & write_bad) | ((xfer_q == XFER_READ_WAIT) & read_bad_q);
      prdata_q <= ((xfer_q == XFER_READ_WAIT) & ~read_bad_q) ? read_value : 32'd0;
      if (start_read) begin
        rd_word_q  <= word_sel;
        read_bad_q <= ~mapped;
      end
      if (start_write) begin
        wr_data_q   <= pwdata;
        wr_word_q   <= word_sel;
        wr_parity_q <= ^{word_sel, pwdata};
      end
      wr_q <= write_ok;
      start_cmd_q <= start_cmd_d;
      abort_cmd_q <= abort_cmd_d;
      cmd_parity_q <= write_ok ^ start_cmd_d ^ abort_cmd_d;
    end
  end

  assign start_cmd_d = write_ok & (word_sel == W_CTRL) & pwdata[LB_CTRL_START_BIT];
  assign abort_cmd_d = write_ok & (word_sel == W_CTRL) & pwdata[LB_CTRL_ABORT_BIT];

  // The write flops carry parity taken from the bus, so an upset between the
  // setup edge and the write is a configuration parity fault.
  assign write_parity_bad = (^{wr_word_q, wr_data_q, wr_parity_q}) |
      (wr_q ^ start_cmd_q ^ abort_cmd_q ^ cmd_parity_q);

  // writes take effect one edge after setup
  assign we_ctrl = wr_q & (wr_word_q == W_CTRL);
  assign we_shift_cfg = wr_q & (wr_word_q == W_SHIFT_CFG);
  assign we_chain_len = wr_q & (wr_word_q == W_CHAIN_LEN);
  assign we_patterns = wr_q & (wr_word_q == W_PATTERNS);
  assign we_seed = wr_q & (wr_word_q == W_SEED);
  assign we_signature_lo = wr_q & (wr_word_q == W_SIGNATURE_LO);
  assign we_signature_hi = wr_q & (wr_word_q == W_SIGNATURE_HI);
  assign we_chain_mask_lo = wr_q & (wr_word_q == W_CHAIN_MASK_LO);
  assign we_chain_mask_hi = wr_q & (wr_word_q == W_CHAIN_MASK_HI);
  assign we_period = wr_q & (wr_word_q == W_PERIOD);
  assign we_quiesce_timeout = wr_q & (wr_word_q == W_QUIESCE_TIMEOUT);
  assign we_irq_enable = wr_q & (wr_word_q == W_IRQ_ENABLE);
  assign event_clear = {LB_EV_W{wr_q & (wr_word_q == W_EVENT)}} & wr_data_q[LB_EV_W-1:0];
  assign intfault_clear = {LB_INT_W{wr_q & (wr_word_q == W_INTFAULT)}} & wr_data_q[LB_INT_W-1:0];

  // LOCK is only ever set, so a write cannot replace an upset of it. The
  // parity of CTRL therefore changes by the bits that the write changes,
  // which keeps an earlier disagreement until reset.
  assign ctrl_parity_d = parity_q[P_CTRL] ^ periodic_q ^ wr_data_q[LB_CTRL_PERIODIC_BIT] ^
      (wr_data_q[LB_CTRL_LOCK_BIT] & ~lock_q);

  // configuration words and their parity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periodic_q                  <= 1'b0;
      lock_q                      <= 1'b0;
      shift_div_q                 <= LB_RST_SHIFT_DIV;
      se_settle_q                 <= LB_RST_SE_SETTLE;
      capture_q                   <= LB_RST_CAPTURE;
      chain_len_q                 <= RST_CHAIN_LEN;
      patterns_q                  <= RST_PATTERNS;
      seed_q                      <= LB_RST_SEED;
      signature_lo_q              <= 32'd0;
      chain_mask_lo_q             <= {MASK_LO_W{1'b0}};
      period_q                    <= {LB_PERIOD_W{1'b0}};
      quiesce_timeout_q           <= LB_RST_QUIESCE_TIMEOUT;
      irq_enable_q                <= {LB_EV_W{1'b0}};
      parity_q                    <= {PAR_W{1'b0}};
      parity_q[P_SHIFT_CFG]       <= ^{LB_RST_CAPTURE, LB_RST_SE_SETTLE, LB_RST_SHIFT_DIV};
      parity_q[P_CHAIN_LEN]       <= ^RST_CHAIN_LEN;
      parity_q[P_PATTERNS]        <= ^RST_PATTERNS;
      parity_q[P_SEED]            <= ^LB_RST_SEED;
      parity_q[P_QUIESCE_TIMEOUT] <= ^LB_RST_QUIESCE_TIMEOUT;
    end else begin
      if (we_ctrl) begin
        periodic_q <= wr_data_q[LB_CTRL_PERIODIC_BIT];
        lock_q <= lock_q | wr_data_q[LB_CTRL_LOCK_BIT];
        parity_q[P_CTRL] <= ctrl_parity_d;
      end
      if (we_shift_cfg) begin
        shift_div_q <= wr_data_q[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W];
        se_settle_q <= wr_data_q[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W];
        capture_q <= wr_data_q[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W];
        parity_q[P_SHIFT_CFG] <= ^{wr_data_q[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W],
            wr_data_q[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W],
            wr_data_q[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W]};
      end
      if (we_chain_len) begin
        chain_len_q           <= wr_data_q[CHAIN_LEN_W-1:0];
        parity_q[P_CHAIN_LEN] <= ^wr_data_q[CHAIN_LEN_W-1:0];
      end
      if (we_patterns) begin
        patterns_q           <= wr_data_q[PATTERN_W-1:0];
        parity_q[P_PATTERNS] <= ^wr_data_q[PATTERN_W-1:0];
      end
      if (we_seed) begin
        seed_q           <= wr_data_q;
        parity_q[P_SEED] <= ^wr_data_q;
      end
      if (we_signature_lo) begin
        signature_lo_q           <= wr_data_q;
        parity_q[P_SIGNATURE_LO] <= ^wr_data_q;
      end
      if (we_chain_mask_lo) begin
        chain_mask_lo_q           <= wr_data_q[MASK_LO_W-1:0];
        parity_q[P_CHAIN_MASK_LO] <= ^wr_data_q[MASK_LO_W-1:0];
      end
      if (we_period) begin
        period_q           <= wr_data_q;
        parity_q[P_PERIOD] <= ^wr_data_q;
      end
      if (we_quiesce_timeout) begin
        quiesce_timeout_q           <= wr_data_q[LB_TIMEOUT_W-1:0];
        parity_q[P_QUIESCE_TIMEOUT] <= ^wr_data_q[LB_TIMEOUT_W-1:0];
      end
      if (we_irq_enable) begin
        irq_enable_q           <= wr_data_q[LB_EV_W-1:0];
        parity_q[P_IRQ_ENABLE] <= ^wr_data_q[LB_EV_W-1:0];
      end
    end
  end

  // upper words at 64 chains
  generate
    if (HAS_HI) begin : g_hi
      reg [31:0] signature_hi_q;
      reg [31:0] chain_mask_hi_q;
      reg        signature_hi_parity_q;
      reg        chain_mask_hi_parity_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          signature_hi_q         <= 32'd0;
          chain_mask_hi_q        <= 32'd0;
          signature_hi_parity_q  <= 1'b0;
          chain_mask_hi_parity_q <= 1'b0;
        end else begin
          if (we_signature_hi) begin
            signature_hi_q        <= wr_data_q;
            signature_hi_parity_q <= ^wr_data_q;
          end
          if (we_chain_mask_hi) begin
            chain_mask_hi_q        <= wr_data_q;
            chain_mask_hi_parity_q <= ^wr_data_q;
          end
        end
      end

      assign signature_hi = signature_hi_q;
      assign chain_mask_hi = chain_mask_hi_q;
      assign misr_hi = misr_i[MISR_W-1:32];
      assign hi_parity_bad = (^{signature_hi_q, signature_hi_parity_q}) |
          (^{chain_mask_hi_q, chain_mask_hi_parity_q});
      assign signature_o = {signature_hi_q, signature_lo_q};
      assign chain_mask_o = {chain_mask_hi_q, chain_mask_lo_q};
    end else begin : g_lo
      assign signature_hi = 32'd0;
      assign chain_mask_hi = 32'd0;
      assign misr_hi = 32'd0;
      assign hi_parity_bad = 1'b0;
      assign signature_o = signature_lo_q;
      assign chain_mask_o = chain_mask_lo_q;
    end
  endgenerate

  // parity checked every cycle
  assign parity_now[P_CTRL] = periodic_q ^ lock_q;
  assign parity_now[P_SHIFT_CFG] = ^{capture_q, se_settle_q, shift_div_q};
  assign parity_now[P_CHAIN_LEN] = ^chain_len_q;
  assign parity_now[P_PATTERNS] = ^patterns_q;
  assign parity_now[P_SEED] = ^seed_q;
  assign parity_now[P_SIGNATURE_LO] = ^signature_lo_q;
  assign parity_now[P_CHAIN_MASK_LO] = ^chain_mask_lo_q;
  assign parity_now[P_PERIOD] = ^period_q;
  assign parity_now[P_QUIESCE_TIMEOUT] = ^quiesce_timeout_q;
  assign parity_now[P_IRQ_ENABLE] = ^irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_err_q <= 1'b0;
    end else begin
      parity_err_q <= (|(parity_now ^ parity_q)) | hi_parity_bad | write_parity_bad;
    end
  end

  // saturating counters
  assign fail_done = session_done_i & (outcome_i == LB_OUT_FAIL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q    <= {LB_COUNT_W{1'b0}};
      fail_count_q   <= {LB_COUNT_W{1'b0}};
      missed_count_q <= {LB_COUNT_W{1'b0}};
    end else begin
      if (run_start_i & ~(&run_count_q)) begin
        run_count_q <= run_count_q + 1'b1;
      end
      if (fail_done & ~(&fail_count_q)) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
      if (missed_i & ~(&missed_count_q)) begin
        missed_count_q <= missed_count_q + 1'b1;
      end
    end
  end

  // events and interrupt, a set wins over a clear of the same edge
  assign events[LB_EV_DONE] = done_q;
  assign events[LB_EV_FAIL] = fail_i;
  assign events[LB_EV_TIMEOUT] = timeout_i;
  assign events[LB_EV_ERROR] = error_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      intfault_q <= {LB_INT_W{1'b0}};
      irq_q      <= 1'b0;
    end else begin
      done_q     <= session_done_i | (done_q & ~event_clear[LB_EV_DONE]);
      intfault_q <= int_fault_i | (intfault_q & ~intfault_clear);
      irq_q      <= |(events & irq_enable_q);
    end
  end

  // read data, the state at the setup edge
  always @(*) begin
    read_value = 32'd0;
    case (rd_word_q)
      W_ID: read_value = LB_ID_VALUE;
      W_PARAMS: read_value = PARAMS_VALUE;
      W_CTRL: begin
        read_value[LB_CTRL_PERIODIC_BIT] = periodic_q;
        read_value[LB_CTRL_LOCK_BIT] = lock_q;
      end
      W_SHIFT_CFG: begin
        read_value[LB_SHIFT_CFG_DIV_LSB+:LB_SHIFT_DIV_W] = shift_div_q;
        read_value[LB_SHIFT_CFG_SETTLE_LSB+:LB_SE_SETTLE_W] = se_settle_q;
        read_value[LB_SHIFT_CFG_CAPTURE_LSB+:LB_CAPTURE_W] = capture_q;
      end
      W_CHAIN_LEN: read_value[CHAIN_LEN_W-1:0] = chain_len_q;
      W_PATTERNS: read_value[PATTERN_W-1:0] = patterns_q;
      W_SEED: read_value = seed_q;
      W_SIGNATURE_LO: read_value = signature_lo_q;
      W_SIGNATURE_HI: read_value = signature_hi;
      W_CHAIN_MASK_LO: read_value[MASK_LO_W-1:0] = chain_mask_lo_q;
      W_CHAIN_MASK_HI: read_value = chain_mask_hi;
      W_PERIOD: read_value = period_q;
      W_QUIESCE_TIMEOUT: read_value[LB_TIMEOUT_W-1:0] = quiesce_timeout_q;
      W_STATUS: begin
        read_value[LB_STATUS_STATE_LSB+:LB_STATE_W] = state_i;
        read_value[LB_STATUS_BUSY_BIT] = busy_i;
        read_value[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W] = outcome_i;
        read_value[LB_STATUS_LOCKED_BIT] = lock_q;
      end
      W_MISR_LO: read_value = misr_i[31:0];
      W_MISR_HI: read_value = misr_hi;
      W_PATTERN_DONE: read_value[PATTERN_W-1:0] = pattern_done_i;
      W_RUN_COUNT: read_value[LB_COUNT_W-1:0] = run_count_q;
      W_FAIL_COUNT: read_value[LB_COUNT_W-1:0] = fail_count_q;
      W_MISSED_COUNT: read_value[LB_COUNT_W-1:0] = missed_count_q;
      W_EVENT: read_value[LB_EV_W-1:0] = events;
      W_IRQ_ENABLE: read_value[LB_EV_W-1:0] = irq_enable_q;
      W_INTFAULT: read_value[LB_INT_W-1:0] = intfault_q;
      default: read_value = 32'd0;
    endcase
  end

  assign pready = pready_q;
  assign prdata = prdata_q;
  assign pslverr = pslverr_q;
  assign start_cmd_o = start_cmd_q;
  assign abort_cmd_o = abort_cmd_q;
  assign periodic_o = periodic_q;
  assign period_o = period_q;
  assign quiesce_timeout_o = quiesce_timeout_q;
  assign shift_div_o = shift_div_q;
  assign se_settle_o = se_settle_q;
  assign capture_o = capture_q;
  assign chain_len_o = chain_len_q;
  assign patterns_o = patterns_q;
  assign seed_o = seed_q;
  assign cfg_parity_err_o = parity_err_q;
  assign clear_fail_o = event_clear[LB_EV_FAIL];
  assign clear_timeout_o = event_clear[LB_EV_TIMEOUT];
  assign clear_error_o = event_clear[LB_EV_ERROR];
  assign irq_o = irq_q;

endmodule
