    // registers

    function logic [11:0] reg_addr(int k);
      return 12'(k * 4);
    endfunction

    task check_all_registers();
      for (int k = 0; k <= LB_REG_INTFAULT / 4; k++) begin
        logic [11:0] a;
        a = reg_addr(k);
        if (model.readable(a)) rd_check(a, model.read(a));
        else begin
          logic [31:0] data;
          host.read(a, data, 1);
          expect_eq($sformatf("read of unmapped 0x%03h", a), 0, data);
        end
      end
    endtask

    task test_registers();
      logic [31:0] data;
      logic [11:0] odd_addr[5] = '{12'h05C, 12'h100, 12'hFFC, 12'h002, 12'h009};
      check_all_registers();

      // unmapped and misaligned reads
      foreach (odd_addr[k]) begin
        host.read(odd_addr[k], data, 1);
        expect_eq($sformatf("read of 0x%03h", odd_addr[k]), 0, data);
      end

      // every configuration register takes a value in range
      for (int round = 0; round < 4; round++) begin
        wr(LB_REG_SHIFT_CFG, (32'($urandom_range(16, 2)) << LB_SHIFT_CFG_DIV_LSB) |
           (32'($urandom_range(15, 1)) << LB_SHIFT_CFG_SETTLE_LSB) |
           (32'($urandom_range(4, 1)) << LB_SHIFT_CFG_CAPTURE_LSB));
        wr(LB_REG_CHAIN_LEN, 32'($urandom_range(MAX_CHAIN_LEN, 1)));
        wr(LB_REG_PATTERNS, 32'($urandom_range((1 << PATTERN_W) - 1, 1)));
        wr(LB_REG_SEED, $urandom | 32'h1);
        wr(LB_REG_SIGNATURE_LO, $urandom);
        wr(LB_REG_SIGNATURE_HI, $urandom);
        wr(LB_REG_CHAIN_MASK_LO, $urandom);
        wr(LB_REG_CHAIN_MASK_HI, $urandom);
        wr(LB_REG_PERIOD, $urandom);
        wr(LB_REG_QUIESCE_TIMEOUT, $urandom);
        wr(LB_REG_IRQ_ENABLE, $urandom);
        check_all_registers();
      end

      // write-1-to-clear registers with nothing set stay 0
      wr(LB_REG_EVENT, 32'hF);
      wr(LB_REG_INTFAULT, 32'hF);
      check_all_registers();
      expect_true("no fault line high after register writes", !vif.fail && !vif.timeout && !vif.error);
    endtask

    task test_register_rules();
      logic [31:0] rdata;
      bit err, ok;
      logic [11:0] read_only[9] = '{LB_REG_ID, LB_REG_PARAMS, LB_REG_STATUS, LB_REG_MISR_LO,
                                    LB_REG_MISR_HI, LB_REG_PATTERN_DONE, LB_REG_RUN_COUNT,
                                    LB_REG_FAIL_COUNT, LB_REG_MISSED_COUNT};
      logic [11:0] odd_addr[4] = '{12'h05C, 12'h200, 12'h00A, 12'h011};
      int bad_div[4] = '{0, 1, 17, 31};
      int bad_capture[3] = '{0, 5, 7};

      // read-only registers refuse writes
      foreach (read_only[k]) wr(read_only[k], 32'hFFFF_FFFF);

      // unmapped and misaligned writes, and HI words below 64 chains
      foreach (odd_addr[k]) wr(odd_addr[k], 32'h5);
      wr(LB_REG_SIGNATURE_HI, 32'hA5A5_0001);
      wr(LB_REG_CHAIN_MASK_HI, 32'h0000_00F0);

      // out of range fields
      foreach (bad_div[k])
        wr(LB_REG_SHIFT_CFG, (32'(bad_div[k]) << LB_SHIFT_CFG_DIV_LSB) |
           (32'h3 << LB_SHIFT_CFG_SETTLE_LSB) | (32'h2 << LB_SHIFT_CFG_CAPTURE_LSB));
      wr(LB_REG_SHIFT_CFG, (32'h4 << LB_SHIFT_CFG_DIV_LSB) | (32'h2 << LB_SHIFT_CFG_CAPTURE_LSB));
      foreach (bad_capture[k])
        wr(LB_REG_SHIFT_CFG, (32'h4 << LB_SHIFT_CFG_DIV_LSB) | (32'h3 << LB_SHIFT_CFG_SETTLE_LSB) |
           (32'(bad_capture[k]) << LB_SHIFT_CFG_CAPTURE_LSB));
      wr(LB_REG_CHAIN_LEN, 32'h0);
      wr(LB_REG_CHAIN_LEN, 32'h1 << CHAIN_LEN_W);
      wr(LB_REG_PATTERNS, 32'h0);
      wr(LB_REG_PATTERNS, 32'h1 << PATTERN_W);
      wr(LB_REG_SEED, 32'h0);

      // reserved bits are ignored
      wr(LB_REG_SHIFT_CFG, 32'hFFF8_F0E0 | (32'h5 << LB_SHIFT_CFG_DIV_LSB) |
         (32'h7 << LB_SHIFT_CFG_SETTLE_LSB) | (32'h3 << LB_SHIFT_CFG_CAPTURE_LSB));
      wr(LB_REG_CHAIN_LEN, 32'hFFFF_0000 | 32'(MAX_CHAIN_LEN));
      wr(LB_REG_QUIESCE_TIMEOUT, 32'hFF00_0000);
      check_all_registers();

      // strobes and protection
      host.transfer(1, LB_REG_SEED, 32'h7777_0001, 4'h7, 3'b001, rdata, err, ok);
      expect_true("write with pstrb 4'h7 refused", ok && err);
      host.transfer(1, LB_REG_SEED, 32'h7777_0001, 4'hF, 3'b000, rdata, err, ok);
      expect_true("unprivileged write refused", ok && err);
      host.transfer(1, LB_REG_CTRL, 32'h1, 4'h1, 3'b001, rdata, err, ok);
      expect_true("START with pstrb 4'h1 refused", ok && err);
      tick(10);
      expect_true("a refused START requests nothing", !vif.test_req);
      check_all_registers();

      // back-to-back transfers and gaps
      host.set_gaps(0, 3);
      for (int k = 0; k < 40; k++) begin
        logic [11:0] a;
        a = reg_addr($urandom_range(LB_REG_INTFAULT / 4, 0));
        if ($urandom_range(1, 0) && a != LB_REG_CTRL && a != LB_REG_EVENT && a != LB_REG_INTFAULT)
          wr(a, $urandom);
        else if (model.readable(a)) rd_check(a, model.read(a));
      end
      host.set_gaps(0, 0);
      check_all_registers();
    endtask

    // sessions

    task test_session_pass();
      set_config(4, 3, 2, 2, 2);
      session("pass 1");
      session("pass 2");
      set_config(3, 2, 3, 1, 1, 64'h0000_0000_0000_0005);
      session("pass 3");
    endtask

    // start-up check: a wrong SIGNATURE must fail, the right one pass
    task test_startup_check();
      set_config(4, 2, 2, 1, 2);
      session("wrong signature", 1);
      expect_eq("FAIL_COUNT after the check", 1, model.fail_count);
      session("right signature", 0);
    endtask

    function logic [63:0] random_mask();
      return {$urandom, $urandom} & model.chain_bits();
    endfunction

    task test_signature_masks();
      logic [63:0] masks[$];
      masks.push_back('0);
      masks.push_back(model.chain_bits() & ~64'h1);
      masks.push_back(64'h1);
      masks.push_back(64'h1 << (NUM_CHAINS - 1));
      for (int k = 0; k < 3; k++) masks.push_back(random_mask());
      foreach (masks[k]) begin
        set_config(3, 2, 2, 1, 2, masks[k], $urandom | 32'h1);
        session($sformatf("mask 0x%016h", masks[k]));
        if (k == 1) session($sformatf("mask 0x%016h, wrong signature", masks[k]), 1);
      end
    endtask

    task test_signature_shift_settle();
      int divs[2] = '{2, 16};
      int settles[2] = '{1, 15};
      foreach (divs[i])
        foreach (settles[j]) begin
          int div, settle;
          div = divs[i];
          settle = settles[j];
          set_config(3, 2, div, settle, 2, random_mask(), $urandom | 32'h1);
          session($sformatf("SHIFT_DIV %0d SE_SETTLE %0d", div, settle));
        end
      set_config(2, 2, 7, 4, 3, '0, $urandom | 32'h1);
      session("SHIFT_DIV 7 SE_SETTLE 4");
    endtask

    task test_signature_capture();
      for (int cap = 1; cap <= 4; cap++) begin
        set_config(3, 3, 2, 2, cap, '0, $urandom | 32'h1);
        session($sformatf("CAPTURE_PULSES %0d", cap));
      end
    endtask

    task test_signature_patterns();
      int many;
      many = (1 << PATTERN_W) - 1 < 150 ? (1 << PATTERN_W) - 1 : 150;
      set_config(3, 1, 2, 1, 2, '0, $urandom | 32'h1);
      session("PATTERNS 1");
      set_config(2, many, 2, 1, 2, random_mask(), $urandom | 32'h1);
      session($sformatf("PATTERNS %0d", many));
      measure($sformatf("PATTERNS 1 and %0d bit-exact", many));
    endtask

    task test_signature_chain_len();
      int lens[3] = '{1, 2, 5};
      foreach (lens[k]) begin
        int len;
        len = lens[k];
        set_config(len, 3, 2, 1, 2, '0, $urandom | 32'h1);
        session($sformatf("CHAIN_LEN %0d", len));
        set_config(len, 2, 3, 2, 1, random_mask(), $urandom | 32'h1);
        session($sformatf("CHAIN_LEN %0d masked", len));
      end
    endtask

    task test_chain_len_max();
      cycle_limit = 400_000;
      set_config(MAX_CHAIN_LEN, 1, 2, 1, 1, random_mask(), $urandom | 32'h1);
      session($sformatf("CHAIN_LEN %0d", MAX_CHAIN_LEN));
      measure($sformatf("CHAIN_LEN %0d bit-exact, test time exact", MAX_CHAIN_LEN));
    endtask

    // X sources on two chains: masked they leave the signature exact, unmasked the model
    // refuses to predict it
    task test_mask_x_sources();
      logic [63:0] x_mask;
      scan_result_t r;
      x_mask = '0;
      for (int c = 0; c < NUM_CHAINS; c++) if (is_x_chain(c, NUM_CHAINS)) x_mask[c] = 1;
      set_config(4, 3, 2, 1, 1, '0, 32'hC0FF_EE01);
      r = model.run_scan(no_fault(), 1);
      expect_true("model: unmasked X sources reach the signature", r.x_seen);
      set_config(4, 3, 2, 1, 1, x_mask, 32'hC0FF_EE01);
      session("X chains masked", 0, 1);
      session("X chains masked, again", 0, 1);
      set_config(5, 2, 2, 2, 1, x_mask | random_mask(), 32'h0BAD_CAFE);
      session("X chains and others masked", 0, 1);
    endtask
