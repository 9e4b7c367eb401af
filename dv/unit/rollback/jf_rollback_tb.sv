module jf_rollback_tb #(
    parameter int NUM_PAIRS = 8
);

  localparam int MAX_PAIRS = 8;

  // pair states
  localparam bit [2:0] ACTIVE = 3'd0;
  localparam bit [2:0] RB_WAIT = 3'd1;
  localparam bit [2:0] RB_REQ = 3'd2;
  localparam bit [2:0] RB_DROP = 3'd3;
  localparam bit [2:0] OBSERVE = 3'd4;
  localparam bit [2:0] ISOLATED = 3'd5;
  localparam bit [2:0] FAILED = 3'd6;

  // global states
  localparam bit [2:0] NORMAL = 3'd0;
  localparam bit [2:0] ROLLBACK = 3'd1;
  localparam bit [2:0] DEGRADED = 3'd2;
  localparam bit [2:0] DEGRADED_ROLLBACK = 3'd3;
  localparam bit [2:0] SAFE_FAILURE = 3'd4;

  typedef bit [MAX_PAIRS-1:0] pair_bits_t;

  // cycle model of the sequencers, step() applies one edge to the values of
  // the cycle before it, row by row as the table of the sequencer reads
  class rollback_model;
    int       pairs;
    bit [2:0] state          [MAX_PAIRS];
    int       attempt        [MAX_PAIRS];
    bit       recur          [MAX_PAIRS];
    int       ht             [MAX_PAIRS];
    int       wt             [MAX_PAIRS];
    bit       req            [MAX_PAIRS];
    bit       isolate        [MAX_PAIRS];
    bit       done_event;
    bit       isolated_event;
    bit       parity_event;
    int       hits[string];

    function new(int count);
      pairs = count;
      reset();
    endfunction

    function void reset();
      for (int p = 0; p < MAX_PAIRS; p++) begin
        state[p]   = ACTIVE;
        attempt[p] = 0;
        recur[p]   = 0;
        ht[p]      = 0;
        wt[p]      = 0;
        req[p]     = 0;
        isolate[p] = 0;
      end
      done_event     = 0;
      isolated_event = 0;
      parity_event   = 0;
    endfunction

    function void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    function void start(int p, bit ack);
      recur[p] = 0;
      ht[p]    = 1;
      if (ack) begin
        state[p] = RB_WAIT;
        req[p]   = 0;
        hit("start_wait");
      end else begin
        state[p] = RB_REQ;
        req[p]   = 1;
      end
    endfunction

    // returns 1 when the fault turns permanent
    function bit fail(int p, bit ack, int limit);
      if (attempt[p] < limit) begin
        attempt[p]++;
        start(p, ack);
        hit("retry");
        return 0;
      end
      hit("fail_at_limit");
      return 1;
    endfunction

    function void step(pair_bits_t occ, pair_bits_t level, pair_bits_t ack, int limit, int spares,
                       int window, int timeout, bit parity_hit);
      bit permanent[MAX_PAIRS];
      int isolated_before;
      int granted;
      int turned;
      int failed_now;

      done_event = 0;
      isolated_event = 0;
      parity_event = parity_hit;
      isolated_before = 0;
      for (int p = 0; p < pairs; p++) if (state[p] == ISOLATED) isolated_before++;

      for (int p = 0; p < pairs; p++) begin
        permanent[p] = 0;
        case (state[p])
          ACTIVE: begin
            if (occ[p]) begin
              attempt[p] = 1;
              start(p, ack[p]);
              hit("episode");
            end
          end
          RB_WAIT, RB_REQ, RB_DROP: begin
            if (state[p] == RB_DROP && !ack[p]) begin
              if (ht[p] >= timeout) hit("complete_on_timeout");
              if (recur[p] || occ[p]) begin
                if (recur[p]) hit("recur_judged");
                else hit("occ_on_complete");
                permanent[p] = fail(p, ack[p], limit);
              end else begin
                state[p] = OBSERVE;
                wt[p] = 1;
              end
            end else if (ht[p] >= timeout) begin
              permanent[p] = 1;
              req[p] = 0;
              hit(
                  state[p] == RB_WAIT ? "timeout_wait" : state[p] == RB_REQ ?
                  "timeout_req" : "timeout_drop");
            end else begin
              if (state[p] == RB_WAIT && !ack[p]) begin
                state[p] = RB_REQ;
                req[p]   = 1;
              end else if (state[p] == RB_REQ && ack[p]) begin
                state[p] = RB_DROP;
                req[p]   = 0;
              end
              if (occ[p]) hit("occ_in_handshake");
              recur[p] = recur[p] | occ[p];
              ht[p]++;
            end
          end
          OBSERVE: begin
            if (occ[p]) begin
              if (wt[p] >= window) hit("occ_on_expiry");
              permanent[p] = fail(p, ack[p], limit);
            end else if (wt[p] >= window) begin
              if (level[p]) begin
                hit("level_at_expiry");
                permanent[p] = fail(p, ack[p], limit);
              end else begin
                state[p]   = ACTIVE;
                attempt[p] = 0;
                done_event = 1;
                hit("transient");
              end
            end else begin
              wt[p]++;
            end
          end
          3'd7: begin
            state[p]   = FAILED;
            attempt[p] = 0;
            recur[p]   = 0;
            ht[p]      = 0;
            wt[p]      = 0;
            req[p]     = 0;
          end
          default: ;
        endcase
      end

      // spares go to the lowest index first
      granted = 0;
      turned = 0;
      failed_now = 0;
      for (int p = 0; p < pairs; p++) begin
        if (permanent[p]) begin
          turned++;
          req[p] = 0;
          attempt[p] = 0;
          if (isolated_before + granted < spares) begin
            state[p]   = ISOLATED;
            isolate[p] = 1;
            granted++;
            isolated_event = 1;
            hit("isolated");
          end else begin
            state[p] = FAILED;
            failed_now++;
            hit("failed");
          end
        end
      end
      if (turned > 1) hit("same_edge_permanent");
      if (granted > 0 && failed_now > 0) hit("same_edge_split");
    endfunction

    // the unused code counts as FAILED
    function bit nospare();
      for (int p = 0; p < pairs; p++) if (state[p] >= FAILED) return 1;
      return 0;
    endfunction

    function bit [2:0] global_state();
      bit any_isolated = 0;
      bit any_episode = 0;
      if (nospare()) return SAFE_FAILURE;
      for (int p = 0; p < pairs; p++) begin
        if (isolate[p]) any_isolated = 1;
        if (state[p] inside {RB_WAIT, RB_REQ, RB_DROP, OBSERVE}) any_episode = 1;
      end
      if (any_isolated && any_episode) return DEGRADED_ROLLBACK;
      if (any_isolated) return DEGRADED;
      if (any_episode) return ROLLBACK;
      return NORMAL;
    endfunction
  endclass

  // behavioral lockstep pair, whose acknowledge follows the request after a
  // latency in cycles and can be made to never rise or to stick high
  class pair_agent;
    int rise_latency;
    int fall_latency;
    bit never_ack;
    bit hold_high;
    bit ack;
    int count;
    int handshakes;

    function new();
      rise_latency = 2;
      fall_latency = 2;
      never_ack = 0;
      hold_high = 0;
      ack = 0;
      count = 0;
      handshakes = 0;
    endfunction

    function void step(bit req);
      if (!ack) begin
        if (req && !never_ack) begin
          if (count >= rise_latency) begin
            ack   = 1;
            count = 0;
            handshakes++;
          end else count++;
        end else count = 0;
      end else begin
        if (!req && !hold_high) begin
          if (count >= fall_latency) begin
            ack   = 0;
            count = 0;
          end else count++;
        end else count = 0;
      end
    endfunction
  endclass

  // unit under test
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic [  NUM_PAIRS-1:0] rec_occ = '0;
  logic [  NUM_PAIRS-1:0] rec_level = '0;
  logic [  NUM_PAIRS-1:0] ack_s = '0;
  logic [            2:0] limit = 3'd3;
  logic [            2:0] spares = 3'd0;
  logic [           23:0] window = 24'd256;
  logic [           23:0] timeout = 24'd1024;
  wire  [  NUM_PAIRS-1:0] rb_req;
  wire  [  NUM_PAIRS-1:0] pair_isolate;
  wire                    nospare;
  wire  [3*NUM_PAIRS-1:0] pair_state;
  wire  [3*NUM_PAIRS-1:0] attempt;
  wire  [            2:0] global_state;
  wire                    done;
  wire                    isolated;
  wire                    parity_err;

  jf_rollback #(
      .NUM_PAIRS(NUM_PAIRS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_occ_i     (rec_occ),
      .rec_level_i   (rec_level),
      .ack_s_i       (ack_s),
      .limit_i       (limit),
      .spares_i      (spares),
      .window_i      (window),
      .timeout_i     (timeout),
      .rb_req_o      (rb_req),
      .pair_isolate_o(pair_isolate),
      .nospare_o     (nospare),
      .pair_state_o  (pair_state),
      .attempt_o     (attempt),
      .global_state_o(global_state),
      .done_o        (done),
      .isolated_o    (isolated),
      .parity_err_o  (parity_err)
  );

  always #5 clk = ~clk;

  rollback_model model;
  pair_agent     agent              [MAX_PAIRS];

  // stimulus for the next edge, the occurrence is one-shot
  pair_bits_t    occ_next = '0;
  pair_bits_t    level_next = '0;
  int            cfg_limit = 0;
  int            cfg_spares = 0;
  int            cfg_window = 0;
  int            cfg_timeout = 0;
  bit            inject_pending = 0;
  bit            inject_state = 0;
  int            inject_pair = 0;
  int            inject_bit = 0;

  // acknowledge synchronizer, reset with the unit
  pair_bits_t    sync1 = '0;
  pair_bits_t    sync2 = '0;

  // edge number since the reset release, -1 before edge 0
  int            edge_no = 0;

  // results
  string         case_name = "";
  int            case_errors = 0;
  int            mismatches = 0;
  int            checks = 0;
  int            compares = 0;
  int            passed = 0;
  int            failed = 0;
  int            skipped = 0;

  function automatic bit [2:0] state_of(int p);
    return pair_state[p*3+:3];
  endfunction

  function automatic int attempt_of(int p);
    return int'(attempt[p*3+:3]);
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      case_errors++;
      if (case_errors <= 10) $display("  FAIL [%s] cycle %0d: %s", case_name, edge_no, what);
    end
  endfunction

  function automatic void compare_field(string field, int p, int got, int expected);
    if (got != expected) begin
      mismatches++;
      case_errors++;
      if (case_errors <= 10)
        $display(
            "  MISMATCH [%s] cycle %0d: %s pair %0d is %0d, model %0d",
            case_name,
            edge_no,
            field,
            p,
            got,
            expected
        );
    end
  endfunction

  // every output against the model, once per cycle
  function automatic void compare();
    compares++;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      compare_field("state", p, int'(state_of(p)), int'(model.state[p]));
      compare_field("attempt", p, attempt_of(p), model.attempt[p]);
      compare_field("rb_req_o", p, int'(rb_req[p]), int'(model.req[p]));
      compare_field("pair_isolate_o", p, int'(pair_isolate[p]), int'(model.isolate[p]));
    end
    compare_field("nospare_o", -1, int'(nospare), int'(model.nospare()));
    compare_field("global_state_o", -1, int'(global_state), int'(model.global_state()));
    compare_field("done_o", -1, int'(done), int'(model.done_event));
    compare_field("isolated_o", -1, int'(isolated), int'(model.isolated_event));
    compare_field("parity_err_o", -1, int'(parity_err), int'(model.parity_event));
  endfunction

  // flip one timer bit in the unit and in the model alike, so both go on
  // from the upset value and only the detector shows it
  task automatic flip_timer_bit(int p, int index);
    if (p == 0) begin
      dut.gen_pair[0].u_pair.ht_q[index] = ~dut.gen_pair[0].u_pair.ht_q[index];
    end
    model.ht[p] = model.ht[p] ^ (1 << index);
  endtask

  task automatic flip_state_bit(int index);
    dut.gen_pair[0].u_pair.state_q[index] = ~dut.gen_pair[0].u_pair.state_q[index];
    model.state[0] = model.state[0] ^ 3'(1 << index);
  endtask

  // inputs for the next edge go out one time unit after the falling edge,
  // once the test has reacted to the cycle just compared, and the outputs
  // are compared with the model on the next falling edge
  event cycle_done;

  task automatic drive();
    pair_bits_t raw;
    bit parity_hit;

    raw = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      agent[p].step(rb_req[p]);
      raw[p] = agent[p].ack;
    end

    parity_hit = 0;
    if (inject_pending && rst_n) begin
      if (inject_state) flip_state_bit(inject_bit);
      else flip_timer_bit(inject_pair, inject_bit);
      parity_hit = 1;
      inject_pending = 0;
    end

    rec_occ   = occ_next[NUM_PAIRS-1:0];
    rec_level = level_next[NUM_PAIRS-1:0];
    ack_s     = sync2[NUM_PAIRS-1:0];
    limit     = 3'(cfg_limit);
    spares    = 3'(cfg_spares);
    window    = 24'(cfg_window);
    timeout   = 24'(cfg_timeout);

    if (rst_n) begin
      model.step(occ_next, level_next, sync2, cfg_limit, cfg_spares, cfg_window, cfg_timeout,
                 parity_hit);
      sync2 = sync1;
      sync1 = raw;
    end else begin
      sync1 = '0;
      sync2 = '0;
    end
    occ_next = '0;
  endtask

  initial begin : engine
    @(negedge clk);
    forever begin
      #1 drive();
      @(negedge clk);
      if (rst_n) edge_no++;
      compare();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // reset spans whole cycles, and the agents are outside the reset domain,
  // so an acknowledge that is high stays high across it
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    model.reset();
    sync1 = '0;
    sync2 = '0;
    occ_next = '0;
    level_next = '0;
    run(cycles);
    rst_n   = 1'b1;
    edge_no = -1;
  endtask

  task automatic run_until(int p, bit [2:0] state, int limit_cycles = 20000);
    int count = 0;
    while (model.state[p] != state) begin
      if (count++ >= limit_cycles) begin
        expect_true(0, $sformatf("pair %0d never reached state %0d", p, state));
        return;
      end
      step();
    end
  endtask

  // step until the model decides the retry window of pair p on the next edge
  task automatic run_to_window_end(int p);
    int count = 0;
    while (!(model.state[p] == OBSERVE && model.wt[p] >= cfg_window)) begin
      if (count++ >= 20000) begin
        expect_true(0, $sformatf("pair %0d never reached its window end", p));
        return;
      end
      step();
    end
  endtask

  // step until pair p completes its handshake on the next edge
  task automatic run_to_completion(int p);
    int count = 0;
    while (!(model.state[p] == RB_DROP && !sync2[p])) begin
      if (count++ >= 20000) begin
        expect_true(0, $sformatf("pair %0d never completed", p));
        return;
      end
      step();
    end
  endtask

  task automatic begin_case(string name);
    case_name = name;
    case_errors = 0;
    cfg_limit = 3;
    cfg_spares = 0;
    cfg_window = 40;
    cfg_timeout = 500;
    inject_pending = 0;
    inject_state = 0;
    for (int p = 0; p < MAX_PAIRS; p++) agent[p] = new();
    apply_reset(2);
    run(4);
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", case_name, case_errors);
    end
  endtask

  task automatic skip_case(string name);
    skipped++;
    $display("SKIP %s (needs more pairs than %0d)", name, NUM_PAIRS);
  endtask

  // directed cases

  task automatic case_transient(int p);
    int completion;
    begin_case($sformatf("transient fault on pair %0d", p));
    agent[p].rise_latency = 3;
    occ_next[p] = 1;
    step();
    expect_true(state_of(p) == RB_REQ && rb_req[p] && attempt_of(p) == 1,
                "start enters RB_REQ with the request high and attempt 1");
    expect_true(global_state == ROLLBACK, "global state ROLLBACK during the episode");
    run_until(p, OBSERVE);
    completion = edge_no;
    expect_true(agent[p].handshakes == 1, "one handshake before the window");
    while (edge_no < completion + cfg_window - 1) begin
      step();
      expect_true(state_of(p) == OBSERVE && !done, "window still running");
    end
    step();
    expect_true(edge_no == completion + cfg_window, "window end is C + WIN");
    expect_true(state_of(p) == ACTIVE && done && attempt_of(p) == 0,
                "back to ACTIVE with attempt 0 and the done pulse at C + WIN");
    expect_true(global_state == NORMAL, "global state NORMAL after the episode");
    step();
    expect_true(!done, "done pulse lasts one cycle");
    end_case();
  endtask

  task automatic case_recur_in_handshake(int p, int where);
    string where_name[3] = '{"RB_REQ", "RB_DROP", "the completion edge"};
    bit saw_observe = 0;
    begin_case($sformatf("recurrence in %s of its own rollback, pair %0d", where_name[where], p));
    agent[p].rise_latency = 6;
    agent[p].fall_latency = 6;
    occ_next[p] = 1;
    step();
    case (where)
      0: begin
        run(2);
        expect_true(state_of(p) == RB_REQ, "still waiting for the acknowledge");
        occ_next[p] = 1;
        step();
      end
      1: begin
        run_until(p, RB_DROP);
        step();
        expect_true(state_of(p) == RB_DROP, "still waiting for the acknowledge to fall");
        occ_next[p] = 1;
        step();
      end
      default: begin
        run_to_completion(p);
        occ_next[p] = 1;
        step();
      end
    endcase
    while (attempt_of(
        p
    ) == 1 && state_of(
        p
    ) inside {RB_WAIT, RB_REQ, RB_DROP, OBSERVE}) begin
      if (state_of(p) == OBSERVE) saw_observe = 1;
      step();
    end
    expect_true(!saw_observe, "the first attempt never entered its window");
    expect_true(state_of(p) == RB_REQ && rb_req[p] && attempt_of(p) == 2,
                "the completion fails and starts attempt 2");
    expect_true(agent[p].handshakes == 1, "exactly one handshake before the retry");
    run_until(p, ACTIVE);
    expect_true(done && agent[p].handshakes == 2, "the second attempt ends as transient");
    end_case();
  endtask

  task automatic case_limit(int p, int retry_limit, int spare_count);
    bit [2:0] outcome;
    begin_case($sformatf("RETRY_LIMIT %0d with %0d spares, pair %0d", retry_limit, spare_count, p));
    cfg_limit = retry_limit;
    cfg_spares = spare_count;
    cfg_window = 32;
    agent[p].rise_latency = 1;
    agent[p].fall_latency = 1;
    outcome = spare_count > 0 ? ISOLATED : FAILED;
    occ_next[p] = 1;
    step();
    for (int k = 1; k <= retry_limit; k++) begin
      run_until(p, OBSERVE);
      expect_true(attempt_of(p) == k, $sformatf("attempt %0d in its window", k));
      run(5);
      occ_next[p] = 1;
      step();
      if (k < retry_limit)
        expect_true(state_of(p) == RB_REQ && attempt_of(p) == k + 1,
                    "a recurrence below the limit starts the next attempt");
    end
    expect_true(state_of(p) == outcome && attempt_of(p) == 0 && !rb_req[p],
                "a fail at the limit is permanent");
    expect_true(pair_isolate[p] == (outcome == ISOLATED) && isolated == (outcome == ISOLATED),
                "isolate output and isolated pulse");
    expect_true(agent[p].handshakes == retry_limit, "one handshake per attempt");
    for (int c = 0; c < 100; c++) begin
      if (c % 7 == 0) occ_next[p] = 1;
      level_next[p] = c[3];
      step();
      expect_true(state_of(p) == outcome && !rb_req[p] && attempt_of(p) == 0,
                  "a permanent pair ignores recoverable faults");
      if (outcome == FAILED)
        expect_true(nospare && global_state == SAFE_FAILURE, "nospare in every FAILED cycle");
      else
        expect_true(!nospare && !isolated && global_state == DEGRADED,
                    "an isolated pair leaves the block degraded");
    end
    end_case();
  endtask

  // pairs turn permanent one at a time from the top, the last has no spare
  task automatic case_spares_all();
    begin_case($sformatf("%0d spares for %0d pairs", NUM_PAIRS - 1, NUM_PAIRS));
    cfg_limit  = 1;
    cfg_spares = NUM_PAIRS - 1;
    for (int p = NUM_PAIRS - 1; p >= 0; p--) begin
      occ_next[p] = 1;
      step();
      run_until(p, OBSERVE);
      occ_next[p] = 1;
      step();
      if (p > 0) expect_true(state_of(p) == ISOLATED && isolated, "a spare is left");
      else expect_true(state_of(p) == FAILED && nospare, "no spare is left");
    end
    expect_true(pair_isolate == {{(NUM_PAIRS - 1) {1'b1}}, 1'b0} || NUM_PAIRS == 1,
                "every pair but pair 0 isolated");
    run(20);
    expect_true(nospare && global_state == SAFE_FAILURE, "safe failure holds");
    end_case();
  endtask

  // several pairs fail at the limit on one edge and take the spares in
  // index order, after the pairs in `first` were isolated one by one
  task automatic case_same_edge(string name, int spare_count, pair_bits_t first,
                                pair_bits_t together, pair_bits_t expect_isolated);
    int lead;
    begin_case(name);
    cfg_limit  = 1;
    cfg_spares = spare_count;
    cfg_window = 60;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (first[p]) begin
        occ_next[p] = 1;
        step();
        run_until(p, OBSERVE);
        occ_next[p] = 1;
        step();
        expect_true(state_of(p) == ISOLATED, "pair isolated beforehand");
      end
    end
    lead = 0;
    for (int p = NUM_PAIRS - 1; p >= 0; p--) if (together[p]) lead = p;
    occ_next = together;
    step();
    run_until(lead, OBSERVE);
    for (int p = 0; p < NUM_PAIRS; p++)
      if (together[p]) expect_true(model.state[p] == OBSERVE, "windows run in step");
    run(3);
    occ_next = together;
    step();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (together[p])
        expect_true(state_of(p) == (expect_isolated[p] ? ISOLATED : FAILED), $sformatf(
                    "pair %0d outcome on the shared edge", p));
    end
    expect_true(isolated == (expect_isolated != 0) && nospare, "events of the shared edge");
    end_case();
  endtask

  // a timeout and a fail at the limit on one edge, one spare left
  task automatic case_same_edge_mixed(bit low_times_out);
    int waiting_pair = low_times_out ? 0 : 1;
    int failing_pair = low_times_out ? 1 : 0;
    begin_case($sformatf(
               "timeout of pair %0d and fail of pair %0d on one edge", waiting_pair, failing_pair));
    cfg_limit = 1;
    cfg_spares = 1;
    cfg_window = 400;
    cfg_timeout = 60;
    agent[waiting_pair].never_ack = 1;
    occ_next[failing_pair] = 1;
    step();
    run_until(failing_pair, OBSERVE);
    occ_next[waiting_pair] = 1;
    step();
    while (model.ht[waiting_pair] < cfg_timeout) step();
    expect_true(model.state[failing_pair] == OBSERVE, "window still open at the timeout");
    occ_next[failing_pair] = 1;
    step();
    expect_true(state_of(0) == ISOLATED && state_of(1) == FAILED,
                "pair 0 takes the spare, pair 1 fails");
    end_case();
  endtask

  // kind 0 never acknowledged, 1 acknowledge stuck high, 2 stale acknowledge
  task automatic case_timeout(int kind);
    string kind_name[3] = '{
        "acknowledge never rises",
        "acknowledge never falls",
        "stale acknowledge never falls"
    };
    int p = NUM_PAIRS - 1;
    int start;
    bit [2:0] outcome;
    begin_case($sformatf("handshake timeout, %s", kind_name[kind]));
    cfg_timeout = 30;
    cfg_spares = NUM_PAIRS > 1 ? 1 : 0;
    outcome = NUM_PAIRS > 1 ? ISOLATED : FAILED;
    if (kind == 0) agent[p].never_ack = 1;
    if (kind >= 1) agent[p].hold_high = 1;
    if (kind == 2) begin
      agent[p].ack = 1;
      run(3);
    end
    occ_next[p] = 1;
    step();
    start = edge_no;
    expect_true(state_of(p) == (kind == 2 ? RB_WAIT : RB_REQ), "start state");
    while (edge_no < start + cfg_timeout - 1) begin
      step();
      expect_true(state_of(p) inside {RB_WAIT, RB_REQ, RB_DROP}, "handshake runs until S + TO");
      if (kind == 2) expect_true(!rb_req[p], "no request while the stale acknowledge is high");
    end
    step();
    expect_true(state_of(p) == outcome && !rb_req[p] && attempt_of(p) == 0,
                "permanent at S + TO with the request low");
    expect_true(agent[p].handshakes == (kind == 1 ? 1 : 0), "handshakes seen by the pair");
    end_case();
  endtask

  // completion and timeout decided on the same edge
  task automatic case_complete_vs_timeout();
    int start;
    int length;
    begin_case("completion and timeout on one edge");
    cfg_timeout = 1000;
    occ_next[0] = 1;
    step();
    start = edge_no;
    run_until(0, OBSERVE);
    length = edge_no - start;

    apply_reset(2);
    run(4);
    cfg_timeout = length;
    occ_next[0] = 1;
    step();
    start = edge_no;
    while (edge_no < start + length) step();
    expect_true(state_of(0) == OBSERVE, "completion wins over the timeout");

    apply_reset(2);
    run(4);
    cfg_timeout = length - 1;
    occ_next[0] = 1;
    step();
    start = edge_no;
    while (edge_no < start + length - 1) step();
    expect_true(state_of(0) == FAILED, "one cycle shorter times out");
    end_case();
  endtask

  // acknowledge left high across the reset, kind 0 falls later and a full
  // handshake must follow, kind 1 never falls, kind 2 meets a recurrence
  // while waiting
  task automatic case_stale_ack(int kind);
    string kind_name[3] = '{"falls later", "never falls", "with a recurrence in RB_WAIT"};
    int p = 0;
    int start;
    int handshakes_before;
    begin_case($sformatf("acknowledge high across rst_n (DR-4), %s", kind_name[kind]));
    cfg_timeout = kind == 1 ? 40 : 500;
    agent[p].hold_high = 1;
    occ_next[p] = 1;
    step();
    run_until(p, RB_DROP);
    run(2);
    expect_true(agent[p].ack, "acknowledge held high");
    apply_reset(3);
    run(3);
    expect_true(ack_s[p] && state_of(p) == ACTIVE, "reset with the acknowledge still high");
    handshakes_before = agent[p].handshakes;
    occ_next[p] = 1;
    step();
    start = edge_no;
    expect_true(state_of(p) == RB_WAIT && !rb_req[p], "start waits for the acknowledge to fall");
    if (kind == 1) begin
      while (edge_no < start + cfg_timeout - 1) begin
        step();
        expect_true(state_of(p) == RB_WAIT && !rb_req[p], "no request, no completion");
      end
      step();
      expect_true(state_of(p) == FAILED && !rb_req[p], "timeout at S + TO");
    end else begin
      repeat (20) begin
        step();
        expect_true(state_of(p) == RB_WAIT && !rb_req[p], "no request, no completion");
      end
      if (kind == 2) begin
        occ_next[p] = 1;
        step();
      end
      agent[p].hold_high = 0;
      while (state_of(p) == RB_WAIT) step();
      expect_true(state_of(p) == RB_REQ && rb_req[p] && !ack_s[p],
                  "request rises once the acknowledge is low");
      while (state_of(p) inside {RB_REQ, RB_DROP} && attempt_of(p) == 1) step();
      expect_true(agent[p].handshakes == handshakes_before + 1,
                  "a full handshake before completion");
      if (kind == 0) begin
        expect_true(state_of(p) == OBSERVE && attempt_of(p) == 1, "completion after the handshake");
        run_until(p, ACTIVE);
        expect_true(done, "transient");
      end else begin
        expect_true(state_of(p) == RB_REQ && attempt_of(p) == 2,
                    "the recurrence in RB_WAIT fails the attempt at completion");
      end
    end
    end_case();
  endtask

  // level of a level-mode recoverable fault around the window end, kind 0
  // falls inside the window, 1 stays high, 2 is high only on the expiry
  // edge, 3 rises one edge after it, 4 falls one edge before
  task automatic case_level_window(int kind);
    string kind_name[5] = '{
        "falls inside the window",
        "held through the window end",
        "high only on the window end",
        "rises after the window end",
        "falls one edge before the window end"
    };
    int p = NUM_PAIRS - 1;
    int completion;
    bit recurs;
    begin_case($sformatf("rec_level (DR-6) %s", kind_name[kind]));
    cfg_window = 32;
    agent[p].rise_latency = 3;
    agent[p].fall_latency = 3;
    recurs = kind == 1 || kind == 2;
    occ_next[p] = 1;
    level_next[p] = kind inside {0, 1, 4};
    step();
    run_until(p, OBSERVE);
    completion = edge_no;
    if (kind == 0) begin
      run(10);
      level_next[p] = 0;
    end
    run_to_window_end(p);
    if (kind == 2) level_next[p] = 1;
    if (kind == 4) level_next[p] = 0;
    step();
    expect_true(edge_no == completion + cfg_window, "window end at C + WIN");
    if (recurs) begin
      expect_true(state_of(p) == RB_REQ && attempt_of(p) == 2 && !done,
                  "a high level at the window end is a recurrence");
    end else begin
      expect_true(state_of(p) == ACTIVE && attempt_of(p) == 0 && done, "the fault was transient");
    end
    level_next[p] = kind == 3;
    repeat (5) step();
    if (!recurs) expect_true(state_of(p) == ACTIVE, "a level alone starts no episode");
    level_next[p] = 0;
    end_case();
  endtask

  // kind 0 occurrence on the window end, 1 one edge before, 2 one edge after
  task automatic case_occ_window(int kind);
    string kind_name[3] = '{
        "on the window end edge",
        "one edge before the window end",
        "one edge after the window end"
    };
    int p = 0;
    int completion;
    begin_case($sformatf("occurrence %s", kind_name[kind]));
    cfg_window  = 32;
    occ_next[p] = 1;
    step();
    run_until(p, OBSERVE);
    completion = edge_no;
    if (kind == 1) begin
      while (edge_no < completion + cfg_window - 2) step();
      occ_next[p] = 1;
      step();
      expect_true(edge_no == completion + cfg_window - 1, "edge C + WIN - 1");
      expect_true(state_of(p) == RB_REQ && attempt_of(p) == 2, "recurrence in the window");
    end else begin
      run_to_window_end(p);
      if (kind == 0) occ_next[p] = 1;
      step();
      expect_true(edge_no == completion + cfg_window, "edge C + WIN");
      if (kind == 0) begin
        expect_true(state_of(p) == RB_REQ && attempt_of(p) == 2 && !done,
                    "an occurrence on the window end is a recurrence");
      end else begin
        expect_true(state_of(p) == ACTIVE && done, "window ended");
        occ_next[p] = 1;
        step();
        expect_true(state_of(p) == RB_REQ && attempt_of(p) == 1 && !done,
                    "a new episode with attempt 1");
      end
    end
    end_case();
  endtask

  task automatic case_global();
    begin_case("global state codes");
    cfg_limit  = 1;
    cfg_spares = 1;
    expect_true(global_state == NORMAL, "NORMAL");
    occ_next[0] = 1;
    step();
    run_until(0, OBSERVE);
    expect_true(global_state == ROLLBACK, "ROLLBACK in the window");
    occ_next[0] = 1;
    step();
    expect_true(global_state == DEGRADED, "DEGRADED with pair 0 isolated");
    occ_next[1] = 1;
    step();
    expect_true(global_state == DEGRADED_ROLLBACK, "DEGRADED_ROLLBACK in the handshake");
    run_until(1, OBSERVE);
    expect_true(global_state == DEGRADED_ROLLBACK, "DEGRADED_ROLLBACK in the window");
    run_until(1, ACTIVE);
    expect_true(global_state == DEGRADED, "DEGRADED again");
    occ_next[1] = 1;
    step();
    run_until(1, OBSERVE);
    if (NUM_PAIRS > 2) occ_next[2] = 1;
    occ_next[1] = 1;
    step();
    expect_true(state_of(1) == FAILED && global_state == SAFE_FAILURE,
                "SAFE_FAILURE over every other state");
    run(3);
    expect_true(global_state == SAFE_FAILURE, "SAFE_FAILURE holds");
    end_case();
  endtask

  task automatic case_reset_clears();
    int p = NUM_PAIRS - 1;
    begin_case("reset clears isolated and failed pairs");
    cfg_limit   = 1;
    cfg_spares  = NUM_PAIRS > 1 ? 1 : 0;
    occ_next[p] = 1;
    step();
    run_until(p, OBSERVE);
    occ_next[p] = 1;
    step();
    if (NUM_PAIRS > 1) begin
      occ_next[0] = 1;
      step();
      run_until(0, OBSERVE);
      occ_next[0] = 1;
      step();
      expect_true(pair_isolate[p] && state_of(0) == FAILED, "one isolated, one failed");
    end else begin
      expect_true(state_of(p) == FAILED, "failed");
    end
    apply_reset(1);
    expect_true(pair_isolate == '0 && !nospare && pair_state == '0 && attempt == '0,
                "all pairs ACTIVE after reset");
    run(2);
    occ_next[p] = 1;
    step();
    expect_true(state_of(p) == RB_REQ && attempt_of(p) == 1, "a new episode after reset");
    end_case();
  endtask

  task automatic case_parity();
    begin_case("pair state parity");
    agent[0].never_ack = 1;
    occ_next[0] = 1;
    step();
    run(5);
    inject_pending = 1;
    inject_pair = 0;
    inject_bit = 2;
    step();
    expect_true(parity_err, "upset in the handshake timer detected");
    step();
    expect_true(!parity_err, "detector live for one cycle");
    run_until(0, FAILED);
    apply_reset(2);
    run(4);
    inject_pending = 1;
    inject_bit = 7;
    step();
    expect_true(parity_err && state_of(0) == ACTIVE, "upset in an idle timer detected");
    step();
    expect_true(!parity_err, "detector live for one cycle");
    end_case();
  endtask

  // A state register upset to the unused code counts as FAILED in that cycle
  // and enters FAILED on the next edge, keeping the isolate output. The bound
  // checker assumes legal codes, so it is off around the upset.
  task automatic upset_to_unused(int index, bit isolated, string what);
    inject_pending = 1;
    inject_state = 1;
    inject_pair = 0;
    inject_bit = index;
    $assertoff(0, dut);
    #2;
    expect_true(state_of(0) == 3'd7, $sformatf("%s: PAIR_STATE reads 7", what));
    expect_true(nospare && global_state == SAFE_FAILURE, $sformatf(
                "%s: counts as FAILED in the upset cycle", what));
    step();
    expect_true(parity_err, $sformatf("%s: parity detector set", what));
    expect_true(state_of(0) == FAILED && !rb_req[0] && attempt_of(0) == 0, $sformatf(
                "%s: FAILED on the next edge with the request low", what));
    expect_true(pair_isolate[0] == isolated, $sformatf("%s: isolate output kept", what));
    step();
    expect_true(!parity_err, $sformatf("%s: detector live for one cycle", what));
    $asserton(0, dut);
    run(20);
    expect_true(state_of(0) == FAILED && nospare && pair_isolate[0] == isolated, $sformatf(
                "%s: FAILED until reset", what));
  endtask

  task automatic case_unused_code();
    begin_case("unused state code");
    cfg_limit = 1;
    agent[0].never_ack = 1;
    cfg_timeout = 20;
    occ_next[0] = 1;
    step();
    run_until(0, FAILED);
    run(3);
    upset_to_unused(0, 0, "FAILED upset");

    apply_reset(2);
    run(4);
    agent[0] = new();
    agent[0].hold_high = 1;
    cfg_timeout = 500;
    occ_next[0] = 1;
    step();
    run_until(0, RB_DROP);
    run(2);
    expect_true(state_of(0) == RB_DROP, "held in RB_DROP");
    upset_to_unused(2, 0, "RB_DROP upset");

    if (NUM_PAIRS > 1) begin
      apply_reset(2);
      run(4);
      agent[0] = new();
      agent[0].never_ack = 1;
      cfg_spares = 1;
      cfg_timeout = 20;
      occ_next[0] = 1;
      step();
      run_until(0, ISOLATED);
      run(3);
      upset_to_unused(1, 1, "ISOLATED upset");
    end else begin
      skip_case("unused state code of an isolated pair");
    end
    end_case();
  endtask

  // random traffic

  int rate[MAX_PAIRS] = '{default: 0};

  task automatic random_config();
    cfg_limit   = $urandom_range(1, 7);
    cfg_spares  = $urandom_range(0, NUM_PAIRS - 1);
    cfg_window  = $urandom_range(32, 90);
    cfg_timeout = $urandom_range(0, 3) == 0 ? $urandom_range(1, 20) : $urandom_range(20, 160);
  endtask

  task automatic random_pair(int p);
    int rates[5] = '{0, 3, 12, 40, 200};
    agent[p].rise_latency = $urandom_range(0, 4) == 0 ? $urandom_range(10, 60) :
        $urandom_range(0, 8);
    agent[p].fall_latency = $urandom_range(0, 4) == 0 ? $urandom_range(10, 60) :
        $urandom_range(0, 8);
    agent[p].never_ack = $urandom_range(0, 24) == 0;
    agent[p].hold_high = $urandom_range(0, 24) == 0;
    rate[p] = rates[$urandom_range(0, 4)];
  endtask

  task automatic random_stimulus();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (edge_no < 3) begin
        occ_next[p]   = 0;
        level_next[p] = 0;
        continue;
      end
      occ_next[p] = $urandom_range(0, 999) < rate[p];
      if ($urandom_range(0, 99) < 3) level_next[p] = ~level_next[p];
      if (model.state[p] == OBSERVE && model.wt[p] >= cfg_window) begin
        case ($urandom_range(
            0, 3
        ))
          0: occ_next[p] = 1;
          1: level_next[p] = 1;
          2: level_next[p] = 0;
          default: ;
        endcase
      end
      if (model.state[p] == RB_DROP && !sync2[p] && $urandom_range(0, 3) == 0) occ_next[p] = 1;
    end
  endtask

  task automatic random_run(int seed, int cycles);
    void'($urandom(seed));
    begin_case($sformatf("random traffic, seed %0d", seed));
    random_config();
    for (int p = 0; p < NUM_PAIRS; p++) random_pair(p);
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 799) == 0) random_config();
      if ($urandom_range(0, 299) == 0) random_pair($urandom_range(0, NUM_PAIRS - 1));
      if ($urandom_range(0, 1199) == 0) apply_reset($urandom_range(1, 3));
      random_stimulus();
      step();
    end
    end_case();
  endtask

  task automatic case_coverage();
    string goals[$] = '{
        "episode",
        "start_wait",
        "retry",
        "fail_at_limit",
        "recur_judged",
        "occ_on_complete",
        "occ_in_handshake",
        "occ_on_expiry",
        "level_at_expiry",
        "transient",
        "timeout_wait",
        "timeout_req",
        "timeout_drop",
        "failed"
    };
    begin_case("random traffic reaches every sequencer decision");
    if (NUM_PAIRS > 1) begin
      goals.push_back("isolated");
      goals.push_back("same_edge_permanent");
      goals.push_back("same_edge_split");
    end
    foreach (goals[i]) begin
      int count = model.hits.exists(goals[i]) ? model.hits[goals[i]] : 0;
      $display("  %-22s %0d", goals[i], count);
      expect_true(count > 0, $sformatf("decision %s never taken", goals[i]));
    end
    end_case();
  endtask

  // a wait on the unit that never ends counts as a failed case
  initial begin
    #20_000_000;
    $display("FAIL %s (watchdog)", case_name);
    $display("jf_rollback_tb: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "jf_rollback_tb: watchdog expired");
  end

  initial begin
    static int seeds[] = '{1, 2, 3, 5, 8, 13, 21, 34};
    model = new(NUM_PAIRS);
    for (int p = 0; p < MAX_PAIRS; p++) agent[p] = new();
    @(cycle_done);

    case_transient(0);
    case_transient(NUM_PAIRS - 1);
    for (int where = 0; where < 3; where++) case_recur_in_handshake(NUM_PAIRS - 1, where);
    case_limit(0, 1, 0);
    case_limit(0, 7, 0);
    if (NUM_PAIRS > 1) begin
      case_limit(NUM_PAIRS - 1, 1, 1);
      case_limit(NUM_PAIRS - 1, 7, NUM_PAIRS - 1);
    end else begin
      skip_case("RETRY_LIMIT with a spare");
    end
    case_spares_all();
    if (NUM_PAIRS > 1) begin
      case_same_edge("two pairs on one edge, one spare", 1, '0, pair_bits_t'(3) << (NUM_PAIRS - 2),
                     pair_bits_t'(1) << (NUM_PAIRS - 2));
      case_same_edge_mixed(1);
      case_same_edge_mixed(0);
    end else begin
      skip_case("two pairs on one edge");
    end
    if (NUM_PAIRS > 2) begin
      case_same_edge("two pairs on one edge, last of two spares", 2,
                     pair_bits_t'(1) << (NUM_PAIRS - 1), pair_bits_t'(3), pair_bits_t'(1));
      case_same_edge(
          "three pairs on one edge, two spares", 2, '0,
          (pair_bits_t'(1) << (NUM_PAIRS - 1)) | (pair_bits_t'(1) << (NUM_PAIRS / 2)) | 1,
          (pair_bits_t'(1) << (NUM_PAIRS / 2)) | 1);
    end else begin
      skip_case("pairs on one edge with a pair isolated before");
    end
    for (int kind = 0; kind < 3; kind++) case_timeout(kind);
    case_complete_vs_timeout();
    for (int kind = 0; kind < 3; kind++) case_stale_ack(kind);
    for (int kind = 0; kind < 5; kind++) case_level_window(kind);
    for (int kind = 0; kind < 3; kind++) case_occ_window(kind);
    if (NUM_PAIRS > 1) case_global();
    else skip_case("global state codes");
    case_reset_clears();
    case_parity();
    case_unused_code();

    model.hits.delete();
    foreach (seeds[i]) random_run(seeds[i], 30000);
    case_coverage();

    $display(
        "jf_rollback_tb: %0d compared cycles, %0d mismatches, %0d directed checks, %0d skipped",
        compares, mismatches, checks, skipped);
    $display("jf_rollback_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "jf_rollback_tb: %0d cases failed", failed);
    $finish;
  end

endmodule
