module jf_lsc_regs #(
    parameter integer LAG = 2,
    parameter integer STATE_WORDS = 40,
    parameter integer STORE_DEPTH = 8,
    parameter integer RETIRE_DIST = 2,
    parameter integer MAX_READS = 4,
    parameter integer NUM_GROUPS = 7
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
    cause_i,
    replay_held_i,
    in_hold_i,
    freeze_mismatch_i,
    group_flags_i,
    ecc_corrected_i,
    bus_error_i,
    sync_error_i,
    selftest_busy_i,
    selftest_done_i,
    selftest_pass_i,
    selftest_err_i,
    start_o,
    scrub_en_o,
    boot_pc_o,
    dev0_base_o,
    dev0_mask_o,
    dev1_base_o,
    dev1_mask_o,
    config_err_o,
    selftest_start_o,
    irq_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  `include "jf_lsc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the map is one block of words from ID to CYCLE_HI
  localparam integer WORD_SEL_W = 5;
  localparam [9:0] LAST_WORD = LSC_REG_CYCLE_HI[11:2];

  localparam [WORD_SEL_W-1:0] W_ID = LSC_REG_ID[6:2];
  localparam [WORD_SEL_W-1:0] W_PARAMS = LSC_REG_PARAMS[6:2];
  localparam [WORD_SEL_W-1:0] W_CTRL = LSC_REG_CTRL[6:2];
  localparam [WORD_SEL_W-1:0] W_STATUS = LSC_REG_STATUS[6:2];
  localparam [WORD_SEL_W-1:0] W_BOOT_PC = LSC_REG_BOOT_PC[6:2];
  localparam [WORD_SEL_W-1:0] W_DEV0_BASE = LSC_REG_DEV0_BASE[6:2];
  localparam [WORD_SEL_W-1:0] W_DEV0_MASK = LSC_REG_DEV0_MASK[6:2];
  localparam [WORD_SEL_W-1:0] W_DEV1_BASE = LSC_REG_DEV1_BASE[6:2];
  localparam [WORD_SEL_W-1:0] W_DEV1_MASK = LSC_REG_DEV1_MASK[6:2];
  localparam [WORD_SEL_W-1:0] W_SYNDROME = LSC_REG_SYNDROME[6:2];
  localparam [WORD_SEL_W-1:0] W_MISMATCH_CYCLE_LO = LSC_REG_MISMATCH_CYCLE_LO[6:2];
  localparam [WORD_SEL_W-1:0] W_MISMATCH_CYCLE_HI = LSC_REG_MISMATCH_CYCLE_HI[6:2];
  localparam [WORD_SEL_W-1:0] W_MISMATCH_COUNT = LSC_REG_MISMATCH_COUNT[6:2];
  localparam [WORD_SEL_W-1:0] W_ECC_CORRECTED = LSC_REG_ECC_CORRECTED[6:2];
  localparam [WORD_SEL_W-1:0] W_BUS_ERROR = LSC_REG_BUS_ERROR[6:2];
  localparam [WORD_SEL_W-1:0] W_SELFTEST = LSC_REG_SELFTEST[6:2];
  localparam [WORD_SEL_W-1:0] W_IRQ_ENABLE = LSC_REG_IRQ_ENABLE[6:2];
  localparam [WORD_SEL_W-1:0] W_IRQ_STATUS = LSC_REG_IRQ_STATUS[6:2];
  localparam [WORD_SEL_W-1:0] W_CYCLE_LO = LSC_REG_CYCLE_LO[6:2];
  localparam [WORD_SEL_W-1:0] W_CYCLE_HI = LSC_REG_CYCLE_HI[6:2];

  localparam [31:0] PARAMS_VALUE = (LAG << LSC_PARAMS_LAG_LSB) |
      (MAX_READS << LSC_PARAMS_MAX_READS_LSB) | (STORE_DEPTH << LSC_PARAMS_STORE_DEPTH_LSB) |
      (RETIRE_DIST << LSC_PARAMS_RETIRE_DIST_LSB) | (STATE_WORDS << LSC_PARAMS_STATE_WORDS_LSB);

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
  input wire [STATE_W-1:0] state_i;
  input wire [FATAL_W-1:0] cause_i;
  input wire replay_held_i;
  input wire in_hold_i;
  input wire freeze_mismatch_i;
  input wire [NUM_GROUPS-1:0] group_flags_i;
  input wire ecc_corrected_i;
  input wire bus_error_i;
  input wire sync_error_i;
  input wire selftest_busy_i;
  input wire selftest_done_i;
  input wire selftest_pass_i;
  input wire selftest_err_i;
  output wire start_o;
  output wire scrub_en_o;
  output wire [31:0] boot_pc_o;
  output wire [31:0] dev0_base_o;
  output wire [31:0] dev0_mask_o;
  output wire [31:0] dev1_base_o;
  output wire [31:0] dev1_mask_o;
  output wire config_err_o;
  output wire selftest_start_o;
  output wire irq_o;

  // transfer
  reg  [    XFER_W-1:0] xfer_q;
  reg  [    XFER_W-1:0] xfer_d;
  reg                   pready_q;
  reg                   pslverr_q;
  reg  [          31:0] prdata_q;
  reg  [WORD_SEL_W-1:0] rd_word_q;
  reg                   read_bad_q;
  reg  [          31:0] wr_data_q;
  reg  [WORD_SEL_W-1:0] wr_word_q;
  reg                   wr_q;
  reg                   cmd_start_q;
  reg                   cmd_selftest_q;

  // parity of the transfer, response and write flops, inverted copies of the
  // command flops
  reg                   xfer_parity_q;
  reg                   response_parity_q;
  reg                   write_parity_q;
  reg                   cmd_start_n_q;
  reg                   cmd_selftest_n_q;
  reg                   start_n_q;
  reg                   selftest_start_n_q;
  reg  [WORD_SEL_W-1:0] rd_word_d;
  reg                   read_bad_d;
  reg                   pready_d;
  reg                   pslverr_d;
  reg  [          31:0] prdata_d;
  reg  [          31:0] wr_data_d;
  reg  [WORD_SEL_W-1:0] wr_word_d;
  reg                   cmd_start_d;
  reg                   cmd_selftest_d;
  wire                  xfer_bad;
  wire                  response_bad;
  wire                  write_flops_bad;
  wire                  command_bad;
  wire                  cmd_start;
  wire                  cmd_selftest;
  wire                  start_pulse;
  wire                  selftest_start;
  wire                  wr_go;

  // control and device regions
  reg                   start_q;
  reg                   selftest_start_q;
  reg                   scrub_en_q;
  reg  [          31:0] boot_pc_q;
  reg  [          31:0] dev0_base_q;
  reg  [          31:0] dev0_mask_q;
  reg  [          31:0] dev1_base_q;
  reg  [          31:0] dev1_mask_q;
  reg  [           4:0] config_parity_q;
  reg                   config_err_q;

  // parity of CTRL.SCRUB_EN and IRQ_ENABLE, inverted copies of the status
  reg                   control_parity_q;
  reg  [          31:0] cycle_lo_n_q;
  reg  [          31:0] cycle_hi_n_q;
  reg  [          31:0] cycle_hi_latch_n_q;
  reg                   syndrome_valid_n_q;
  reg  [NUM_GROUPS-1:0] syndrome_flags_n_q;
  reg  [NUM_GROUPS-1:0] flags_behind_n_q;
  reg  [          31:0] mismatch_cycle_lo_n_q;
  reg  [          31:0] mismatch_cycle_hi_n_q;
  reg  [          31:0] mismatch_count_n_q;
  reg  [          31:0] ecc_corrected_n_q;
  reg                   bus_error_n_q;
  reg                   selftest_done_n_q;
  reg                   selftest_pass_n_q;
  reg  [NUM_EVENTS-1:0] irq_status_n_q;
  reg                   failed_n_q;
  reg                   isolated_n_q;
  reg                   irq_n_q;
  wire                  status_err;

  // syndrome and counters
  reg  [NUM_GROUPS-1:0] flags_behind_q;
  reg                   syndrome_valid_q;
  reg  [NUM_GROUPS-1:0] syndrome_flags_q;
  reg  [          31:0] mismatch_cycle_lo_q;
  reg  [          31:0] mismatch_cycle_hi_q;
  reg  [          31:0] mismatch_count_q;
  reg  [          31:0] ecc_corrected_q;
  reg                   bus_error_q;
  reg  [          31:0] cycle_lo_q;
  reg  [          31:0] cycle_hi_q;
  reg  [          31:0] cycle_hi_latch_q;

  // self-test and interrupt
  reg                   selftest_done_q;
  reg                   selftest_pass_q;
  reg  [NUM_EVENTS-1:0] irq_enable_q;
  reg  [NUM_EVENTS-1:0] irq_status_q;
  reg                   failed_q;
  reg                   isolated_q;
  reg                   irq_q;

  wire                  start;
  wire                  start_write;
  wire                  start_read;
  wire [           9:0] word;
  wire [WORD_SEL_W-1:0] word_sel;
  wire                  mapped;
  wire                  read_only;
  wire                  stopped;
  wire                  dev_open;
  wire                  selftest_active;
  wire                  refuse_run;
  wire                  refuse_selftest;
  wire                  refuse_dev;
  wire                  write_bad;
  wire                  write_ok;
  wire                  rd_cycle_lo;

  wire                  we_ctrl;
  wire                  we_boot_pc;
  wire                  we_dev0_base;
  wire                  we_dev0_mask;
  wire                  we_dev1_base;
  wire                  we_dev1_mask;
  wire                  clear_syndrome;
  wire                  we_mismatch_count;
  wire                  we_ecc_corrected;
  wire                  clear_bus_error;
  wire                  we_irq_enable;
  wire [NUM_EVENTS-1:0] irq_clear;

  wire                  capture;
  wire                  cycle_carry;
  wire                  state_failed;
  wire                  state_isolated;
  wire [NUM_EVENTS-1:0] events;
  reg  [          31:0] read_value;

  assign start = (xfer_q == XFER_IDLE) & psel;
  assign start_write = start & pwrite;
  assign start_read = start & ~pwrite;

  // address decode
  assign word = paddr[11:2];
  assign word_sel = paddr[6:2];
  assign mapped = (paddr[1:0] == 2'b00) & (word <= LAST_WORD);
  assign read_only = (word_sel == W_ID) | (word_sel == W_PARAMS) | (word_sel == W_STATUS) |
      (word_sel == W_MISMATCH_CYCLE_LO) | (word_sel == W_MISMATCH_CYCLE_HI) |
      (word_sel == W_CYCLE_LO) | (word_sel == W_CYCLE_HI);

  // rules that depend on the state, judged on the state before the setup edge
  assign stopped = state_i == ST_STOPPED;
  assign dev_open = stopped | (state_i == ST_FROZEN) | (state_i == ST_ISOLATED);
  assign selftest_active = selftest_start | selftest_busy_i;

  assign refuse_run = (word_sel == W_CTRL) & pwdata[LSC_CTRL_RUN_BIT] & selftest_active;

  // A start issued by a CTRL write but not yet seen by the controller also
  // refuses a self-test, because the pair leaves STOPPED on the next edge.
  assign refuse_selftest = (word_sel == W_SELFTEST) & pwdata[LSC_SELFTEST_START_BIT] &
      ~(stopped & ~start_pulse & ~selftest_active);

  assign refuse_dev = ((word_sel == W_DEV0_BASE) | (word_sel == W_DEV0_MASK) |
      (word_sel == W_DEV1_BASE) | (word_sel == W_DEV1_MASK)) & ~dev_open;

  assign write_bad = ~mapped | read_only | (pstrb != 4'hF) | ~pprot[0] | refuse_run |
      refuse_selftest | refuse_dev;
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

  always @* begin
    pready_d = start_write | (xfer_q == XFER_READ_WAIT);
    pslverr_d = (start_write & write_bad) | ((xfer_q == XFER_READ_WAIT) & read_bad_q);
    prdata_d = ((xfer_q == XFER_READ_WAIT) & ~read_bad_q) ? read_value : 32'd0;
    rd_word_d = start_read ? word_sel : rd_word_q;
    read_bad_d = start_read ? ~mapped : read_bad_q;
    wr_data_d = start_write ? pwdata : wr_data_q;
    wr_word_d = start_write ? word_sel : wr_word_q;
    cmd_start_d = write_ok & (word_sel == W_CTRL) & pwdata[LSC_CTRL_RUN_BIT] & stopped;
    cmd_selftest_d = write_ok & (word_sel == W_SELFTEST) & pwdata[LSC_SELFTEST_START_BIT];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_q         <= XFER_IDLE;
      pready_q       <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= 32'd0;
      rd_word_q      <= {WORD_SEL_W{1'b0}};
      read_bad_q     <= 1'b0;
      wr_data_q      <= 32'd0;
      wr_word_q      <= {WORD_SEL_W{1'b0}};
      wr_q           <= 1'b0;
      cmd_start_q    <= 1'b0;
      cmd_selftest_q <= 1'b0;
    end else begin
      xfer_q         <= xfer_d;
      pready_q       <= pready_d;
      pslverr_q      <= pslverr_d;
      prdata_q       <= prdata_d;
      rd_word_q      <= rd_word_d;
      read_bad_q     <= read_bad_d;
      wr_data_q      <= wr_data_d;
      wr_word_q      <= wr_word_d;
      wr_q           <= write_ok;
      cmd_start_q    <= cmd_start_d;
      cmd_selftest_q <= cmd_selftest_d;
    end
  end

  // A read whose transfer flops fail their parity gets a response that fails
  // its own, so the host sees an error instead of data from a wrong word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_parity_q      <= 1'b0;
      response_parity_q  <= 1'b0;
      write_parity_q     <= 1'b0;
      cmd_start_n_q      <= 1'b1;
      cmd_selftest_n_q   <= 1'b1;
      start_n_q          <= 1'b1;
      selftest_start_n_q <= 1'b1;
    end else begin
      xfer_parity_q      <= ^{xfer_d, rd_word_d, read_bad_d};
      response_parity_q  <= (^{pready_d, pslverr_d, prdata_d}) ^ xfer_bad;
      write_parity_q     <= ^{write_ok, wr_word_d, wr_data_d};
      cmd_start_n_q      <= ~cmd_start_d;
      cmd_selftest_n_q   <= ~cmd_selftest_d;
      start_n_q          <= ~cmd_start;
      selftest_start_n_q <= ~cmd_selftest;
    end
  end

  assign xfer_bad = ^{xfer_q, rd_word_q, read_bad_q, xfer_parity_q};
  assign response_bad = ^{pready_q, pslverr_q, prdata_q, response_parity_q};
  assign write_flops_bad = ^{wr_q, wr_word_q, wr_data_q, write_parity_q};

  // a command or start pulse acts only while it and its copy agree
  assign cmd_start = cmd_start_q & ~cmd_start_n_q;
  assign cmd_selftest = cmd_selftest_q & ~cmd_selftest_n_q;
  assign start_pulse = start_q & ~start_n_q;
  assign selftest_start = selftest_start_q & ~selftest_start_n_q;
  assign command_bad = (cmd_start_q == cmd_start_n_q) | (cmd_selftest_q == cmd_selftest_n_q) |
      (start_q == start_n_q) | (selftest_start_q == selftest_start_n_q);

  // writes take effect one edge after setup, and only with good parity
  assign wr_go = wr_q & ~write_flops_bad;
  assign we_ctrl = wr_go & (wr_word_q == W_CTRL);
  assign we_boot_pc = wr_go & (wr_word_q == W_BOOT_PC);
  assign we_dev0_base = wr_go & (wr_word_q == W_DEV0_BASE);
  assign we_dev0_mask = wr_go & (wr_word_q == W_DEV0_MASK);
  assign we_dev1_base = wr_go & (wr_word_q == W_DEV1_BASE);
  assign we_dev1_mask = wr_go & (wr_word_q == W_DEV1_MASK);
  assign clear_syndrome = wr_go & (wr_word_q == W_SYNDROME) & wr_data_q[LSC_SYNDROME_VALID_BIT];
  assign we_mismatch_count = wr_go & (wr_word_q == W_MISMATCH_COUNT);
  assign we_ecc_corrected = wr_go & (wr_word_q == W_ECC_CORRECTED);
  assign clear_bus_error = wr_go & (wr_word_q == W_BUS_ERROR) & wr_data_q[LSC_BUS_ERROR_WRITE_BIT];
  assign we_irq_enable = wr_go & (wr_word_q == W_IRQ_ENABLE);
  assign irq_clear = {NUM_EVENTS{wr_go & (wr_word_q == W_IRQ_STATUS)}} & wr_data_q[NUM_EVENTS-1:0];

  // control, start pulses and device regions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q          <= 1'b0;
      selftest_start_q <= 1'b0;
      scrub_en_q       <= 1'b0;
      boot_pc_q        <= LSC_RST_BOOT_PC;
      dev0_base_q      <= 32'd0;
      dev0_mask_q      <= 32'd0;
      dev1_base_q      <= 32'd0;
      dev1_mask_q      <= 32'd0;
      config_parity_q  <= {4'd0, ^LSC_RST_BOOT_PC};
    end else begin
      start_q          <= cmd_start;
      selftest_start_q <= cmd_selftest;
      if (we_ctrl) begin
        scrub_en_q <= wr_data_q[LSC_CTRL_SCRUB_EN_BIT];
      end
      if (we_boot_pc) begin
        boot_pc_q          <= wr_data_q;
        config_parity_q[0] <= ^wr_data_q;
      end
      if (we_dev0_base) begin
        dev0_base_q        <= wr_data_q;
        config_parity_q[1] <= ^wr_data_q;
      end
      if (we_dev0_mask) begin
        dev0_mask_q        <= wr_data_q;
        config_parity_q[2] <= ^wr_data_q;
      end
      if (we_dev1_base) begin
        dev1_base_q        <= wr_data_q;
        config_parity_q[3] <= ^wr_data_q;
      end
      if (we_dev1_mask) begin
        dev1_mask_q        <= wr_data_q;
        config_parity_q[4] <= ^wr_data_q;
      end
    end
  end

  // control parity, written with the bits it covers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_parity_q <= 1'b0;
    end else if (we_ctrl && we_irq_enable) begin
      control_parity_q <= wr_data_q[LSC_CTRL_SCRUB_EN_BIT] ^ (^wr_data_q[NUM_EVENTS-1:0]);
    end else if (we_ctrl) begin
      control_parity_q <= wr_data_q[LSC_CTRL_SCRUB_EN_BIT] ^ (^irq_enable_q);
    end else if (we_irq_enable) begin
      control_parity_q <= scrub_en_q ^ (^wr_data_q[NUM_EVENTS-1:0]);
    end
  end

  // configuration parity and status copies, checked every cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_err_q <= 1'b0;
    end else begin
      config_err_q <= (^{boot_pc_q, config_parity_q[0]}) | (^{dev0_base_q, config_parity_q[1]}) |
          (^{dev0_mask_q, config_parity_q[2]}) | (^{dev1_base_q, config_parity_q[3]}) |
          (^{dev1_mask_q, config_parity_q[4]}) | (^{scrub_en_q, irq_enable_q, control_parity_q}) |
          status_err | xfer_bad | response_bad | write_flops_bad | command_bad | selftest_err_i;
    end
  end

  // A copy holds the inverse of its register, because synthesis would merge
  // a plain copy with the register it copies.
  assign status_err = ~&({
    cycle_lo_q,
    cycle_hi_q,
    cycle_hi_latch_q,
    syndrome_valid_q,
    syndrome_flags_q,
    mismatch_cycle_lo_q,
    mismatch_cycle_hi_q,
    mismatch_count_q,
    ecc_corrected_q,
    bus_error_q,
    selftest_done_q,
    selftest_pass_q,
    irq_status_q,
    failed_q,
    isolated_q,
    irq_q,
    flags_behind_q
  } ^ {
    cycle_lo_n_q,
    cycle_hi_n_q,
    cycle_hi_latch_n_q,
    syndrome_valid_n_q,
    syndrome_flags_n_q,
    mismatch_cycle_lo_n_q,
    mismatch_cycle_hi_n_q,
    mismatch_count_n_q,
    ecc_corrected_n_q,
    bus_error_n_q,
    selftest_done_n_q,
    selftest_pass_n_q,
    irq_status_n_q,
    failed_n_q,
    isolated_n_q,
    irq_n_q,
    flags_behind_n_q
  });

  // cycle counter, the upper half steps on the lower half's wrap
  assign cycle_carry = &cycle_lo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_lo_q <= 32'd0;
      cycle_hi_q <= 32'd0;
    end else begin
      cycle_lo_q <= cycle_lo_q + 32'd1;
      if (cycle_carry) begin
        cycle_hi_q <= cycle_hi_q + 32'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_lo_n_q <= ~32'd0;
      cycle_hi_n_q <= ~32'd0;
    end else begin
      cycle_lo_n_q <= ~(cycle_lo_q + 32'd1);
      cycle_hi_n_q <= cycle_carry ? ~(cycle_hi_q + 32'd1) : ~cycle_hi_q;
    end
  end

  // the latch takes the upper half of the same count as the CYCLE_LO read
  assign rd_cycle_lo = (xfer_q == XFER_READ_WAIT) & ~read_bad_q & (rd_word_q == W_CYCLE_LO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_hi_latch_q <= 32'd0;
    end else if (rd_cycle_lo) begin
      cycle_hi_latch_q <= cycle_hi_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_hi_latch_n_q <= ~32'd0;
    end else begin
      cycle_hi_latch_n_q <= rd_cycle_lo ? ~cycle_hi_q : ~cycle_hi_latch_q;
    end
  end

  // Mismatch capture. freeze_mismatch_i is high at [X] for a check registered
  // on edge X, so the flags behind that check are a cycle old by then, and the
  // counter, which reads X + 1 at [X], is taken less one.
  assign capture = freeze_mismatch_i & ~syndrome_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_behind_q      <= {NUM_GROUPS{1'b0}};
      syndrome_valid_q    <= 1'b0;
      syndrome_flags_q    <= {NUM_GROUPS{1'b0}};
      mismatch_cycle_lo_q <= 32'd0;
      mismatch_cycle_hi_q <= 32'd0;
    end else begin
      flags_behind_q <= group_flags_i;
      if (capture) begin
        syndrome_valid_q    <= 1'b1;
        syndrome_flags_q    <= flags_behind_q;
        mismatch_cycle_lo_q <= cycle_lo_q - 32'd1;
        mismatch_cycle_hi_q <= (cycle_lo_q == 32'd0) ? cycle_hi_q - 32'd1 : cycle_hi_q;
      end else if (clear_syndrome) begin
        syndrome_valid_q <= 1'b0;
        syndrome_flags_q <= {NUM_GROUPS{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_behind_n_q <= {NUM_GROUPS{1'b1}};
    end else begin
      flags_behind_n_q <= ~group_flags_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_valid_n_q    <= 1'b1;
      syndrome_flags_n_q    <= {NUM_GROUPS{1'b1}};
      mismatch_cycle_lo_n_q <= ~32'd0;
      mismatch_cycle_hi_n_q <= ~32'd0;
    end else if (capture) begin
      syndrome_valid_n_q    <= 1'b0;
      syndrome_flags_n_q    <= ~flags_behind_q;
      mismatch_cycle_lo_n_q <= ~(cycle_lo_q - 32'd1);
      mismatch_cycle_hi_n_q <= (cycle_lo_q == 32'd0) ? ~(cycle_hi_q - 32'd1) : ~cycle_hi_q;
    end else begin
      syndrome_valid_n_q    <= ~(syndrome_valid_q & ~clear_syndrome);
      syndrome_flags_n_q    <= ~(syndrome_flags_q & {NUM_GROUPS{~clear_syndrome}});
      mismatch_cycle_lo_n_q <= ~mismatch_cycle_lo_q;
      mismatch_cycle_hi_n_q <= ~mismatch_cycle_hi_q;
    end
  end

  // saturating counters, an event on the edge of a clearing write counts once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_count_q <= 32'd0;
      ecc_corrected_q  <= 32'd0;
      bus_error_q      <= 1'b0;
    end else begin
      if (we_mismatch_count) begin
        mismatch_count_q <= {31'd0, freeze_mismatch_i};
      end else if (freeze_mismatch_i & ~(&mismatch_count_q)) begin
        mismatch_count_q <= mismatch_count_q + 32'd1;
      end
      if (we_ecc_corrected) begin
        ecc_corrected_q <= {31'd0, ecc_corrected_i};
      end else if (ecc_corrected_i & ~(&ecc_corrected_q)) begin
        ecc_corrected_q <= ecc_corrected_q + 32'd1;
      end
      bus_error_q <= bus_error_i | (bus_error_q & ~clear_bus_error);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_count_n_q <= ~32'd0;
      ecc_corrected_n_q  <= ~32'd0;
      bus_error_n_q      <= 1'b1;
    end else begin
      if (we_mismatch_count) begin
        mismatch_count_n_q <= ~{31'd0, freeze_mismatch_i};
      end else if (freeze_mismatch_i & ~(&mismatch_count_q)) begin
        mismatch_count_n_q <= ~(mismatch_count_q + 32'd1);
      end else begin
        mismatch_count_n_q <= ~mismatch_count_q;
      end
      if (we_ecc_corrected) begin
        ecc_corrected_n_q <= ~{31'd0, ecc_corrected_i};
      end else if (ecc_corrected_i & ~(&ecc_corrected_q)) begin
        ecc_corrected_n_q <= ~(ecc_corrected_q + 32'd1);
      end else begin
        ecc_corrected_n_q <= ~ecc_corrected_q;
      end
      bus_error_n_q <= ~(bus_error_i | (bus_error_q & ~clear_bus_error));
    end
  end

  // self-test result, cleared by the start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selftest_done_q <= 1'b0;
      selftest_pass_q <= 1'b0;
    end else if (cmd_selftest) begin
      selftest_done_q <= 1'b0;
      selftest_pass_q <= 1'b0;
    end else if (selftest_done_i) begin
      selftest_done_q <= 1'b1;
      selftest_pass_q <= selftest_pass_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selftest_done_n_q <= 1'b1;
      selftest_pass_n_q <= 1'b1;
    end else if (cmd_selftest) begin
      selftest_done_n_q <= 1'b1;
      selftest_pass_n_q <= 1'b1;
    end else if (selftest_done_i) begin
      selftest_done_n_q <= 1'b0;
      selftest_pass_n_q <= ~selftest_pass_i;
    end else begin
      selftest_done_n_q <= ~selftest_done_q;
      selftest_pass_n_q <= ~selftest_pass_q;
    end
  end

  // interrupt events, a set wins over a clear of the same edge
  assign state_failed = state_i == ST_FAILED;
  assign state_isolated = state_i == ST_ISOLATED;

  assign events[EV_MISMATCH] = freeze_mismatch_i;
  assign events[EV_FATAL] = state_failed & ~failed_q;
  assign events[EV_ISOLATED] = state_isolated & ~isolated_q;
  assign events[EV_BUS_ERROR] = bus_error_i;
  assign events[EV_ECC_CORRECTED] = ecc_corrected_i;
  assign events[EV_SELFTEST_DONE] = selftest_done_i;
  assign events[EV_SYNC_ERROR] = sync_error_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= {NUM_EVENTS{1'b0}};
      irq_status_q <= {NUM_EVENTS{1'b0}};
      failed_q     <= 1'b0;
      isolated_q   <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (we_irq_enable) begin
        irq_enable_q <= wr_data_q[NUM_EVENTS-1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | events;
      failed_q     <= state_failed;
      isolated_q   <= state_isolated;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_n_q <= {NUM_EVENTS{1'b1}};
      failed_n_q     <= 1'b1;
      isolated_n_q   <= 1'b1;
      irq_n_q        <= 1'b1;
    end else begin
      irq_status_n_q <= ~((irq_status_q & ~irq_clear) | events);
      failed_n_q     <= ~state_failed;
      isolated_n_q   <= ~state_isolated;
      irq_n_q        <= ~(|(irq_status_q & irq_enable_q));
    end
  end

  // read data, the state at the setup edge
  always @(*) begin
    read_value = 32'd0;
    case (rd_word_q)
      W_ID: read_value = LSC_ID_VALUE;
      W_PARAMS: read_value = PARAMS_VALUE;
      W_CTRL: begin
        read_value[LSC_CTRL_RUN_BIT] = ~stopped;
        read_value[LSC_CTRL_SCRUB_EN_BIT] = scrub_en_q;
      end
      W_STATUS: begin
        read_value[LSC_STATUS_STATE_LSB+:STATE_W] = state_i;
        read_value[LSC_STATUS_CAUSE_LSB+:CAUSE_W] = cause_i[CAUSE_W-1:0];
        read_value[LSC_STATUS_CAUSE_HI_LSB+:CAUSE_HI_W] = cause_i[FATAL_W-1:CAUSE_W];
        read_value[LSC_STATUS_REPLAY_BIT] = replay_held_i;
        read_value[LSC_STATUS_HOLD_BIT] = in_hold_i;
      end
      W_BOOT_PC: read_value = boot_pc_q;
      W_DEV0_BASE: read_value = dev0_base_q;
      W_DEV0_MASK: read_value = dev0_mask_q;
      W_DEV1_BASE: read_value = dev1_base_q;
      W_DEV1_MASK: read_value = dev1_mask_q;
      W_SYNDROME: begin
        read_value[NUM_GROUPS-1:0] = syndrome_flags_q;
        read_value[LSC_SYNDROME_VALID_BIT] = syndrome_valid_q;
      end
      W_MISMATCH_CYCLE_LO: read_value = mismatch_cycle_lo_q;
      W_MISMATCH_CYCLE_HI: read_value = mismatch_cycle_hi_q;
      W_MISMATCH_COUNT: read_value = mismatch_count_q;
      W_ECC_CORRECTED: read_value = ecc_corrected_q;
      W_BUS_ERROR: read_value[LSC_BUS_ERROR_WRITE_BIT] = bus_error_q;
      W_SELFTEST: begin
        read_value[LSC_SELFTEST_BUSY_BIT] = selftest_active;
        read_value[LSC_SELFTEST_DONE_BIT] = selftest_done_q;
        read_value[LSC_SELFTEST_PASS_BIT] = selftest_pass_q;
      end
      W_IRQ_ENABLE: read_value[NUM_EVENTS-1:0] = irq_enable_q;
      W_IRQ_STATUS: read_value[NUM_EVENTS-1:0] = irq_status_q;
      W_CYCLE_LO: read_value = cycle_lo_q;
      W_CYCLE_HI: read_value = cycle_hi_latch_q;
      default: read_value = 32'd0;
    endcase
  end

  // a response that fails its parity ends with an error and no data
  assign pready = pready_q;
  assign prdata = prdata_q & {32{~response_bad}};
  assign pslverr = pslverr_q | response_bad;
  assign start_o = start_pulse;
  assign scrub_en_o = scrub_en_q;
  assign boot_pc_o = boot_pc_q;
  assign dev0_base_o = dev0_base_q;
  assign dev0_mask_o = dev0_mask_q;
  assign dev1_base_o = dev1_base_q;
  assign dev1_mask_o = dev1_mask_q;
  assign config_err_o = config_err_q;
  assign selftest_start_o = selftest_start;
  assign irq_o = irq_q;

endmodule
