module jf_core (
    clk,
    rst_n,
    fatal_req_i,
    int_occ_i,
    nospare_i,
    internal_i,
    alarm_en_i,
    alarm_timeout_i,
    alarm_ack_i,
    rst_req_en_i,
    rst_timeout_i,
    rst_ack_s_i,
    err_mode_i,
    err_period_i,
    err_min_i,
    release_i,
    err_ack_s_i,
    test_mismatch_i,
    err_out_n_o,
    rst_req_o,
    mismatch_o,
    vote_err_o,
    fatal_o,
    asserted_o,
    release_o,
    release_pending_o,
    ack_seen_o,
    alarm_armed_o,
    alarm_pending_o,
    rst_state_o,
    rst_done_o,
    rst_timeout_o
);

  // shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REACTION_STATE_W = 1 + 2 + TIMER_W + RST_STATE_W + 1 + TIMER_W + 2;
  localparam integer ERROUT_STATE_W = 2 + TIMER_W + TIMER_W + 2;
  localparam integer COPY_STATE_W = REACTION_STATE_W + ERROUT_STATE_W;
  localparam integer VOTES = 3;

  input wire clk;
  input wire rst_n;
  input wire fatal_req_i;
  input wire int_occ_i;
  input wire nospare_i;
  input wire internal_i;
  input wire alarm_en_i;
  input wire [TIMER_W-1:0] alarm_timeout_i;
  input wire alarm_ack_i;
  input wire rst_req_en_i;
  input wire [TIMER_W-1:0] rst_timeout_i;
  input wire rst_ack_s_i;
  input wire err_mode_i;
  input wire [TIMER_W-1:0] err_period_i;
  input wire [TIMER_W-1:0] err_min_i;
  input wire release_i;
  input wire err_ack_s_i;
  input wire test_mismatch_i;
  output wire err_out_n_o;
  output wire rst_req_o;
  output wire mismatch_o;
  output wire vote_err_o;
  output wire fatal_o;
  output wire asserted_o;
  output wire release_o;
  output wire release_pending_o;
  output wire ack_seen_o;
  output wire alarm_armed_o;
  output wire alarm_pending_o;
  output wire [RST_STATE_W-1:0] rst_state_o;
  output wire rst_done_o;
  output wire rst_timeout_o;

  // first copy
  wire                        fatal_set_a;
  wire                        fatal_a;
  wire                        armed_a;
  wire                        pending_a;
  wire [     RST_STATE_W-1:0] rst_state_a;
  wire                        rst_req_a;
  wire [         TIMER_W-1:0] rst_count_a;
  wire                        rst_done_a;
  wire                        rst_timeout_a;
  wire                        release_a;
  wire                        start_a;
  wire                        asserted_a;
  wire                        relp_a;
  wire                        pin_a;
  wire [REACTION_STATE_W-1:0] reaction_state_a;
  wire [  ERROUT_STATE_W-1:0] errout_state_a;

  // second copy, its status only reaches the comparator
  wire                        fatal_set_b;
  wire                        fatal_b;
  wire                        release_b;
  wire                        start_b;
  wire                        asserted_b;
  wire                        pin_b;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        armed_b;
  wire                        pending_b;
  wire [     RST_STATE_W-1:0] rst_state_b;
  wire                        rst_req_b;
  wire [         TIMER_W-1:0] rst_count_b;
  wire                        rst_done_b;
  wire                        rst_timeout_b;
  wire                        relp_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REACTION_STATE_W-1:0] reaction_state_b;
  wire [  ERROUT_STATE_W-1:0] errout_state_b;

  wire [    COPY_STATE_W-1:0] state_a;
  wire [    COPY_STATE_W-1:0] state_b;
  wire                        copies_differ;
  reg                         mm_q;

  // voted acknowledge flags
  reg  [           VOTES-1:0] seen_q;
  reg  [           VOTES-1:0] ack_prev_q;
  reg  [           VOTES-1:0] sync_started_q;
  reg  [           VOTES-1:0] sync_filled_q;
  reg  [           VOTES-1:0] sync_ready_q;
  reg  [           VOTES-1:0] pin_asserted_q;
  reg                         vote_err_q;
  wire                        seen_vote;
  wire                        ack_prev_vote;
  wire                        sync_started_vote;
  wire                        sync_filled_vote;
  wire                        sync_ready_vote;
  wire                        pin_asserted_vote;
  wire                        asserted_next_a;
  wire                        asserted_next_b;
  wire                        pin_asserted_next;
  wire                        pin_start;
  wire                        pin_release;
  wire [                 5:0] group_split;
  wire                        vote_disagree;
  wire                        seen_clear;
  wire                        seen_d;
  wire                        ack_prev_d;

  function majority;
    input [VOTES-1:0] votes;
    begin
      majority = (votes[0] & votes[1]) | (votes[0] & votes[2]) | (votes[1] & votes[2]);
    end
  endfunction

  function split;
    input [VOTES-1:0] votes;
    begin
      split = ~(&votes | ~|votes);
    end
  endfunction

  (* keep_hierarchy *)
  jf_reaction u_reaction_a (
      .clk               (clk),
      .rst_n             (rst_n),
      .fatal_req_i       (fatal_req_i),
      .int_occ_i         (int_occ_i),
      .nospare_i         (nospare_i),
      .internal_i        (internal_i),
      .release_i         (release_a),
      .alarm_en_i        (alarm_en_i),
      .alarm_timeout_i   (alarm_timeout_i),
      .alarm_ack_i       (alarm_ack_i),
      .rst_req_en_i      (rst_req_en_i),
      .rst_timeout_i     (rst_timeout_i),
      .rst_ack_s_i       (rst_ack_s_i),
      .reload_i          (mm_q),
      .reload_rst_state_i(rst_state_a),
      .reload_rst_req_i  (rst_req_a),
      .reload_rst_count_i(rst_count_a),
      .flip_pending_i    (1'b0),
      .fatal_set_o       (fatal_set_a),
      .fatal_o           (fatal_a),
      .alarm_armed_o     (armed_a),
      .alarm_pending_o   (pending_a),
      .rst_state_o       (rst_state_a),
      .rst_req_o         (rst_req_a),
      .rst_count_o       (rst_count_a),
      .rst_done_o        (rst_done_a),
      .rst_timeout_o     (rst_timeout_a),
      .state_o           (reaction_state_a)
  );

  (* keep_hierarchy *)
  jf_errout u_errout_a (
      .clk              (clk),
      .rst_n            (rst_n),
      .fatal_i          (fatal_a),
      .fatal_set_i      (fatal_set_a),
      .seen_i           (seen_vote),
      .mode_i           (err_mode_i),
      .period_i         (err_period_i),
      .min_i            (err_min_i),
      .release_cmd_i    (release_i),
      .reload_i         (mm_q),
      .release_o        (release_a),
      .start_o          (start_a),
      .asserted_o       (asserted_a),
      .release_pending_o(relp_a),
      .pin_o            (pin_a),
      .state_o          (errout_state_a)
  );

  // the test write corrupts the second copy only
  (* keep_hierarchy *)
  jf_reaction u_reaction_b (
      .clk               (clk),
      .rst_n             (rst_n),
      .fatal_req_i       (fatal_req_i),
      .int_occ_i         (int_occ_i),
      .nospare_i         (nospare_i),
      .internal_i        (internal_i),
      .release_i         (release_b),
      .alarm_en_i        (alarm_en_i),
      .alarm_timeout_i   (alarm_timeout_i),
      .alarm_ack_i       (alarm_ack_i),
      .rst_req_en_i      (rst_req_en_i),
      .rst_timeout_i     (rst_timeout_i),
      .rst_ack_s_i       (rst_ack_s_i),
      .reload_i          (mm_q),
      .reload_rst_state_i(rst_state_a),
      .reload_rst_req_i  (rst_req_a),
      .reload_rst_count_i(rst_count_a),
      .flip_pending_i    (test_mismatch_i),
      .fatal_set_o       (fatal_set_b),
      .fatal_o           (fatal_b),
      .alarm_armed_o     (armed_b),
      .alarm_pending_o   (pending_b),
      .rst_state_o       (rst_state_b),
      .rst_req_o         (rst_req_b),
      .rst_count_o       (rst_count_b),
      .rst_done_o        (rst_done_b),
      .rst_timeout_o     (rst_timeout_b),
      .state_o           (reaction_state_b)
  );

  (* keep_hierarchy *)
  jf_errout u_errout_b (
      .clk              (clk),
      .rst_n            (rst_n),
      .fatal_i          (fatal_b),
      .fatal_set_i      (fatal_set_b),
      .seen_i           (seen_vote),
      .mode_i           (err_mode_i),
      .period_i         (err_period_i),
      .min_i            (err_min_i),
      .release_cmd_i    (release_i),
      .reload_i         (mm_q),
      .release_o        (release_b),
      .start_o          (start_b),
      .asserted_o       (asserted_b),
      .release_pending_o(relp_b),
      .pin_o            (pin_b),
      .state_o          (errout_state_b)
  );

  // comparator
  assign state_a = {reaction_state_a, errout_state_a};
  assign state_b = {reaction_state_b, errout_state_b};
  assign copies_differ = |(state_a ^ state_b);

  // a detection reloads both copies, so it masks the next compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_q <= 1'b0;
    else mm_q <= ~mm_q & copies_differ;
  end

  // acknowledge seen, triplicated
  assign seen_vote = majority(seen_q);
  assign ack_prev_vote = majority(ack_prev_q);
  assign sync_started_vote = majority(sync_started_q);
  assign sync_filled_vote = majority(sync_filled_q);
  assign sync_ready_vote = majority(sync_ready_q);
  assign pin_asserted_vote = majority(pin_asserted_q);
  assign group_split[0] = split(seen_q);
  assign group_split[1] = split(ack_prev_q);
  assign group_split[2] = split(sync_started_q);
  assign group_split[3] = split(sync_filled_q);
  assign group_split[4] = split(pin_asserted_q);
  assign group_split[5] = split(sync_ready_q);
  assign vote_disagree = |group_split;

  // The pin is asserted while either copy is. An upset that starts or releases
  // one copy alone leaves the pin as it was, so it must not clear seen.
  assign asserted_next_a = asserted_a ? ~release_a : start_a;
  assign asserted_next_b = asserted_b ? ~release_b : start_b;
  assign pin_asserted_next = asserted_next_a | asserted_next_b;
  assign pin_start = ~pin_asserted_vote & pin_asserted_next;
  assign pin_release = pin_asserted_vote & ~pin_asserted_next;

  assign seen_clear = pin_start | pin_release;
  assign seen_d = ~seen_clear & (seen_vote | (err_ack_s_i & ~ack_prev_vote));

  // The acknowledge synchronizer shows its reset value for the first two
  // cycles, so the previous level stays high until it carries a real sample.
  assign ack_prev_d = err_ack_s_i | ~sync_ready_vote;

  // keep stops synthesis from merging the replicas, which share one next state
  genvar replica;
  generate
    for (replica = 0; replica < VOTES; replica = replica + 1) begin : g_vote
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q[replica] <= 1'b0;
          ack_prev_q[replica] <= 1'b1;
          sync_started_q[replica] <= 1'b0;
          sync_filled_q[replica] <= 1'b0;
          sync_ready_q[replica] <= 1'b0;
          pin_asserted_q[replica] <= 1'b1;
        end else begin
          seen_q[replica] <= seen_d;
          ack_prev_q[replica] <= ack_prev_d;
          sync_started_q[replica] <= 1'b1;
          sync_filled_q[replica] <= sync_started_vote;
          sync_ready_q[replica] <= sync_filled_vote;
          pin_asserted_q[replica] <= pin_asserted_next;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vote_err_q <= 1'b0;
    else vote_err_q <= vote_disagree;
  end

  // outputs
  assign err_out_n_o = pin_a & pin_b;
  assign rst_req_o = rst_req_a;
  assign mismatch_o = mm_q;
  assign vote_err_o = vote_err_q;
  assign fatal_o = fatal_a;
  assign asserted_o = asserted_a;
  assign release_o = pin_release;
  assign release_pending_o = relp_a;
  assign ack_seen_o = seen_vote;
  assign alarm_armed_o = armed_a;
  assign alarm_pending_o = pending_a;
  assign rst_state_o = rst_state_a;
  assign rst_done_o = rst_done_a;
  assign rst_timeout_o = rst_timeout_a;

endmodule
