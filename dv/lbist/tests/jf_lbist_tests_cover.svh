    // state code 7 with a parity bit that agrees, so only the code check can see it, in a state
    // with the CUT unclamped (back to IDLE) and with it clamped (on to RESET)
    task state_code_case(int where);
      string what;
      longint setup, q, u;
      logic [31:0] status;
      what = $sformatf("state code 7 in %s", state_text(where));
      set_config(3, 3, 2, MEET_SETTLE, 2, '0, $urandom | 32'h1);
      wr(LB_REG_IRQ_ENABLE, 32'h1 << LB_EV_DONE);
      chk_counts = 0;
      if (where == IN_IDLE || where == IN_REQUEST) begin
        system.set_mode(jf_lbist_system::ANSWER, 40, 40);
        clear_events();
        if (where == IN_REQUEST) begin
          wr(LB_REG_CTRL, 32'h1);
          q = host.last_done;
          model.count_run();
          sessions++;
        end else q = cycle;
        u = q + 8;
        after_edge(u);
        ->upset_state_code;
        tick(4);
        expect_eq({what, ": error_o rise"}, u + 1, first_after(ev_error_rise, q));
        if (where == IN_REQUEST)
          expect_eq({what, ": test_req_o fall"}, u + 1, first_after(ev_req_fall, q));
        tick(60);
        expect_eq({what, ": test_req_o rise after the fault"}, 0, count_between(ev_req_rise, u, cycle));
        expect_eq({what, ": SETUP"}, 0, ev_tm_rise.size());
        expect_eq({what, ": cut_iso_o rise"}, 0, ev_iso_rise.size());
        expect_eq({what, ": cut_rst_n_o fall"}, 0, ev_crst_fall.size());
      end else begin
        system.set_mode(jf_lbist_system::ANSWER, 2, 6);
        start_and_wait_setup(what, setup);
        if (setup < 0) return;
        u = abort_edge(where, setup) - 1;
        after_edge(u);
        ->upset_state_code;
        check_hand_back(what, u + 1, u + 2);
        expect_eq({what, ": error_o rise"}, u + 1, first_after(ev_error_rise, setup));
        expect_eq({what, ": fail_o"}, 0, ev_fail_rise.size());
      end
      model.intfault[LB_INT_STATE_PARITY] = 1;
      if (where == IN_IDLE) begin
        rd(LB_REG_STATUS, status);
        expect_eq({what, ": state"}, LB_ST_IDLE, status[LB_STATUS_STATE_LSB+:LB_STATE_W]);
        expect_eq({what, ": outcome"}, LB_OUT_ABORTED,
                  status[LB_STATUS_OUTCOME_LSB+:LB_OUTCOME_W]);
        model.outcome = LB_OUT_ABORTED;
        clear_all_events();
        model.events = '0;
        chk_counts = 1;
      end else finish_session(what, LB_OUT_ABORTED, 0);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      wr(LB_REG_INTFAULT, 32'hF);
      rd_check(LB_REG_INTFAULT, 32'(model.intfault));
      system.set_mode(jf_lbist_system::ANSWER);
    endtask

    task test_state_code_7();
      int states[4] = '{IN_IDLE, IN_REQUEST, IN_SHIFT, IN_CAPTURE};
      foreach (states[k]) state_code_case(states[k]);
      set_config(3, 2, 2, 2, 2);
      session("after the state code faults");
    endtask
