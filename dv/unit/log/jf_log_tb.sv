// reference model, written from the event log rules of the specification
class jf_log_model #(
    int NUM_FAULTS = 256,
    int LOG_DEPTH  = 32
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int COUNT_W = 7;
  localparam int REPORT_LIMIT = 8;
  localparam logic [CODE_W-1:0] INTERNAL_CODE = {1'b0, SEV_FATAL};

  typedef logic [NUM_SLOTS*CODE_W-1:0] slot_codes_t;
  typedef logic [NUM_SLOTS-1:0] slot_bits_t;

  typedef struct packed {
    slot_codes_t code;
    slot_bits_t left;
    logic [TS_W-1:0] ts;
  } vector_t;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [SEV_W-1:0] sev;
    logic esc;
    logic [TS_W-1:0] ts;
  } entry_t;

  vector_t queue[$];
  entry_t fifo[$];
  entry_t popped[$];
  logic [TS_W-1:0] ts;
  logic [NUM_INT-1:0] internal_prev;
  int unsigned pipe[3];
  logic [OVF_W-1:0] overflow;
  logic grew;
  logic ff_valid;
  logic [INDEX_W-1:0] ff_index;
  logic [CODE_W-1:0] ff_code;
  logic [TS_W-1:0] ff_ts;
  logic expect_parity;
  logic expect_vote;

  // statistics
  int unsigned occurrences;
  int unsigned counted;
  int unsigned written;
  int unsigned arrival_drops;
  int unsigned head_drops;
  int errors;

  function new();
    reset('0);
  endfunction

  // ts_start is the count in the cycle before edge 0
  function void reset(logic [TS_W-1:0] ts_start);
    queue.delete();
    fifo.delete();
    popped.delete();
    ts = ts_start;
    internal_prev = '0;
    pipe = '{0, 0, 0};
    overflow = '0;
    grew = 1'b0;
    ff_valid = 1'b0;
    ff_index = '0;
    ff_code = '0;
    ff_ts = '0;
    expect_parity = 1'b0;
    expect_vote = 1'b0;
    occurrences = 0;
    counted = 0;
    written = 0;
    arrival_drops = 0;
    head_drops = 0;
    errors = 0;
  endfunction

  function int lowest(slot_bits_t bits);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (bits[slot]) return slot;
    end
    return -1;
  endfunction

  function bit pipe_empty();
    return pipe[0] == 0 && pipe[1] == 0 && pipe[2] == 0;
  endfunction

  // one edge: the state of cycle t and the inputs of cycle t give cycle t+1
  function void step(logic [NUM_FAULTS*CODE_W-1:0] code, logic [NUM_INT-1:0] internal, logic pop,
                     logic ff_clear, logic overflow_clear);
    slot_codes_t codes;
    slot_bits_t occ;
    logic [NUM_INT-1:0] rise;
    int fifo_held;
    int queue_held;
    int unsigned lost;
    int unsigned landing;
    logic [OVF_W:0] sum;

    // occurrence vector of cycle t
    rise = internal & ~internal_prev;
    codes = '0;
    codes[NUM_FAULTS*CODE_W-1:0] = code;
    for (int source = 0; source < NUM_INT; source++) begin
      if (rise[source]) codes[(NUM_FAULTS+source)*CODE_W+:CODE_W] = INTERNAL_CODE;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      occ[slot] = codes[slot*CODE_W+:CODE_W] != '0;
    end
    occurrences += $countones(occ);

    fifo_held = fifo.size();
    queue_held = queue.size();
    lost = 0;

    // drain
    if (queue_held > 0) begin
      if (fifo_held == LOG_DEPTH) begin
        lost += $countones(queue[0].left);
        head_drops++;
        void'(queue.pop_front());
      end else begin
        int slot;
        entry_t entry;
        slot = lowest(queue[0].left);
        entry.index = INDEX_W'(slot);
        entry.sev = queue[0].code[slot*CODE_W+:SEV_W];
        entry.esc = queue[0].code[slot*CODE_W+CODE_ESC_BIT];
        entry.ts = queue[0].ts;
        fifo.push_back(entry);
        written++;
        queue[0].left[slot] = 1'b0;
        if (queue[0].left == '0) void'(queue.pop_front());
      end
    end

    // arrival
    if (occ != '0) begin
      if (queue_held < 2) begin
        vector_t vector;
        vector.code = codes;
        vector.left = occ;
        vector.ts   = ts;
        queue.push_back(vector);
      end else begin
        lost += $countones(occ);
        arrival_drops++;
      end
    end

    // pop
    if (pop && fifo_held > 0) popped.push_back(fifo.pop_front());

    // overflow count, added three edges later
    counted += lost;
    landing = pipe[2];
    pipe[2] = pipe[1];
    pipe[1] = pipe[0];
    pipe[0] = lost;
    sum = {1'b0, overflow} + (OVF_W + 1)'(landing);
    if (overflow_clear) overflow = OVF_W'(landing);
    else overflow = sum[OVF_W] ? '1 : sum[OVF_W-1:0];
    grew = landing != 0;

    // first fault
    if ((!ff_valid || ff_clear) && occ != '0) begin
      int slot;
      slot = lowest(occ);
      ff_valid = 1'b1;
      ff_index = INDEX_W'(slot);
      ff_code = codes[slot*CODE_W+:CODE_W];
      ff_ts = ts;
    end else if (ff_clear) begin
      ff_valid = 1'b0;
      ff_index = '0;
      ff_code = '0;
      ff_ts = '0;
    end

    internal_prev = internal;
    ts = ts + 1'b1;
  endfunction

  function void mismatch(string name, logic [TS_W-1:0] got, logic [TS_W-1:0] want);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("  %0t: %s is 0x%0h, expected 0x%0h", $time, name, got, want);
    end
  endfunction

  function void check(logic [COUNT_W-1:0] count, logic head_valid, logic [INDEX_W-1:0] head_index,
                      logic [SEV_W-1:0] head_sev, logic head_esc, logic [TS_W-1:0] head_ts,
                      logic [OVF_W-1:0] overflow_count, logic overflow_grew, logic first_valid,
                      logic [INDEX_W-1:0] first_index, logic [SEV_W-1:0] first_sev, logic first_esc,
                      logic [TS_W-1:0] first_ts, logic parity_err, logic vote_err);
    entry_t head;
    head = fifo.size() > 0 ? fifo[0] : '0;
    if (count !== COUNT_W'(fifo.size())) mismatch("count_o", TS_W'(count), TS_W'(fifo.size()));
    if (head_valid !== (fifo.size() > 0))
      mismatch("head_valid_o", TS_W'(head_valid), TS_W'(fifo.size() > 0));
    if (head_index !== head.index) mismatch("head_index_o", TS_W'(head_index), TS_W'(head.index));
    if (head_sev !== head.sev) mismatch("head_sev_o", TS_W'(head_sev), TS_W'(head.sev));
    if (head_esc !== head.esc) mismatch("head_esc_o", TS_W'(head_esc), TS_W'(head.esc));
    if (head_ts !== head.ts) mismatch("head_ts_o", head_ts, head.ts);
    if (overflow_count !== overflow) mismatch("overflow_o", TS_W'(overflow_count), TS_W'(overflow));
    if (overflow_grew !== grew) mismatch("overflow_grew_o", TS_W'(overflow_grew), TS_W'(grew));
    if (first_valid !== ff_valid) mismatch("ff_valid_o", TS_W'(first_valid), TS_W'(ff_valid));
    if (first_index !== ff_index) mismatch("ff_index_o", TS_W'(first_index), TS_W'(ff_index));
    if (first_sev !== ff_code[SEV_W-1:0])
      mismatch("ff_sev_o", TS_W'(first_sev), TS_W'(ff_code[SEV_W-1:0]));
    if (first_esc !== ff_code[CODE_ESC_BIT])
      mismatch("ff_esc_o", TS_W'(first_esc), TS_W'(ff_code[CODE_ESC_BIT]));
    if (first_ts !== ff_ts) mismatch("ff_ts_o", first_ts, ff_ts);
    if (parity_err !== expect_parity)
      mismatch("parity_err_o", TS_W'(parity_err), TS_W'(expect_parity));
    if (vote_err !== expect_vote) mismatch("vote_err_o", TS_W'(vote_err), TS_W'(expect_vote));
  endfunction

endclass

// random occurrence vectors on a fixed seed
class jf_log_stimulus #(
    int NUM_FAULTS = 256
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  int unsigned seed;

  function new(int unsigned start_seed);
    seed = start_seed;
  endfunction

  function int unsigned below(int unsigned limit);
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed % limit;
  endfunction

  // only the codes the classifier can produce
  function logic [CODE_W-1:0] code();
    case (below(
        5
    ))
      0: return 3'b001;
      1: return 3'b010;
      2: return 3'b011;
      3: return 3'b110;
      default: return 3'b111;
    endcase
  endfunction

  // about density occurrences
  function logic [NUM_FAULTS*CODE_W-1:0] vector(int unsigned density);
    logic [NUM_FAULTS*CODE_W-1:0] codes;
    codes = '0;
    for (int fault = 0; fault < NUM_FAULTS; fault++) begin
      if (below(NUM_FAULTS) < density) codes[fault*CODE_W+:CODE_W] = code();
    end
    return codes;
  endfunction

endclass

module jf_log_tb;

  parameter int NUM_FAULTS = 256;
  parameter int LOG_DEPTH = 32;

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam int COUNT_W = 7;
  localparam int WORD_W = INDEX_W + SEV_W + 1 + TS_W + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_FAULTS*CODE_W-1:0] code_i;
  logic [NUM_INT-1:0] internal_i;
  logic pop_i;
  logic ff_clear_i;
  logic overflow_clear_i;
  logic [COUNT_W-1:0] count_o;
  logic head_valid_o;
  logic [INDEX_W-1:0] head_index_o;
  logic [SEV_W-1:0] head_sev_o;
  logic head_esc_o;
  logic [TS_W-1:0] head_ts_o;
  logic [OVF_W-1:0] overflow_o;
  logic overflow_grew_o;
  logic ff_valid_o;
  logic [INDEX_W-1:0] ff_index_o;
  logic [SEV_W-1:0] ff_sev_o;
  logic ff_esc_o;
  logic [TS_W-1:0] ff_ts_o;
  logic parity_err_o;
  logic vote_err_o;

  jf_log #(
      .NUM_FAULTS(NUM_FAULTS),
      .LOG_DEPTH (LOG_DEPTH)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .code_i          (code_i),
      .internal_i      (internal_i),
      .pop_i           (pop_i),
      .ff_clear_i      (ff_clear_i),
      .overflow_clear_i(overflow_clear_i),
      .count_o         (count_o),
      .head_valid_o    (head_valid_o),
      .head_index_o    (head_index_o),
      .head_sev_o      (head_sev_o),
      .head_esc_o      (head_esc_o),
      .head_ts_o       (head_ts_o),
      .overflow_o      (overflow_o),
      .overflow_grew_o (overflow_grew_o),
      .ff_valid_o      (ff_valid_o),
      .ff_index_o      (ff_index_o),
      .ff_sev_o        (ff_sev_o),
      .ff_esc_o        (ff_esc_o),
      .ff_ts_o         (ff_ts_o),
      .parity_err_o    (parity_err_o),
      .vote_err_o      (vote_err_o)
  );

  always #5 clk = ~clk;

  jf_log_model #(NUM_FAULTS, LOG_DEPTH) model = new();
  jf_log_stimulus #(NUM_FAULTS) stimulus = new(32'h1f2e_3d4c ^ NUM_FAULTS ^ (LOG_DEPTH << 16));

  // stimulus of the current cycle
  logic [NUM_FAULTS*CODE_W-1:0] stim_code;
  logic [NUM_INT-1:0] stim_internal;
  logic stim_pop;
  logic stim_ff_clear;
  logic stim_overflow_clear;

  int passed;
  int failed;

  function automatic void quiet();
    stim_code = '0;
    stim_internal = '0;
    stim_pop = 1'b0;
    stim_ff_clear = 1'b0;
    stim_overflow_clear = 1'b0;
  endfunction

  function automatic void set_code(int fault, logic [CODE_W-1:0] code);
    stim_code[fault*CODE_W+:CODE_W] = code;
  endfunction

  function automatic void error(string text);
    $display("  %s", text);
    model.errors++;
  endfunction

  // drive this cycle, step the model, check the next cycle
  task automatic step();
    code_i = stim_code;
    internal_i = stim_internal;
    pop_i = stim_pop;
    ff_clear_i = stim_ff_clear;
    overflow_clear_i = stim_overflow_clear;
    model.step(stim_code, stim_internal, stim_pop, stim_ff_clear, stim_overflow_clear);
    @(negedge clk);
    model.check(count_o, head_valid_o, head_index_o, head_sev_o, head_esc_o, head_ts_o, overflow_o,
                overflow_grew_o, ff_valid_o, ff_index_o, ff_sev_o, ff_esc_o, ff_ts_o, parity_err_o,
                vote_err_o);
  endtask

  task automatic idle(int cycles);
    quiet();
    repeat (cycles) step();
  endtask

  // reset, optionally loading the timestamp copies in the cycle before edge 0
  task automatic start(logic deposit = 1'b0, logic [TS_W-1:0] deposit_value = '0);
    rst_n = 1'b0;
    quiet();
    code_i = '0;
    internal_i = '0;
    pop_i = 1'b0;
    ff_clear_i = 1'b0;
    overflow_clear_i = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (deposit) begin
      dut.u_ts_a.count_q = deposit_value;
      dut.u_ts_b.count_q = deposit_value;
      dut.u_ts_c.count_q = deposit_value;
      model.reset(deposit_value);
    end else begin
      // t - 3 in cycle t
      model.reset(TS_W'(-4));
    end
    step();
  endtask

  // pop everything and let the overflow pipeline settle
  task automatic drain();
    int guard;
    quiet();
    guard = 0;
    while ((model.fifo.size() > 0 || model.queue.size() > 0 || !model.pipe_empty()) &&
           guard < 4 * NUM_SLOTS + 100) begin
      stim_pop = 1'b1;
      step();
      guard++;
    end
    idle(4);
  endtask

  task automatic finish_test(string name);
    if (model.fifo.size() > 0 || model.queue.size() > 0 || !model.pipe_empty()) drain();
    if (model.occurrences != model.written + model.counted) begin
      error($sformatf(
            "model lost occurrences: %0d in, %0d written, %0d counted",
            model.occurrences,
            model.written,
            model.counted
            ));
    end
    if (model.errors == 0) begin
      passed++;
      $display("PASS %s (%0d in, %0d written, %0d counted)", name, model.occurrences,
               model.written, model.counted);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", name, model.errors);
    end
  endtask

  // tests

  task automatic test_single();
    start();
    idle(3);
    set_code(0, 3'b011);
    step();
    quiet();
    set_code(NUM_FAULTS - 1, 3'b001);
    step();
    quiet();
    stim_internal[INT_LOG_PARITY] = 1'b1;
    repeat (5) step();
    quiet();
    set_code(5, 3'b110);
    set_code(3, 3'b111);
    step();
    idle(6);
    stim_pop = 1'b1;
    repeat (3) step();
    // a pop of an empty log is ignored
    idle(3);
    stim_pop = 1'b1;
    repeat (4) step();
    finish_test("single occurrences");
  endtask

  task automatic test_all_lines();
    start();
    idle(2);
    for (int fault = 0; fault < NUM_FAULTS; fault++) set_code(fault, stimulus.code());
    stim_internal = '1;
    step();
    quiet();
    stim_internal = '1;
    repeat (NUM_SLOTS + 8) step();
    if (model.fifo.size() != LOG_DEPTH || model.counted != NUM_SLOTS - LOG_DEPTH) begin
      error($sformatf("all lines: %0d logged, %0d counted", model.fifo.size(), model.counted));
    end
    finish_test("all lines rising on one cycle");
  endtask

  task automatic test_bursts();
    start();
    for (int cycle = 0; cycle < 40; cycle++) begin
      quiet();
      stim_code = stimulus.vector(cycle % 3 == 0 ? NUM_FAULTS / 4 : 2);
      step();
    end
    idle(LOG_DEPTH);
    for (int cycle = 0; cycle < 30; cycle++) begin
      quiet();
      stim_code = stimulus.vector(1 + cycle % 4);
      stim_pop  = 1'b1;
      step();
    end
    finish_test("bursts on consecutive cycles");
  endtask

  task automatic test_pops_during_bursts();
    start();
    for (int cycle = 0; cycle < 400; cycle++) begin
      quiet();
      stim_code = stimulus.vector(stimulus.below(4) == 0 ? 6 : 1);
      stim_pop  = stimulus.below(2) == 0;
      step();
    end
    finish_test("pops during bursts");
  endtask

  task automatic test_full_pop();
    start();
    // fill the FIFO with one occurrence a cycle
    while (model.fifo.size() < LOG_DEPTH) begin
      quiet();
      set_code(stimulus.below(NUM_FAULTS), stimulus.code());
      step();
    end
    // pops on every edge while arrivals keep the queue busy
    for (int cycle = 0; cycle < 3 * LOG_DEPTH; cycle++) begin
      quiet();
      set_code(stimulus.below(NUM_FAULTS), stimulus.code());
      set_code(stimulus.below(NUM_FAULTS), stimulus.code());
      stim_pop = 1'b1;
      step();
    end
    // and on every second edge
    for (int cycle = 0; cycle < 3 * LOG_DEPTH; cycle++) begin
      quiet();
      set_code(stimulus.below(NUM_FAULTS), stimulus.code());
      stim_pop = cycle % 2 == 0;
      step();
    end
    if (model.head_drops == 0) error("full FIFO never met a queued vector");
    finish_test("FIFO full with pops on the same edge");
  endtask

  task automatic test_queue_full();
    start();
    quiet();
    for (int fault = 0; fault < 12 && fault < NUM_FAULTS; fault++) set_code(fault, 3'b010);
    step();
    quiet();
    set_code(1, 3'b001);
    set_code(NUM_FAULTS - 2, 3'b011);
    step();
    // the queue holds two vectors, these find it full
    quiet();
    set_code(2, 3'b011);
    set_code(7, 3'b110);
    step();
    quiet();
    stim_internal[INT_VOTE] = 1'b1;
    step();
    idle(20);
    if (model.arrival_drops != 2) begin
      error($sformatf("expected two vectors to meet a full queue, saw %0d", model.arrival_drops));
    end
    finish_test("arrival with a full queue");
  endtask

  task automatic test_overflow_clear();
    int collisions;
    int plain;
    start();
    collisions = 0;
    plain = 0;
    for (int cycle = 0; cycle < 200; cycle++) begin
      quiet();
      if (cycle % 25 < 20) stim_code = stimulus.vector(stimulus.below(3) == 0 ? 20 : 2);
      if (model.pipe[2] != 0 && stimulus.below(3) == 0) begin
        stim_overflow_clear = 1'b1;
        collisions++;
      end else if (model.pipe[2] == 0 && stimulus.below(2) == 0) begin
        stim_overflow_clear = 1'b1;
        plain++;
      end
      stim_pop = stimulus.below(6) == 0;
      step();
    end
    // saturation just below 2^32
    dut.u_overflow.count_q = 32'hFFFF_FFF0;
    dut.u_overflow.count_par_q = ^{32'hFFFF_FFF0, dut.u_overflow.grew_q};
    model.overflow = 32'hFFFF_FFF0;
    for (int cycle = 0; cycle < 40; cycle++) begin
      quiet();
      stim_code = stimulus.vector(4);
      step();
    end
    if (model.overflow != '1) error($sformatf("overflow did not saturate: 0x%0h", model.overflow));
    // a clear meeting an addition while saturated
    for (int cycle = 0; cycle < 20; cycle++) begin
      quiet();
      stim_code = stimulus.vector(4);
      if (model.pipe[2] != 0 && model.overflow == '1) begin
        stim_overflow_clear = 1'b1;
        collisions++;
      end
      step();
    end
    if (collisions < 3 || plain < 3) begin
      error($sformatf("too few clears: %0d collisions, %0d plain", collisions, plain));
    end
    finish_test("overflow clear collisions");
  endtask

  task automatic test_first_fault();
    start();
    idle(2);
    // first capture, later ones ignored
    set_code(9, 3'b010);
    set_code(4, 3'b110);
    step();
    quiet();
    set_code(1, 3'b011);
    step();
    idle(2);
    // a clear with no occurrence
    stim_ff_clear = 1'b1;
    step();
    idle(2);
    // a clear meeting an occurrence, the occurrence is captured
    set_code(NUM_FAULTS - 1, 3'b111);
    set_code(NUM_FAULTS / 2, 3'b001);
    stim_ff_clear = 1'b1;
    step();
    quiet();
    // a clear meeting internal faults only
    stim_internal[INT_PAIR_PARITY] = 1'b1;
    stim_internal[INT_VOTE] = 1'b1;
    stim_ff_clear = 1'b1;
    step();
    quiet();
    stim_internal = '1;
    stim_ff_clear = 1'b1;
    step();
    idle(3);
    for (int cycle = 0; cycle < 200; cycle++) begin
      quiet();
      if (stimulus.below(4) == 0) stim_code = stimulus.vector(2);
      stim_ff_clear = stimulus.below(5) == 0;
      stim_pop = stimulus.below(2) == 0;
      step();
    end
    finish_test("first-fault capture and clear");
  endtask

  task automatic test_internal();
    logic [NUM_INT-1:0] level;
    start();
    // a source high in cycle 0 rises there
    stim_internal[INT_MISMATCH] = 1'b1;
    step();
    level = stim_internal;
    for (int cycle = 0; cycle < 300; cycle++) begin
      quiet();
      for (int source = 0; source < NUM_INT; source++) begin
        if (stimulus.below(6) == 0) level[source] = ~level[source];
      end
      stim_internal = level;
      if (stimulus.below(3) == 0) stim_code = stimulus.vector(2);
      stim_pop = stimulus.below(2) == 0;
      step();
    end
    finish_test("internal-fault rising edges");
  endtask

  // timestamps across a carry, the counter loaded in the cycle before edge 0
  task automatic test_ts_deposit(string name, logic [TS_W-1:0] value);
    start(1'b1, value);
    for (int cycle = 0; cycle < 40; cycle++) begin
      quiet();
      set_code(cycle % NUM_FAULTS, stimulus.code());
      if (cycle % 3 == 0) set_code((cycle * 7 + 3) % NUM_FAULTS, stimulus.code());
      stim_pop = cycle > LOG_DEPTH / 2;
      step();
    end
    finish_test(name);
  endtask

  // the same fault twice, the second escalated, and a third that finds the queue full
  task automatic test_escalated_queue();
    jf_log_model #(NUM_FAULTS, LOG_DEPTH)::entry_t seen[$];
    logic [TS_W-1:0] first_ts;
    int target;
    start();
    target = NUM_FAULTS - 3;
    for (int fault = 0; fault < 16; fault++) set_code(fault, 3'b001);
    set_code(target, 3'b001);
    stim_pop = 1'b1;
    first_ts = model.ts;
    step();
    quiet();
    stim_pop = 1'b1;
    step();
    set_code(target, 3'b110);
    step();
    set_code(target, 3'b111);
    step();
    quiet();
    stim_pop = 1'b1;
    repeat (30) step();
    drain();
    foreach (model.popped[position]) begin
      if (model.popped[position].index == INDEX_W'(target)) seen.push_back(model.popped[position]);
    end
    if (seen.size() != 2 || {seen[0].esc, seen[0].sev} != 3'b001 || seen[0].ts != first_ts ||
        {seen[1].esc, seen[1].sev} != 3'b110 || seen[1].ts != first_ts + 2 ||
        model.arrival_drops != 1) begin
      error("escalated code did not travel with its queue entry");
    end
    finish_test("escalated codes queued while the queue is full");
  endtask

  task automatic test_random(int unsigned cycles);
    start();
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      int unsigned mode;
      quiet();
      mode = (cycle / 200) % 4;
      case (mode)
        0: if (stimulus.below(3) == 0) stim_code = stimulus.vector(1);
        1: stim_code = stimulus.vector(3);
        2: if (stimulus.below(10) == 0) stim_code = stimulus.vector(NUM_FAULTS / 2);
        default: if (stimulus.below(2) == 0) stim_code = stimulus.vector(1);
      endcase
      if (stimulus.below(20) == 0) stim_internal[stimulus.below(NUM_INT)] = 1'b1;
      stim_pop = stimulus.below(mode == 3 ? 1 : 3) == 0;
      stim_ff_clear = stimulus.below(30) == 0;
      stim_overflow_clear = stimulus.below(40) == 0;
      step();
    end
    finish_test("random traffic");
  endtask

  // a single upset copy of the timestamp is outvoted and flagged for one cycle
  task automatic test_vote();
    start();
    $assertoff(0, dut.u_log_checker);
    for (int cycle = 0; cycle < 20; cycle++) begin
      quiet();
      stim_code = stimulus.vector(1);
      stim_pop  = 1'b1;
      if (cycle == 10) dut.u_ts_b.count_q = dut.u_ts_b.count_q ^ 64'h0000_0001_0000_0100;
      model.expect_vote = cycle == 10;
      step();
    end
    model.expect_vote = 1'b0;
    finish_test("timestamp vote");
    $asserton(0, dut.u_log_checker);
  endtask

  // parity of the log head and of the queue head, checked on read
  task automatic test_parity();
    start();
    $assertoff(0, dut.u_log_checker);
    set_code(2, 3'b011);
    set_code(5, 3'b001);
    step();
    idle(4);
    dut.u_fifo.head_q[WORD_W-1] = ~dut.u_fifo.head_q[WORD_W-1];
    model.expect_parity = 1'b1;
    idle(3);
    stim_pop = 1'b1;
    step();
    model.expect_parity = 1'b0;
    idle(3);
    for (int fault = 0; fault < 12; fault++) set_code(fault, 3'b010);
    step();
    quiet();
    step();
    dut.u_queue.head_par_q[0] = ~dut.u_queue.head_par_q[0];
    model.expect_parity = 1'b1;
    // flagged while the vector is the queue head
    while (model.queue.size() > 0) step();
    model.expect_parity = 1'b0;
    step();
    finish_test("parity upsets");
    $asserton(0, dut.u_log_checker);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    $display("jf_log_tb: NUM_FAULTS %0d, LOG_DEPTH %0d", NUM_FAULTS, LOG_DEPTH);
    test_single();
    test_all_lines();
    test_bursts();
    test_pops_during_bursts();
    test_full_pop();
    test_queue_full();
    test_overflow_clear();
    test_first_fault();
    test_internal();
    test_ts_deposit("timestamp across the 32-bit carry", 64'h0000_0000_FFFF_FFF9);
    test_ts_deposit("timestamp across the 64-bit wrap", 64'hFFFF_FFFF_FFFF_FFF9);
    test_escalated_queue();
    test_random(4000);
    test_vote();
    test_parity();
    $display("jf_log_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "jf_log_tb failed");
    $finish;
  end

endmodule
