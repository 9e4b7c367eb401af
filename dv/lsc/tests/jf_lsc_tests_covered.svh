  // flops covered by the compare: a flip is a mismatch on a fixed check edge, then a rollback

  localparam int FLOP_M_IN_PARITY = 23;
  localparam int FLOP_CMP_VALID = 24;
  localparam int FLOP_CMP_VALID_COPY = 25;
  localparam int FLOP_FLAG_VALID = 26;
  localparam int FLOP_FLAG_VALID_COPY = 27;
  localparam int FLOP_CHK_VALID = 28;
  localparam int FLOP_CHK_VALID_COPY = 29;
  localparam int FLOP_STAGE_VALID = 30;
  localparam int FLOP_STAGE_FIRE = 31;
  localparam int FLOP_STAGE_PARITY = 32;

  function string covered_name(int flop, int stage);
    case (flop)
      FLOP_M_IN_PARITY: return "u_lag.m_in_parity_q";
      FLOP_CMP_VALID: return "u_cmp.valid_q";
      FLOP_CMP_VALID_COPY: return "u_cmp.valid_copy_n_q";
      FLOP_FLAG_VALID: return "u_cmp.flag_valid_q";
      FLOP_FLAG_VALID_COPY: return "u_cmp.flag_valid_copy_n_q";
      FLOP_CHK_VALID: return "u_cmp.chk_valid_q";
      FLOP_CHK_VALID_COPY: return "u_cmp.chk_valid_copy_n_q";
      FLOP_STAGE_VALID: return $sformatf("u_lag.g_stage[%0d].valid_q", stage);
      FLOP_STAGE_FIRE: return $sformatf("u_lag.g_stage[%0d].fire_q", stage);
      default: return $sformatf("u_lag.g_stage[%0d].parity_q", stage);
    endcase
  endfunction

  // check edge of the mismatch for a flip just after edge t
  function longint covered_edge(int flop, int stage, longint t);
    case (flop)
      FLOP_M_IN_PARITY: return t + LAG + 3;
      FLOP_CMP_VALID, FLOP_CMP_VALID_COPY: return t + 2;
      FLOP_FLAG_VALID, FLOP_FLAG_VALID_COPY, FLOP_CHK_VALID, FLOP_CHK_VALID_COPY: return t + 1;
      default: return t + LAG - stage + 2;
    endcase
  endfunction

  task test_compare_covered_upsets();
    int flops[$];
    flops = '{FLOP_M_IN_PARITY, FLOP_CMP_VALID, FLOP_CMP_VALID_COPY, FLOP_FLAG_VALID,
              FLOP_FLAG_VALID_COPY, FLOP_CHK_VALID, FLOP_CHK_VALID_COPY};
    foreach (flops[i]) covered_pass(flops[i], 0);
    for (int stage = 0; stage < LAG; stage++)
      for (int flop = FLOP_STAGE_VALID; flop <= FLOP_STAGE_PARITY; flop++) covered_pass(flop, stage);
  endtask

  // under random traffic in RUN, with the behavioral FCU answering mismatch_o with a rollback
  task covered_pass(int flop, int stage);
    prog_cfg_t c;
    longint t, x;
    longint unsigned rollbacks;
    string what;
    upset_bring_up();
    c = default_program();
    c.length = 300;
    random_system(1);
    make_program(c);
    fcu_auto = 1;
    start_program();
    tick($urandom_range(120, 40));
    if (model.state != ST_RUN) begin
      tb_error("testbench: the pair is not in RUN for the flip");
      return;
    end

    t = next_edge();
    x = covered_edge(flop, stage, t) + longint'(model.break_kind == "covered");
    what = $sformatf("%s flipped after edge %0d", covered_name(flop, stage), t);
    rollbacks = fcu_rollbacks;
    model.forced_mismatch_edge = x;
    if (flop inside {FLOP_CHK_VALID, FLOP_CHK_VALID_COPY}) model.forced_no_commit_edge = t + 1;
    deposit_flop = flop;
    deposit_bit = stage;
    deposit_edge = t;
    deposit_done = -1000;
    deposit_pending = 1;
    at_edge(x + 2);
    if (deposit_pending || deposit_done != t) tb_error($sformatf("testbench: %s was not deposited", what));
    check_eq($sformatf("%s: freeze edge", what), x, model.last_freeze_edge);

    run_to_halt();
    fcu_auto = 0;
    if (fcu_rollbacks == rollbacks) tb_error($sformatf("%s: no rollback followed", what));
    check_final_state();
    measure($sformatf("%s: mismatch checked on %0d, recovered by rollback", what, x));
  endtask
