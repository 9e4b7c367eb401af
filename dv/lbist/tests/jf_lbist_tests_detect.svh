    // stuck-at detection

    int unsigned detected = 0;
    int unsigned undetected = 0;

    // One session with fault f in the CUT and the fault-free signature programmed. The model
    // decides whether the fault is detected, and the session must FAIL exactly then. Returns
    // the model's verdict.
    task fault_session(fault_t f, output bit predicted);
      session_opt_t opt;
      session_t r;
      scan_result_t good, bad;
      good = model.run_scan(no_fault(), 0);
      bad = model.run_scan(f, 0);
      predicted = ((good.misr ^ bad.misr) & model.misr_bits()) != 0;
      if (predicted) detected++;
      else undetected++;
      opt = '{default: 0};
      opt.use_signature = 1;
      opt.signature = good.misr;
      cut_fault = f;
      run_session(fault_text(f), opt, r);
      cut_fault = no_fault();
      expect_eq({fault_text(f), ": outcome"}, predicted ? LB_OUT_FAIL : LB_OUT_PASS, r.outcome);
    endtask

    function fault_t make_fault(site_t site, int chain, int index, int pin, bit value);
      fault_t f;
      f.site = site;
      f.chain = chain;
      f.index = index;
      f.pin = pin;
      f.value = value;
      return f;
    endfunction

    task test_detect_cut_faults();
      bit predicted;
      int faults;
      site_t sites[3] = '{SITE_Q, SITE_D, SITE_PIN};
      faults = NUM_CHAINS == 64 ? 24 : 32;
      set_config(4, 4, 2, 1, 2, '0, 32'h5EED_0001);
      for (int k = 0; k < faults; k++) begin
        fault_t f;
        f = make_fault(sites[k%3], $urandom_range(NUM_CHAINS - 1, 0), $urandom_range(3, 0),
                       $urandom_range(2, 0), 1'($urandom));
        fault_session(f, predicted);
      end

      // one pulse tests stuck-at faults only, two launch and capture
      set_config(3, 2, 2, 1, 1, '0, 32'h5EED_0002);
      for (int k = 0; k < 8; k++) begin
        fault_t f;
        f = make_fault(sites[k%3], $urandom_range(NUM_CHAINS - 1, 0), $urandom_range(2, 0),
                       $urandom_range(2, 0), 1'($urandom));
        fault_session(f, predicted);
      end
      measure($sformatf("%0d faults the model predicts detected gave FAIL, %0d others gave PASS",
                        detected, undetected));
    endtask

    // every stuck-at fault on a scan-in, a scan-out and a chain link must fail
    task test_detect_scan_paths();
      bit predicted;
      int len;
      len = 3;
      set_config(len, 8, 2, 1, 2, '0, 32'h5CA7_0001);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int v = 0; v < 2; v++) begin
          fault_session(make_fault(SITE_SCAN_IN, c, 0, 0, 1'(v)), predicted);
          expect_true($sformatf("model: scan-in of chain %0d stuck-at-%0d detected", c, v), predicted);
          fault_session(make_fault(SITE_SCAN_OUT, c, 0, 0, 1'(v)), predicted);
          expect_true($sformatf("model: scan-out of chain %0d stuck-at-%0d detected", c, v), predicted);
          for (int j = 1; j < len; j++) begin
            fault_session(make_fault(SITE_LINK, c, j, 0, 1'(v)), predicted);
            expect_true($sformatf("model: link %0d of chain %0d stuck-at-%0d detected", j, c, v),
                        predicted);
          end
        end
      end
      measure($sformatf("%0d scan-in, scan-out and link faults, every one FAIL", detected));
      expect_eq("scan path faults the model left undetected", 0, undetected);
    endtask

    // LB-1: the last flop of a chain is observed at CHAIN_LEN 1 and 2, by a fault on its output
    // and by a fault on the capture net that only it sees
    task test_lb1_last_flop();
      bit predicted;
      int chains[2];
      chains = '{0, NUM_CHAINS - 1};
      for (int len = 1; len <= 2; len++) begin
        foreach (chains[k]) begin
          int seen_d;
          set_config(len, 4, 2, 1, 1, '0, 32'h1A57_0000 + 32'(len));
          for (int v = 0; v < 2; v++) begin
            fault_session(make_fault(SITE_Q, chains[k], len - 1, 0, 1'(v)), predicted);
            expect_true($sformatf("model: last flop of chain %0d at CHAIN_LEN %0d stuck-at-%0d detected",
                                  chains[k], len, v), predicted);
          end
          seen_d = 0;
          for (int v = 0; v < 2; v++) begin
            fault_session(make_fault(SITE_D, chains[k], len - 1, 0, 1'(v)), predicted);
            seen_d += predicted;
          end
          expect_true($sformatf("model: capture net of the last flop of chain %0d at CHAIN_LEN %0d observed",
                                chains[k], len), seen_d > 0);
        end
      end
      measure($sformatf("CHAIN_LEN 1 and 2: %0d last-flop faults gave FAIL, %0d gave PASS", detected,
                        undetected));
    endtask
