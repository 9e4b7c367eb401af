module jf_lbist_data_tb;

  parameter int NUM_CHAINS = 32;
  parameter int CHAIN_LEN_W = 10;
  parameter int PATTERN_W = 20;

  localparam int MISR_W = (NUM_CHAINS == 64) ? 64 : 32;
  localparam int TB_CHAIN_LEN = 3;
  localparam int REPORT_LIMIT = 10;

  `include "jf_lbist_defs.vh"
  `include "jf_lbist_regmap.vh"
  `include "jf_lbist_phase.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // pattern generator and signature register
  logic [31:0] seed;
  logic load;
  logic step;
  logic [NUM_CHAINS-1:0] scan_in;
  logic [NUM_CHAINS-1:0] scan_out;
  logic sample;
  logic [NUM_CHAINS-1:0] mask;
  logic clear;
  logic compact;
  logic [MISR_W-1:0] signature;
  logic [MISR_W-1:0] misr;
  logic match;

  // clock gate
  logic gate_en;
  logic cut_clk;

  // register file
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic [LB_STATE_W-1:0] state;
  logic busy;
  logic [LB_OUTCOME_W-1:0] outcome;
  logic fail_level;
  logic timeout_level;
  logic error_level;
  logic session_done;
  logic run_start;
  logic missed;
  logic [LB_INT_W-1:0] int_fault;
  logic [MISR_W-1:0] misr_in;
  logic [PATTERN_W-1:0] pattern_done;
  logic start_cmd;
  logic abort_cmd;
  logic periodic;
  logic [LB_PERIOD_W-1:0] period;
  logic [LB_TIMEOUT_W-1:0] quiesce_timeout;
  logic [LB_SHIFT_DIV_W-1:0] shift_div;
  logic [LB_SE_SETTLE_W-1:0] se_settle;
  logic [LB_CAPTURE_W-1:0] capture;
  logic [CHAIN_LEN_W-1:0] chain_len;
  logic [PATTERN_W-1:0] patterns;
  logic [31:0] seed_cfg;
  logic [MISR_W-1:0] signature_cfg;
  logic [NUM_CHAINS-1:0] chain_mask_cfg;
  logic cfg_parity_err;
  logic clear_fail;
  logic clear_timeout;
  logic clear_error;
  logic irq;

  int passed;
  int failed;
  int reported;
  int run_seed;
  int start_pulses;
  int abort_pulses;
  int clear_pulses[3];

  always #5 clk = ~clk;

  jf_lbist_prpg #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_prpg (
      .clk      (clk),
      .rst_n    (rst_n),
      .seed_i   (seed),
      .load_i   (load),
      .step_i   (step),
      .scan_in_o(scan_in)
  );

  jf_lbist_misr #(
      .NUM_CHAINS(NUM_CHAINS),
      .MISR_W    (MISR_W)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .scan_out_i (scan_out),
      .sample_i   (sample),
      .mask_i     (mask),
      .clear_i    (clear),
      .compact_i  (compact),
      .signature_i(signature),
      .misr_o     (misr),
      .match_o    (match)
  );

  jf_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(1'b0),
      .clk_o    (cut_clk)
  );

  jf_lbist_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .CHAIN_LEN_W(CHAIN_LEN_W),
      .PATTERN_W  (PATTERN_W),
      .MISR_W     (MISR_W)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .state_i          (state),
      .busy_i           (busy),
      .outcome_i        (outcome),
      .fail_i           (fail_level),
      .timeout_i        (timeout_level),
      .error_i          (error_level),
      .session_done_i   (session_done),
      .run_start_i      (run_start),
      .missed_i         (missed),
      .int_fault_i      (int_fault),
      .misr_i           (misr_in),
      .pattern_done_i   (pattern_done),
      .start_cmd_o      (start_cmd),
      .abort_cmd_o      (abort_cmd),
      .periodic_o       (periodic),
      .period_o         (period),
      .quiesce_timeout_o(quiesce_timeout),
      .shift_div_o      (shift_div),
      .se_settle_o      (se_settle),
      .capture_o        (capture),
      .chain_len_o      (chain_len),
      .patterns_o       (patterns),
      .seed_o           (seed_cfg),
      .signature_o      (signature_cfg),
      .chain_mask_o     (chain_mask_cfg),
      .cfg_parity_err_o (cfg_parity_err),
      .clear_fail_o     (clear_fail),
      .clear_timeout_o  (clear_timeout),
      .clear_error_o    (clear_error),
      .irq_o            (irq)
  );

  // scan chains of the unit's own small CUT, shift only
  logic [TB_CHAIN_LEN-1:0] chain_q[NUM_CHAINS];

  always_ff @(posedge cut_clk) begin
    for (int i = 0; i < NUM_CHAINS; i++) chain_q[i] <= {chain_q[i][TB_CHAIN_LEN-2:0], scan_in[i]};
  end

  always_comb begin
    for (int i = 0; i < NUM_CHAINS; i++) scan_out[i] = chain_q[i][TB_CHAIN_LEN-1];
  end

  int cut_pulses = 0;
  always @(posedge cut_clk) cut_pulses++;

  // command pulses seen by the controller
  always @(posedge clk) begin
    if (start_cmd) start_pulses <= start_pulses + 1;
    if (abort_cmd) abort_pulses <= abort_pulses + 1;
    if (clear_fail) clear_pulses[0] <= clear_pulses[0] + 1;
    if (clear_timeout) clear_pulses[1] <= clear_pulses[1] + 1;
    if (clear_error) clear_pulses[2] <= clear_pulses[2] + 1;
  end

  // An ideal gate passes the high phase of clk whose enable was set before
  // the rising edge. It is checked between edges, away from the race.
  logic gate_model = 1'b0;
  always @(posedge clk) gate_model = gate_en;
  initial begin
    forever begin
      #1;
      if ($time % 5 != 0 && cut_clk !== (clk & gate_model)) begin
        fail("clock gate", $sformatf("cut_clk %b at %0t, clk %b, enable at the edge %b", cut_clk,
                                     $time, clk, gate_model));
      end
    end
  end

  function automatic void fail(string test, string what);
    failed++;
    if (reported < REPORT_LIMIT) begin
      reported++;
      $display("FAIL %s: %s", test, what);
    end
  endfunction

  function automatic void expect_value(string test, string what, logic [63:0] seen,
                                       logic [63:0] expected);
    if (seen !== expected) fail(test, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // reference PRPG, phase shifter and MISR
  function automatic logic [31:0] prpg_step(logic [31:0] s);
    return {s[30:0], 1'b0} ^ (s[31] ? 32'h0040_0007 : 32'd0);
  endfunction

  function automatic logic [NUM_CHAINS-1:0] phase(logic [31:0] s);
    logic [NUM_CHAINS-1:0] bits;
    for (int i = 0; i < NUM_CHAINS; i++) begin
      bits[i] = s[LB_PHASE_TAPS[i*15+:5]] ^ s[LB_PHASE_TAPS[i*15+5+:5]] ^ s[LB_PHASE_TAPS[i*15+10+:5]];
    end
    return bits;
  endfunction

  function automatic logic [MISR_W-1:0] misr_step(logic [MISR_W-1:0] m, logic [NUM_CHAINS-1:0] word);
    logic [63:0] poly;
    logic [MISR_W-1:0] wide;
    poly = (MISR_W == 64) ? 64'hB000_0000_0000_0001 : 64'h0000_0000_0040_0007;
    wide = '0;
    wide[NUM_CHAINS-1:0] = word;
    return {m[MISR_W-2:0], 1'b0} ^ (m[MISR_W-1] ? poly[MISR_W-1:0] : '0) ^ wide;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    seed = 32'd1;
    load = 1'b0;
    step = 1'b0;
    sample = 1'b0;
    mask = '0;
    clear = 1'b0;
    compact = 1'b0;
    signature = '0;
    gate_en = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b001;
    state = LB_ST_IDLE;
    busy = 1'b0;
    outcome = LB_OUT_NONE;
    fail_level = 1'b0;
    timeout_level = 1'b0;
    error_level = 1'b0;
    session_done = 1'b0;
    run_start = 1'b0;
    missed = 1'b0;
    int_fault = '0;
    misr_in = '0;
    pattern_done = '0;
    cycles(3);
    rst_n = 1'b1;
    cycles(1);
  endtask

  // pattern generator against the reference, random loads and steps
  task automatic test_prpg();
    logic [31:0] model;
    model = 32'd0;
    expect_value("prpg", "scan-in after reset", 64'(scan_in), 64'(phase(model)));
    for (int i = 0; i < 4000; i++) begin
      load = ($urandom_range(0, 99) < 3);
      step = ($urandom_range(0, 99) < 60);
      seed = $urandom();
      if (seed == 0) seed = 32'h8000_0000;
      @(posedge clk);
      if (load) model = seed;
      else if (step) model = prpg_step(model);
      @(negedge clk);
      expect_value("prpg", $sformatf("scan-in, cycle %0d", i), 64'(scan_in), 64'(phase(model)));
    end
    load = 1'b0;
    step = 1'b0;
    // a seed of 1 takes 32 steps to set the top bit and then starts feeding back
    seed = 32'd1;
    load = 1'b1;
    cycles(1);
    load = 1'b0;
    step = 1'b1;
    model = 32'd1;
    for (int i = 0; i < 40; i++) model = prpg_step(model);
    cycles(40);
    step = 1'b0;
    expect_value("prpg", "scan-in after 40 steps of seed 1", 64'(scan_in), 64'(phase(model)));
    if (failed == 0) passed++;
  endtask

  // shift through the gate into the unit CUT, sample on the pulse edge,
  // compact one cycle later, as the sequencer does
  task automatic run_shift(int pulses, int divider, logic [NUM_CHAINS-1:0] chain_mask,
                           logic [31:0] start_seed, bit first_load_compacted,
                           output logic [MISR_W-1:0] expected);
    logic [TB_CHAIN_LEN-1:0] model_chain[NUM_CHAINS];
    logic [NUM_CHAINS-1:0] word;
    logic [31:0] prpg_state;
    int seen_pulses;
    int fails_before;
    fails_before = failed;
    expected = '0;
    mask = chain_mask;
    for (int i = 0; i < NUM_CHAINS; i++) model_chain[i] = chain_q[i];

    // setup: gate off, seed loaded and misr cleared
    gate_en = 1'b0;
    cycles(2);
    seed = start_seed;
    load = 1'b1;
    clear = 1'b1;
    cycles(1);
    load = 1'b0;
    clear = 1'b0;
    prpg_state = start_seed;
    seen_pulses = 0;
    for (int k = 0; k < pulses; k++) begin
      cycles(divider - 1);
      // gate enable and sample in the cycle before the pulse edge
      gate_en = 1'b1;
      sample  = 1'b1;
      @(posedge clk);
      seen_pulses++;
      for (int i = 0; i < NUM_CHAINS; i++) word[i] = model_chain[i][TB_CHAIN_LEN-1];
      if (k >= TB_CHAIN_LEN || first_load_compacted) expected = misr_step(expected, word & ~chain_mask);
      for (int i = 0; i < NUM_CHAINS; i++) begin
        model_chain[i] = {model_chain[i][TB_CHAIN_LEN-2:0], phase(prpg_state)[i]};
      end
      prpg_state = prpg_step(prpg_state);
      @(negedge clk);
      gate_en = 1'b0;
      sample = 1'b0;
      // step after the pulse, compact one cycle after the sample
      step = 1'b1;
      compact = (k >= TB_CHAIN_LEN || first_load_compacted);
      cycles(1);
      step = 1'b0;
      compact = 1'b0;
    end
    cycles(1);
    for (int i = 0; i < NUM_CHAINS; i++) begin
      expect_value("shift", $sformatf("chain %0d contents", i), 64'(chain_q[i]), 64'(model_chain[i]));
    end
    expect_value("shift", "misr", 64'(misr), 64'(expected));
    if (seen_pulses != pulses) fail("shift", "pulse count");
    if (failed == fails_before) passed++;
  endtask

  task automatic test_shift();
    logic [MISR_W-1:0] expected;
    logic [NUM_CHAINS-1:0] chain_mask;
    int fails_before;
    // fill the chains with a known pattern first
    run_shift(TB_CHAIN_LEN, 2, '0, 32'hACE1_2345, 1'b0, expected);
    for (int round = 0; round < 12; round++) begin
      chain_mask = (round % 3 == 0) ? '0 : NUM_CHAINS'(random64());
      run_shift($urandom_range(1, 20), (round % 2 == 0) ? 2 : 16, chain_mask, $urandom() | 32'd1,
                round[0], expected);
      // compare one cycle late, then a wrong signature
      fails_before = failed;
      signature = expected;
      cycles(2);
      if (match !== 1'b1) fail("compare", "match with the right signature");
      @(posedge clk);
      #1;
      signature = expected ^ (MISR_W'(1) << $urandom_range(0, MISR_W - 1));
      #1;
      if (match !== 1'b1) fail("compare", "match is registered, it must lag one cycle");
      @(posedge clk);
      #1;
      if (match !== 1'b0) fail("compare", "match with a wrong signature");
      cycles(1);
      if (failed == fails_before) passed++;
    end
    gate_en = 1'b1;
  endtask

  // the gate passes every clock while enabled and none while disabled,
  // with the enable moved at odd points of the cycle
  task automatic test_gate();
    int start;
    int fails_before;
    fails_before = failed;
    gate_en = 1'b1;
    cycles(1);
    start = cut_pulses;
    cycles(50);
    if (cut_pulses - start != 50) begin
      fail("gate", $sformatf("open gate gave %0d pulses in 50 cycles", cut_pulses - start));
    end
    gate_en = 1'b0;
    cycles(1);
    start = cut_pulses;
    cycles(20);
    if (cut_pulses != start) fail("gate", "closed gate gave pulses");
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      #(1 + $urandom_range(0, 8));
      gate_en = 1'($urandom_range(0, 1));
    end
    gate_en = 1'b1;
    cycles(2);
    if (failed == fails_before) passed++;
  endtask

  // APB transfers
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, bit expect_error,
                           string test, logic [3:0] strb = 4'hF, logic [2:0] prot = 3'b001);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = prot;
    cycles(1);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail(test, $sformatf("write 0x%0h: pready low in the access cycle", addr));
    if (pslverr !== expect_error) begin
      fail(test, $sformatf("write 0x%0h data 0x%0h: pslverr %0b, expected %0b", addr, data, pslverr,
                           expect_error));
    end
    cycles(1);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    cycles(1);
    penable = 1'b1;
    #1;
    if (pready !== 1'b0) fail("apb", $sformatf("read 0x%0h: no wait state", addr));
    cycles(1);
    #1;
    if (pready !== 1'b1) fail("apb", $sformatf("read 0x%0h: pready low after the wait state", addr));
    data  = prdata;
    error = pslverr;
    cycles(1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(string test, logic [11:0] addr, logic [31:0] expected,
                             bit expect_error = 1'b0);
    logic [31:0] data;
    logic error;
    apb_read(addr, data, error);
    if (error !== expect_error) fail(test, $sformatf("read 0x%0h: pslverr %0b", addr, error));
    expect_value(test, $sformatf("read 0x%0h", addr), 64'(data), 64'(expected));
  endtask

  function automatic logic [31:0] mask_lo_bits();
    return (NUM_CHAINS >= 32) ? 32'hFFFF_FFFF : 32'((64'd1 << NUM_CHAINS) - 1);
  endfunction

  task automatic test_reset_values();
    int fails_before;
    fails_before = failed;
    expect_read("reset values", LB_REG_ID, LB_ID_VALUE);
    expect_read("reset values", LB_REG_PARAMS, NUM_CHAINS | (CHAIN_LEN_W << 8) | (PATTERN_W << 16));
    expect_read("reset values", LB_REG_CTRL, 32'd0);
    expect_read("reset values", LB_REG_SHIFT_CFG, 32'h0002_0102);
    expect_read("reset values", LB_REG_CHAIN_LEN, 32'd1);
    expect_read("reset values", LB_REG_PATTERNS, 32'd1);
    expect_read("reset values", LB_REG_SEED, 32'd1);
    expect_read("reset values", LB_REG_SIGNATURE_LO, 32'd0);
    expect_read("reset values", LB_REG_SIGNATURE_HI, 32'd0);
    expect_read("reset values", LB_REG_CHAIN_MASK_LO, 32'd0);
    expect_read("reset values", LB_REG_CHAIN_MASK_HI, 32'd0);
    expect_read("reset values", LB_REG_PERIOD, 32'd0);
    expect_read("reset values", LB_REG_QUIESCE_TIMEOUT, 32'd1024);
    expect_read("reset values", LB_REG_STATUS, 32'd0);
    expect_read("reset values", LB_REG_RUN_COUNT, 32'd0);
    expect_read("reset values", LB_REG_FAIL_COUNT, 32'd0);
    expect_read("reset values", LB_REG_MISSED_COUNT, 32'd0);
    expect_read("reset values", LB_REG_EVENT, 32'd0);
    expect_read("reset values", LB_REG_IRQ_ENABLE, 32'd0);
    expect_read("reset values", LB_REG_INTFAULT, 32'd0);
    expect_read("reset values", 12'h05C, 32'd0, 1'b1);
    expect_read("reset values", 12'h00A, 32'd0, 1'b1);
    expect_value("reset values", "parity error", 64'(cfg_parity_err), 64'd0);
    if (failed == fails_before) passed++;
  endtask

  task automatic test_config_writes();
    int fails_before;
    logic [31:0] value;
    fails_before = failed;

    // accepted values, reserved bits dropped
    apb_write(LB_REG_SHIFT_CFG, 32'hFFF0_F0F0 | 32'h0004_0310, 1'b0, "config");
    expect_read("config", LB_REG_SHIFT_CFG, 32'h0004_0310);
    expect_value("config", "shift_div", 64'(shift_div), 64'd16);
    expect_value("config", "se_settle", 64'(se_settle), 64'd3);
    expect_value("config", "capture", 64'(capture), 64'd4);
    value = $urandom() | 32'd1;
    apb_write(LB_REG_CHAIN_LEN, value, 1'b0, "config");
    expect_read("config", LB_REG_CHAIN_LEN, value & ((32'd1 << CHAIN_LEN_W) - 1));
    apb_write(LB_REG_PATTERNS, 32'hFFFF_FFFF, 1'b0, "config");
    expect_read("config", LB_REG_PATTERNS, (32'd1 << PATTERN_W) - 1);
    expect_value("config", "patterns", 64'(patterns), {32'd0, (32'd1 << PATTERN_W) - 32'd1});
    apb_write(LB_REG_SEED, 32'hDEAD_BEEF, 1'b0, "config");
    expect_value("config", "seed", 64'(seed_cfg), 64'h0000_0000_DEAD_BEEF);
    apb_write(LB_REG_SIGNATURE_LO, 32'h1234_5678, 1'b0, "config");
    apb_write(LB_REG_SIGNATURE_HI, 32'h9ABC_DEF0, NUM_CHAINS != 64, "config");
    expect_read("config", LB_REG_SIGNATURE_LO, 32'h1234_5678);
    expect_read("config", LB_REG_SIGNATURE_HI, (NUM_CHAINS == 64) ? 32'h9ABC_DEF0 : 32'd0);
    expect_value("config", "signature", 64'(signature_cfg),
                 (NUM_CHAINS == 64) ? 64'h9ABC_DEF0_1234_5678 : 64'h1234_5678);
    apb_write(LB_REG_CHAIN_MASK_LO, 32'hA5A5_5A5A, 1'b0, "config");
    apb_write(LB_REG_CHAIN_MASK_HI, 32'h0F0F_F0F0, NUM_CHAINS != 64, "config");
    expect_read("config", LB_REG_CHAIN_MASK_LO, 32'hA5A5_5A5A & mask_lo_bits());
    expect_read("config", LB_REG_CHAIN_MASK_HI, (NUM_CHAINS == 64) ? 32'h0F0F_F0F0 : 32'd0);
    expect_value("config", "chain mask", 64'(chain_mask_cfg),
                 (NUM_CHAINS == 64) ? 64'h0F0F_F0F0_A5A5_5A5A : {32'd0, 32'hA5A5_5A5A & mask_lo_bits()});
    apb_write(LB_REG_PERIOD, 32'h8000_0001, 1'b0, "config");
    expect_read("config", LB_REG_PERIOD, 32'h8000_0001);
    apb_write(LB_REG_QUIESCE_TIMEOUT, 32'hFF00_0000, 1'b0, "config");
    expect_read("config", LB_REG_QUIESCE_TIMEOUT, 32'd0);
    apb_write(LB_REG_QUIESCE_TIMEOUT, 32'h0012_3456, 1'b0, "config");
    expect_value("config", "quiesce timeout", 64'(quiesce_timeout), 64'h12_3456);
    apb_write(LB_REG_CTRL, 32'h4, 1'b0, "config");
    expect_read("config", LB_REG_CTRL, 32'h4);
    expect_value("config", "periodic", 64'(periodic), 64'd1);
    apb_write(LB_REG_CTRL, 32'h0, 1'b0, "config");

    // out of range, refused and unchanged
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_0101, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_0100, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_0111, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_001F, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_0002, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0000_0102, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0005_0102, 1'b1, "range");
    apb_write(LB_REG_SHIFT_CFG, 32'h0007_0102, 1'b1, "range");
    expect_read("range", LB_REG_SHIFT_CFG, 32'h0004_0310);
    apb_write(LB_REG_SHIFT_CFG, 32'h0001_0F02, 1'b0, "range");
    expect_read("range", LB_REG_SHIFT_CFG, 32'h0001_0F02);
    apb_write(LB_REG_CHAIN_LEN, 32'd1 << CHAIN_LEN_W, 1'b1, "range");
    apb_write(LB_REG_PATTERNS, 32'd0, 1'b1, "range");
    apb_write(LB_REG_SEED, 32'd0, 1'b1, "range");
    expect_read("range", LB_REG_PATTERNS, (32'd1 << PATTERN_W) - 1);
    expect_read("range", LB_REG_SEED, 32'hDEAD_BEEF);

    // bus rules
    apb_write(LB_REG_SEED, 32'h1111_1111, 1'b1, "bus rules", 4'h7);
    apb_write(LB_REG_SEED, 32'h1111_1111, 1'b1, "bus rules", 4'hF, 3'b000);
    apb_write(LB_REG_SEED + 12'd2, 32'h1111_1111, 1'b1, "bus rules");
    apb_write(12'h05C, 32'h1111_1111, 1'b1, "bus rules");
    apb_write(12'h800, 32'h1111_1111, 1'b1, "bus rules");
    expect_read("bus rules", LB_REG_SEED, 32'hDEAD_BEEF);
    foreach (read_only_words[i]) apb_write(read_only_words[i], 32'hFFFF_FFFF, 1'b1, "bus rules");
    expect_read("bus rules", LB_REG_ID, LB_ID_VALUE);
    if (failed == fails_before) passed++;
  endtask

  localparam logic [11:0] read_only_words[9] = '{
      LB_REG_ID,
      LB_REG_PARAMS,
      LB_REG_STATUS,
      LB_REG_MISR_LO,
      LB_REG_MISR_HI,
      LB_REG_PATTERN_DONE,
      LB_REG_RUN_COUNT,
      LB_REG_FAIL_COUNT,
      LB_REG_MISSED_COUNT
  };

  localparam logic [11:0] config_words[10] = '{
      LB_REG_SHIFT_CFG,
      LB_REG_CHAIN_LEN,
      LB_REG_PATTERNS,
      LB_REG_SEED,
      LB_REG_SIGNATURE_LO,
      LB_REG_SIGNATURE_HI,
      LB_REG_CHAIN_MASK_LO,
      LB_REG_CHAIN_MASK_HI,
      LB_REG_PERIOD,
      LB_REG_QUIESCE_TIMEOUT
  };

  // configuration is closed while busy and after the lock, commands are not
  task automatic test_closed(bit locked);
    int fails_before;
    int starts;
    int aborts;
    string test;
    fails_before = failed;
    test = locked ? "lock" : "busy";
    foreach (config_words[i]) apb_write(config_words[i], 32'h0001_0103, 1'b1, test);
    expect_read(test, LB_REG_SEED, 32'hDEAD_BEEF);
    expect_read(test, LB_REG_SHIFT_CFG, 32'h0001_0F02);
    starts = start_pulses;
    aborts = abort_pulses;
    apb_write(LB_REG_CTRL, 32'h1 | (locked ? 32'h8 : 32'h0), 1'b0, test);
    apb_write(LB_REG_CTRL, 32'h2, 1'b0, test);
    apb_write(LB_REG_CTRL, 32'h5, 1'b1, test);
    cycles(1);
    expect_value(test, "start pulses", 64'(start_pulses - starts), 64'd1);
    expect_value(test, "abort pulses", 64'(abort_pulses - aborts), 64'd1);
    expect_read(test, LB_REG_CTRL, locked ? 32'h8 : 32'h0);
    apb_write(LB_REG_IRQ_ENABLE, 32'h0, 1'b0, test);
    apb_write(LB_REG_EVENT, 32'h0, 1'b0, test);
    apb_write(LB_REG_INTFAULT, 32'h0, 1'b0, test);
    if (failed == fails_before) passed++;
  endtask

  task automatic test_command_timing();
    int fails_before;
    fails_before = failed;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = LB_REG_CTRL;
    pwdata = 32'h1;
    pstrb = 4'hF;
    pprot = 3'b001;
    @(posedge clk);
    #1;
    if (start_cmd !== 1'b1) fail("command timing", "start pulse missing in the access cycle");
    penable = 1'b1;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (start_cmd !== 1'b0) fail("command timing", "start pulse longer than one cycle");
    cycles(1);
    if (failed == fails_before) passed++;
  endtask

  task automatic test_events();
    int fails_before;
    int clears[3];
    fails_before = failed;
    apb_write(LB_REG_IRQ_ENABLE, 32'hF, 1'b0, "events");
    expect_read("events", LB_REG_IRQ_ENABLE, 32'hF);
    expect_value("events", "irq idle", 64'(irq), 64'd0);

    // done from the controller's pulse, counted fail
    outcome = LB_OUT_FAIL;
    session_done = 1'b1;
    cycles(1);
    session_done = 1'b0;
    #1;
    expect_value("events", "irq one cycle after done", 64'(irq), 64'd0);
    cycles(1);
    expect_value("events", "irq after done", 64'(irq), 64'd1);
    expect_read("events", LB_REG_EVENT, 32'h1);
    expect_read("events", LB_REG_FAIL_COUNT, 32'd1);
    outcome = LB_OUT_PASS;
    session_done = 1'b1;
    cycles(1);
    session_done = 1'b0;
    expect_read("events", LB_REG_FAIL_COUNT, 32'd1);
    apb_write(LB_REG_EVENT, 32'h1, 1'b0, "events");
    cycles(1);
    expect_read("events", LB_REG_EVENT, 32'h0);
    expect_value("events", "irq after clear", 64'(irq), 64'd0);

    // levels from the controller, clears sent back
    fail_level = 1'b1;
    error_level = 1'b1;
    cycles(2);
    expect_read("events", LB_REG_EVENT, 32'hA);
    expect_value("events", "irq on levels", 64'(irq), 64'd1);
    apb_write(LB_REG_IRQ_ENABLE, 32'h1, 1'b0, "events");
    cycles(1);
    expect_value("events", "irq masked", 64'(irq), 64'd0);
    clears = clear_pulses;
    apb_write(LB_REG_EVENT, 32'hE, 1'b0, "events");
    cycles(1);
    expect_value("events", "fail clears", 64'(clear_pulses[0] - clears[0]), 64'd1);
    expect_value("events", "timeout clears", 64'(clear_pulses[1] - clears[1]), 64'd1);
    expect_value("events", "error clears", 64'(clear_pulses[2] - clears[2]), 64'd1);
    fail_level = 1'b0;
    error_level = 1'b0;

    // a done and its clear on the same edge leave it set
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = LB_REG_EVENT;
    pwdata = 32'h1;
    pstrb = 4'hF;
    @(posedge clk);
    #1;
    session_done = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    #1;
    session_done = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    cycles(1);
    expect_read("events", LB_REG_EVENT, 32'h1);
    apb_write(LB_REG_EVENT, 32'h1, 1'b0, "events");

    // sticky internal faults
    int_fault = 4'b0101;
    cycles(1);
    int_fault = 4'b0000;
    expect_read("events", LB_REG_INTFAULT, 32'h5);
    apb_write(LB_REG_INTFAULT, 32'h4, 1'b0, "events");
    expect_read("events", LB_REG_INTFAULT, 32'h1);
    apb_write(LB_REG_INTFAULT, 32'hF, 1'b0, "events");
    expect_read("events", LB_REG_INTFAULT, 32'h0);
    apb_write(LB_REG_IRQ_ENABLE, 32'h0, 1'b0, "events");
    if (failed == fails_before) passed++;
  endtask

  task automatic test_status();
    int fails_before;
    fails_before = failed;
    state = LB_ST_COMPARE;
    busy = 1'b1;
    outcome = LB_OUT_ABORTED;
    misr_in = MISR_W'(random64());
    pattern_done = PATTERN_W'($urandom());
    expect_read("status", LB_REG_STATUS, 32'h0000_0414);
    expect_read("status", LB_REG_MISR_LO, misr_in[31:0]);
    expect_read("status", LB_REG_MISR_HI, (MISR_W == 64) ? misr_in[MISR_W-1:MISR_W-32] : 32'd0);
    expect_read("status", LB_REG_PATTERN_DONE, 32'(pattern_done));
    state = LB_ST_IDLE;
    busy = 1'b0;
    outcome = LB_OUT_NONE;
    if (failed == fails_before) passed++;
  endtask

  task automatic test_counters();
    int fails_before;
    fails_before = failed;
    run_start = 1'b1;
    missed = 1'b1;
    cycles(100);
    missed = 1'b0;
    expect_read("counters", LB_REG_MISSED_COUNT, 32'd100);
    cycles(65535 - 100 - 4);
    expect_read("counters", LB_REG_RUN_COUNT, 32'hFFFF);
    cycles(10);
    run_start = 1'b0;
    expect_read("counters", LB_REG_RUN_COUNT, 32'hFFFF);
    expect_read("counters", LB_REG_MISSED_COUNT, 32'd100);
    if (failed == fails_before) passed++;
  endtask

  // upsets of configuration words raise the parity error
  task automatic test_parity();
    int fails_before;
    fails_before = failed;
    expect_value("parity", "clean", 64'(cfg_parity_err), 64'd0);
    force u_regs.seed_q[7] = ~u_regs.seed_q[7];
    cycles(1);
    release u_regs.seed_q[7];
    cycles(1);
    expect_value("parity", "seed upset", 64'(cfg_parity_err), 64'd1);
    cycles(5);
    expect_value("parity", "seed upset held", 64'(cfg_parity_err), 64'd1);
    force u_regs.seed_q[7] = ~u_regs.seed_q[7];
    cycles(1);
    release u_regs.seed_q[7];
    cycles(2);
    expect_value("parity", "seed restored", 64'(cfg_parity_err), 64'd0);
    force u_regs.lock_q = 1'b1;
    cycles(1);
    release u_regs.lock_q;
    cycles(1);
    expect_value("parity", "lock upset", 64'(cfg_parity_err), 64'd1);
    force u_regs.lock_q = 1'b0;
    cycles(1);
    release u_regs.lock_q;
    cycles(1);
    force u_regs.chain_len_q[0] = ~u_regs.chain_len_q[0];
    cycles(1);
    release u_regs.chain_len_q[0];
    cycles(1);
    expect_value("parity", "chain length upset", 64'(cfg_parity_err), 64'd1);
    apb_write(LB_REG_CHAIN_LEN, 32'd5, 1'b0, "parity");
    cycles(1);
    expect_value("parity", "chain length rewritten", 64'(cfg_parity_err), 64'd0);
    if (failed == fails_before) passed++;
  endtask

  task automatic test_reset_pready();
    int fails_before;
    fails_before = failed;
    rst_n = 1'b0;
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = LB_REG_ID;
    for (int i = 0; i < 5; i++) begin
      cycles(1);
      if (pready !== 1'b0) fail("reset", "pready high in reset");
    end
    psel = 1'b0;
    rst_n = 1'b1;
    cycles(1);
    if (failed == fails_before) passed++;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    reported = 0;
    start_pulses = 0;
    abort_pulses = 0;
    clear_pulses = '{0, 0, 0};
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    void'($urandom(run_seed));
    $display("jf_lbist_data_tb: NUM_CHAINS %0d, CHAIN_LEN_W %0d, PATTERN_W %0d", NUM_CHAINS,
             CHAIN_LEN_W, PATTERN_W);
    reset_all();
    test_prpg();
    test_gate();
    test_shift();
    test_reset_values();
    test_config_writes();
    busy = 1'b1;
    test_closed(1'b0);
    busy = 1'b0;
    test_command_timing();
    test_events();
    test_status();
    test_parity();
    apb_write(LB_REG_CTRL, 32'h8, 1'b0, "lock");
    expect_read("lock", LB_REG_STATUS, 32'h0000_1000);
    test_closed(1'b1);
    test_counters();
    test_reset_pready();
    expect_read("reset", LB_REG_CTRL, 32'h0);
    $display("jf_lbist_data_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "jf_lbist_data_tb failed");
    $finish;
  end

endmodule
