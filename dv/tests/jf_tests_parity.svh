  `define JF_DUT $root.jf_tb_top.dut

  typedef enum int {
    SITE_COUNT,
    SITE_LEVEL,
    SITE_GATED,
    SITE_OCC,
    SITE_STATUS,
    SITE_INPUT_PARITY,
    SITE_BUCKET,
    SITE_ESC,
    SITE_CODE,
    SITE_FAULT_PARITY,
    SITE_FATAL_REQ,
    SITE_INT_OCC,
    SITE_REC_OCC,
    SITE_REC_LEVEL,
    SITE_REQ_PARITY,
    SITE_PAIR_STATE,
    SITE_PAIR_PARITY,
    SITE_TS_A,
    SITE_TS_B,
    SITE_TS_C,
    SITE_SEEN,
    SITE_ACK_PREVIOUS,
    SITE_PIN_ASSERTED,
    SITE_SYNC_STARTED,
    SITE_SYNC_FILLED,
    SITE_LEAK_COUNT,
    SITE_TICK,
    SITE_LEAK_PARITY,
    SITE_INTERNAL_PREVIOUS,
    SITE_INTERNAL_PARITY,
    SITE_DONE_EVENT,
    SITE_ISOLATED_EVENT,
    SITE_EVENT_PARITY,
    SITE_QUEUE_TS_PARITY,
    SITE_QUEUE_CHUNK_PARITY,
    SITE_QUEUE_HEAD_VECTOR,
    SITE_QUEUE_TAIL_VECTOR,
    SITE_QUEUE_TAIL_TS_PARITY,
    SITE_QUEUE_TIMESTAMP,
    SITE_FIFO_HEAD,
    SITE_MISMATCH,
    SITE_REGS_DETECTOR,
    SITE_INPUT_DETECTOR,
    SITE_POLICY_DETECTOR,
    SITE_PAIR_DETECTOR,
    SITE_LOG_DETECTOR,
    SITE_LOG_VOTE_DETECTOR,
    SITE_CORE_VOTE_DETECTOR,
    SITE_PAIR_ANY_STATE,
    SITE_PAIR_ANY_ATTEMPT,
    SITE_PAIR_ANY_REQ,
    SITE_PAIR_ANY_ISOLATE,
    SITE_PAIR_ANY_PARITY,
    SITE_LOG_PLACE0,
    SITE_LOG_PLACE1,
    SITE_STORE_WORD,
    SITE_STORE_READ,
    SITE_STORE_BYPASS,
    SITE_QUEUE_OCCUPANCY,
    SITE_QUEUE_NEXT_INDEX,
    SITE_QUEUE_CONTROL_PARITY,
    SITE_FIFO_COUNT,
    SITE_FIFO_READ_POINTER,
    SITE_FIFO_WRITE_POINTER,
    SITE_FIFO_HEAD_VALID,
    SITE_FIFO_BYPASS_FLAG,
    SITE_FIFO_CONTROL_PARITY,
    SITE_OVERFLOW_GROUP,
    SITE_OVERFLOW_PART,
    SITE_OVERFLOW_TOTAL,
    SITE_OVERFLOW_GROUP_PARITY,
    SITE_OVERFLOW_PART_PARITY,
    SITE_OVERFLOW_TOTAL_PARITY,
    SITE_OVERFLOW_COUNT,
    SITE_OVERFLOW_GREW,
    SITE_OVERFLOW_COUNT_PARITY,
    SITE_FIRST_VALID,
    SITE_FIRST_INDEX,
    SITE_FIRST_CODE,
    SITE_FIRST_TS,
    SITE_FIRST_PARITY,
    SITE_APB_PREADY,
    SITE_APB_PSLVERR,
    SITE_APB_WRITE_DATA,
    SITE_APB_INDEX,
    SITE_APB_READ_BAD,
    SITE_APB_KEY_ARMED,
    SITE_APB_CONTROL_PARITY,
    SITE_COMMAND,
    SITE_READ_SELECT,
    SITE_READ_DATA,
    SITE_READ_PARITY,
    SITE_EVENT_FLOP,
    SITE_INTFAULT_FLOP,
    SITE_IRQ_FLOP,
    SITE_EVENT_FLOP_PARITY,
    SITE_QUEUE_OCCUPANCY_B,
    SITE_QUEUE_NEXT_INDEX_B,
    SITE_FIFO_COUNT_B,
    SITE_FIFO_READ_POINTER_B,
    SITE_FIFO_WRITE_POINTER_B,
    SITE_FIFO_HEAD_VALID_B,
    SITE_FIFO_BYPASS_FLAG_B,
    SITE_APB_STATE,
    SITE_APB_STATE_B,
    SITE_APB_STATE_PARITY,
    SITE_ACK_SYNC_DETECTOR,
    SITE_RST_SYNC_DETECTOR,
    SITE_RST_DIFFER
  } upset_site_e;

  // configuration words under parity
  localparam int NUM_CFG_WORDS = 18;
  localparam int QUEUE_FAULT = 6;
  localparam int QUEUE_SECOND_FAULT = 9;
  localparam int QUEUE_FATAL_FAULT = 10;

  function logic [11:0] cfg_word_addr(int word);
    case (word)
      0: return REG_CTRL;
      1: return REG_ALARM_TIMEOUT;
      2: return REG_ERR_CFG;
      3: return REG_ERR_PERIOD;
      4: return REG_ERR_MIN;
      5: return REG_RST_TIMEOUT;
      6: return REG_RB_CFG;
      7: return REG_RB_WINDOW;
      8: return REG_RB_TIMEOUT;
      9: return REG_EVENT_EN;
      10, 11, 12, 13: return REG_ESC_PROF0 + 12'(4 * (word - 10));
      14: return REG_INJECT0;
      15: return REG_POLICY0;
      16: return REG_POLICY0 + 12'(4 * 15);
      default: return REG_LOCK;
    endcase
  endfunction

  function string cfg_word_name(int word);
    case (word)
      0: return "CTRL";
      1: return "ALARM_TIMEOUT";
      2: return "ERR_CFG";
      3: return "ERR_PERIOD";
      4: return "ERR_MIN";
      5: return "RST_TIMEOUT";
      6: return "RB_CFG";
      7: return "RB_WINDOW";
      8: return "RB_TIMEOUT";
      9: return "EVENT_EN";
      10, 11, 12, 13: return $sformatf("ESC_PROF%0d", word - 10);
      14: return "INJECT0";
      15: return "POLICY0";
      16: return "POLICY15";
      default: return "LOCK";
    endcase
  endfunction

  // flips bit 0 of the stored value, or the stored parity
  task deposit_cfg_word(int word, bit parity);
    case (word)
      0:
      if (parity) `JF_DUT.u_regs.u_cfg.u_ctrl.parity_q <= !`JF_DUT.u_regs.u_cfg.u_ctrl.parity_q;
      else `JF_DUT.u_regs.u_cfg.u_ctrl.value_q[0] <= !`JF_DUT.u_regs.u_cfg.u_ctrl.value_q[0];
      1:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_alarm_timeout.parity_q <=
            !`JF_DUT.u_regs.u_cfg.u_alarm_timeout.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_alarm_timeout.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.u_alarm_timeout.value_q[0];
      2:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_err_cfg.parity_q <= !`JF_DUT.u_regs.u_cfg.u_err_cfg.parity_q;
      else `JF_DUT.u_regs.u_cfg.u_err_cfg.value_q[0] <= !`JF_DUT.u_regs.u_cfg.u_err_cfg.value_q[0];
      3:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_err_period.parity_q <= !`JF_DUT.u_regs.u_cfg.u_err_period.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_err_period.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.u_err_period.value_q[0];
      4:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_err_min.parity_q <= !`JF_DUT.u_regs.u_cfg.u_err_min.parity_q;
      else `JF_DUT.u_regs.u_cfg.u_err_min.value_q[0] <= !`JF_DUT.u_regs.u_cfg.u_err_min.value_q[0];
      5:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_rst_timeout.parity_q <=
            !`JF_DUT.u_regs.u_cfg.u_rst_timeout.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_rst_timeout.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.u_rst_timeout.value_q[0];
      6:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_rb_cfg.parity_q <= !`JF_DUT.u_regs.u_cfg.u_rb_cfg.parity_q;
      else `JF_DUT.u_regs.u_cfg.u_rb_cfg.value_q[0] <= !`JF_DUT.u_regs.u_cfg.u_rb_cfg.value_q[0];
      7:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_rb_window.parity_q <= !`JF_DUT.u_regs.u_cfg.u_rb_window.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_rb_window.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.u_rb_window.value_q[0];
      8:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_rb_timeout.parity_q <= !`JF_DUT.u_regs.u_cfg.u_rb_timeout.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_rb_timeout.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.u_rb_timeout.value_q[0];
      9:
      if (parity)
        `JF_DUT.u_regs.u_cfg.u_event_en.parity_q <= !`JF_DUT.u_regs.u_cfg.u_event_en.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.u_event_en.value_q[0] <= !`JF_DUT.u_regs.u_cfg.u_event_en.value_q[0];
      10:
      if (parity)
        `JF_DUT.u_regs.u_cfg.g_prof[0].u_prof.parity_q <=
            !`JF_DUT.u_regs.u_cfg.g_prof[0].u_prof.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.g_prof[0].u_prof.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.g_prof[0].u_prof.value_q[0];
      11:
      if (parity)
        `JF_DUT.u_regs.u_cfg.g_prof[1].u_prof.parity_q <=
            !`JF_DUT.u_regs.u_cfg.g_prof[1].u_prof.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.g_prof[1].u_prof.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.g_prof[1].u_prof.value_q[0];
      12:
      if (parity)
        `JF_DUT.u_regs.u_cfg.g_prof[2].u_prof.parity_q <=
            !`JF_DUT.u_regs.u_cfg.g_prof[2].u_prof.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.g_prof[2].u_prof.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.g_prof[2].u_prof.value_q[0];
      13:
      if (parity)
        `JF_DUT.u_regs.u_cfg.g_prof[3].u_prof.parity_q <=
            !`JF_DUT.u_regs.u_cfg.g_prof[3].u_prof.parity_q;
      else
        `JF_DUT.u_regs.u_cfg.g_prof[3].u_prof.value_q[0] <=
            !`JF_DUT.u_regs.u_cfg.g_prof[3].u_prof.value_q[0];
      14:
      if (parity)
        `JF_DUT.u_regs.u_policy.g_inject[0].u_word.parity_q <=
            !`JF_DUT.u_regs.u_policy.g_inject[0].u_word.parity_q;
      else
        `JF_DUT.u_regs.u_policy.g_inject[0].u_word.value_q[0] <=
            !`JF_DUT.u_regs.u_policy.g_inject[0].u_word.value_q[0];
      15:
      if (parity)
        `JF_DUT.u_regs.u_policy.g_policy[0].u_word.parity_q <=
            !`JF_DUT.u_regs.u_policy.g_policy[0].u_word.parity_q;
      else
        `JF_DUT.u_regs.u_policy.g_policy[0].u_word.value_q[0] <=
            !`JF_DUT.u_regs.u_policy.g_policy[0].u_word.value_q[0];
      16:
      if (parity)
        `JF_DUT.u_regs.u_policy.g_policy[15].u_word.parity_q <=
            !`JF_DUT.u_regs.u_policy.g_policy[15].u_word.parity_q;
      else
        `JF_DUT.u_regs.u_policy.g_policy[15].u_word.value_q[0] <=
            !`JF_DUT.u_regs.u_policy.g_policy[15].u_word.value_q[0];
      default:
      if (parity) `JF_DUT.u_regs.u_apb.u_lock.parity_q <= !`JF_DUT.u_regs.u_apb.u_lock.parity_q;
      else `JF_DUT.u_regs.u_apb.u_lock.value_q[0] <= !`JF_DUT.u_regs.u_apb.u_lock.value_q[0];
    endcase
  endtask

  // internal-fault bit that reports a site, -1 where the flip is never read
  function int site_detector(upset_site_e site);
    case (site)
      SITE_COUNT, SITE_LEVEL, SITE_GATED, SITE_OCC, SITE_STATUS, SITE_INPUT_PARITY,
          SITE_INPUT_DETECTOR:
      return INT_INPUT_PARITY;
      SITE_BUCKET, SITE_ESC, SITE_CODE, SITE_FAULT_PARITY, SITE_FATAL_REQ, SITE_INT_OCC,
          SITE_REC_OCC, SITE_REC_LEVEL, SITE_REQ_PARITY, SITE_LEAK_COUNT, SITE_TICK,
          SITE_LEAK_PARITY, SITE_POLICY_DETECTOR:
      return INT_POLICY_PARITY;
      SITE_PAIR_STATE, SITE_PAIR_PARITY, SITE_DONE_EVENT, SITE_ISOLATED_EVENT,
          SITE_EVENT_PARITY, SITE_PAIR_DETECTOR:
      return INT_PAIR_PARITY;
      SITE_TS_A, SITE_TS_B, SITE_TS_C, SITE_SEEN, SITE_ACK_PREVIOUS, SITE_PIN_ASSERTED,
          SITE_SYNC_STARTED, SITE_SYNC_FILLED, SITE_LOG_VOTE_DETECTOR,
          SITE_CORE_VOTE_DETECTOR:
      return INT_VOTE;
      SITE_QUEUE_TS_PARITY, SITE_QUEUE_CHUNK_PARITY, SITE_QUEUE_HEAD_VECTOR,
          SITE_QUEUE_TAIL_VECTOR, SITE_QUEUE_TAIL_TS_PARITY, SITE_QUEUE_TIMESTAMP, SITE_FIFO_HEAD,
          SITE_INTERNAL_PREVIOUS, SITE_INTERNAL_PARITY, SITE_LOG_DETECTOR:
      return INT_LOG_PARITY;
      SITE_MISMATCH: return INT_MISMATCH;
      SITE_REGS_DETECTOR: return INT_CFG_PARITY;
      default: return gap_site_detector(site);
    endcase
  endfunction

  // edges from the flip to the detector: a detector flop is set by the flip itself
  function int site_lag(upset_site_e site);
    case (site)
      SITE_MISMATCH, SITE_REGS_DETECTOR, SITE_INPUT_DETECTOR, SITE_POLICY_DETECTOR,
          SITE_PAIR_DETECTOR, SITE_LOG_DETECTOR, SITE_LOG_VOTE_DETECTOR,
          SITE_CORE_VOTE_DETECTOR, SITE_ACK_SYNC_DETECTOR, SITE_RST_SYNC_DETECTOR:
      return 0;
      default: return 1;
    endcase
  endfunction

  // a flip of a tail site with an entry queued lands in the empty slot behind it
  function bit site_needs_queue_entry(upset_site_e site);
    return site == SITE_QUEUE_TS_PARITY || site == SITE_QUEUE_CHUNK_PARITY ||
        site == SITE_QUEUE_TAIL_TS_PARITY || site == SITE_QUEUE_TAIL_VECTOR;
  endfunction

  // The bound checkers assume consistent parity. Verilator 5.052 ignores the scope and turns
  // off every assertion, so they are turned back on as soon as the upset is repaired.
  task checkers_off();
    $assertoff(0, `JF_DUT);
  endtask

  // An upset that breaks a running count, such as the log conservation, keeps them off until
  // the end of the test.
  bit checkers_held_off = 0;

  task checkers_on();
    if (!checkers_held_off) $asserton(0, `JF_DUT);
  endtask

  // One bit flipped in the design and the same upset given to the model, unless the flipped
  // word holds no entry. Called at a falling edge, so the flip lands between two edges.
  task upset(upset_site_e site, int fault = 0, int bit_index = 0, bit read = 1);
    int detector;
    detector = site_detector(site);
    checkers_off();
    if (site >= SITE_PAIR_ANY_STATE) begin
      gap_upset(site, fault, bit_index);
      return;
    end
    case (site)
      SITE_COUNT: begin
        `JF_DUT.u_input.count_q[fault*FILTER_W+bit_index] <=
            !`JF_DUT.u_input.count_q[fault*FILTER_W+bit_index];
        model.filter_count[fault][bit_index] = !model.filter_count[fault][bit_index];
      end
      SITE_LEVEL: begin
        `JF_DUT.u_input.level_q[fault] <= !`JF_DUT.u_input.level_q[fault];
        model.level[fault] = !model.level[fault];
      end
      SITE_GATED: begin
        `JF_DUT.u_input.gated_q[fault] <= !`JF_DUT.u_input.gated_q[fault];
        model.gated[fault] = !model.gated[fault];
      end
      SITE_OCC: begin
        `JF_DUT.u_input.occ_q[fault] <= !`JF_DUT.u_input.occ_q[fault];
        model.occ[fault] = !model.occ[fault];
      end
      SITE_STATUS: begin
        `JF_DUT.u_input.status_q[fault] <= !`JF_DUT.u_input.status_q[fault];
        model.status[fault] = !model.status[fault];
      end
      SITE_INPUT_PARITY: `JF_DUT.u_input.parity_q[fault] <= !`JF_DUT.u_input.parity_q[fault];
      SITE_BUCKET: begin
        `JF_DUT.u_policy.bucket_q[fault*BUCKET_W+bit_index] <=
            !`JF_DUT.u_policy.bucket_q[fault*BUCKET_W+bit_index];
        model.bucket[fault][bit_index] = !model.bucket[fault][bit_index];
      end
      SITE_ESC: begin
        `JF_DUT.u_policy.esc_q[fault] <= !`JF_DUT.u_policy.esc_q[fault];
        model.esc[fault] = !model.esc[fault];
      end
      SITE_CODE: begin
        `JF_DUT.u_policy.code_q[fault*CODE_W+bit_index] <=
            !`JF_DUT.u_policy.code_q[fault*CODE_W+bit_index];
        model.upset_code(fault, 3'(1 << bit_index));
      end
      SITE_FAULT_PARITY:
      `JF_DUT.u_policy.fault_parity_q[fault] <= !`JF_DUT.u_policy.fault_parity_q[fault];
      SITE_FATAL_REQ: begin
        `JF_DUT.u_policy.fatal_req_q <= !`JF_DUT.u_policy.fatal_req_q;
        model.fatal_req = !model.fatal_req;
      end
      SITE_INT_OCC: begin
        `JF_DUT.u_policy.int_occ_q <= !`JF_DUT.u_policy.int_occ_q;
        model.int_occ = !model.int_occ;
      end
      SITE_REC_OCC: begin
        `JF_DUT.u_policy.rec_occ_q[bit_index] <= !`JF_DUT.u_policy.rec_occ_q[bit_index];
        model.rec_occ[bit_index] = !model.rec_occ[bit_index];
      end
      SITE_REC_LEVEL: begin
        `JF_DUT.u_policy.rec_level_q[bit_index] <= !`JF_DUT.u_policy.rec_level_q[bit_index];
        model.rec_level[bit_index] = !model.rec_level[bit_index];
      end
      SITE_REQ_PARITY: `JF_DUT.u_policy.req_parity_q <= !`JF_DUT.u_policy.req_parity_q;
      SITE_PAIR_STATE: begin
        `JF_DUT.u_rollback.gen_pair[0].u_pair.state_q[bit_index] <=
            !`JF_DUT.u_rollback.gen_pair[0].u_pair.state_q[bit_index];
        model.pairs[0].state[bit_index] = !model.pairs[0].state[bit_index];
      end
      SITE_PAIR_PARITY:
      `JF_DUT.u_rollback.gen_pair[0].u_pair.parity_q <=
          !`JF_DUT.u_rollback.gen_pair[0].u_pair.parity_q;
      SITE_TS_A: `JF_DUT.u_log.u_ts_a.count_q[bit_index] <= !`JF_DUT.u_log.u_ts_a.count_q[bit_index];
      SITE_TS_B: `JF_DUT.u_log.u_ts_b.count_q[bit_index] <= !`JF_DUT.u_log.u_ts_b.count_q[bit_index];
      SITE_TS_C: `JF_DUT.u_log.u_ts_c.count_q[bit_index] <= !`JF_DUT.u_log.u_ts_c.count_q[bit_index];
      SITE_SEEN: `JF_DUT.u_core.seen_q[bit_index] <= !`JF_DUT.u_core.seen_q[bit_index];
      SITE_ACK_PREVIOUS:
      `JF_DUT.u_core.ack_prev_q[bit_index] <= !`JF_DUT.u_core.ack_prev_q[bit_index];
      SITE_PIN_ASSERTED:
      `JF_DUT.u_core.pin_asserted_q[bit_index] <= !`JF_DUT.u_core.pin_asserted_q[bit_index];
      SITE_SYNC_STARTED:
      `JF_DUT.u_core.sync_started_q[bit_index] <= !`JF_DUT.u_core.sync_started_q[bit_index];
      SITE_SYNC_FILLED:
      `JF_DUT.u_core.sync_filled_q[bit_index] <= !`JF_DUT.u_core.sync_filled_q[bit_index];
      SITE_LEAK_COUNT: begin
        `JF_DUT.u_policy.leak_count_q[fault*TIMER_W+bit_index] <=
            !`JF_DUT.u_policy.leak_count_q[fault*TIMER_W+bit_index];
        model.leak_count[fault][bit_index] = !model.leak_count[fault][bit_index];
      end
      SITE_TICK: begin
        `JF_DUT.u_policy.tick_q[fault] <= !`JF_DUT.u_policy.tick_q[fault];
        model.tick[fault] = !model.tick[fault];
      end
      SITE_LEAK_PARITY:
      `JF_DUT.u_policy.leak_parity_q[fault] <= !`JF_DUT.u_policy.leak_parity_q[fault];

      // a live detector read as newly risen is logged again
      SITE_INTERNAL_PREVIOUS: begin
        `JF_DUT.u_log.internal_q[bit_index] <= !`JF_DUT.u_log.internal_q[bit_index];
        if (model.detect[bit_index] && !model.detect_before[bit_index])
          tb_error("testbench: an upset that hides a rising detector is not modelled");
        else if (model.detect[bit_index])
          model.upset_code(NUM_FAULTS + bit_index, {1'b0, SEV_FATAL});
      end
      SITE_INTERNAL_PARITY: `JF_DUT.u_log.internal_par_q <= !`JF_DUT.u_log.internal_par_q;
      SITE_DONE_EVENT: begin
        `JF_DUT.u_rollback.done_q <= !`JF_DUT.u_rollback.done_q;
        model.rb_done_pulse = !model.rb_done_pulse;
      end
      SITE_ISOLATED_EVENT: begin
        `JF_DUT.u_rollback.isolated_q <= !`JF_DUT.u_rollback.isolated_q;
        model.isolated_pulse = !model.isolated_pulse;
      end
      SITE_EVENT_PARITY: `JF_DUT.u_rollback.event_par_q <= !`JF_DUT.u_rollback.event_par_q;
      SITE_QUEUE_TS_PARITY:
      `JF_DUT.u_log.u_queue.head_ts_par_q <= !`JF_DUT.u_log.u_queue.head_ts_par_q;
      SITE_QUEUE_CHUNK_PARITY:
      `JF_DUT.u_log.u_queue.head_par_q[bit_index] <= !`JF_DUT.u_log.u_queue.head_par_q[bit_index];
      SITE_QUEUE_HEAD_VECTOR:
      `JF_DUT.u_log.u_queue.head_vec_q[bit_index] <= !`JF_DUT.u_log.u_queue.head_vec_q[bit_index];
      SITE_QUEUE_TAIL_VECTOR:
      `JF_DUT.u_log.u_queue.tail_vec_q[bit_index] <= !`JF_DUT.u_log.u_queue.tail_vec_q[bit_index];
      SITE_QUEUE_TAIL_TS_PARITY:
      `JF_DUT.u_log.u_queue.tail_ts_par_q <= !`JF_DUT.u_log.u_queue.tail_ts_par_q;
      SITE_QUEUE_TIMESTAMP:
      `JF_DUT.u_log.u_queue.head_ts_q[bit_index] <= !`JF_DUT.u_log.u_queue.head_ts_q[bit_index];
      SITE_FIFO_HEAD:
      `JF_DUT.u_log.u_fifo.head_q[bit_index] <= !`JF_DUT.u_log.u_fifo.head_q[bit_index];
      SITE_MISMATCH: `JF_DUT.u_core.mm_q <= !`JF_DUT.u_core.mm_q;
      SITE_REGS_DETECTOR: `JF_DUT.u_regs.parity_err_q <= !`JF_DUT.u_regs.parity_err_q;
      SITE_INPUT_DETECTOR: `JF_DUT.u_input.parity_err_q <= !`JF_DUT.u_input.parity_err_q;
      SITE_POLICY_DETECTOR: `JF_DUT.u_policy.parity_err_q <= !`JF_DUT.u_policy.parity_err_q;
      SITE_PAIR_DETECTOR: `JF_DUT.u_rollback.parity_err_q <= !`JF_DUT.u_rollback.parity_err_q;
      SITE_LOG_DETECTOR: `JF_DUT.u_log.parity_err_q <= !`JF_DUT.u_log.parity_err_q;
      SITE_LOG_VOTE_DETECTOR: `JF_DUT.u_log.vote_err_q <= !`JF_DUT.u_log.vote_err_q;
      SITE_CORE_VOTE_DETECTOR: `JF_DUT.u_core.vote_err_q <= !`JF_DUT.u_core.vote_err_q;
      default: ;
    endcase

    // detection in the model
    if (detector < 0 || !read) return;
    case (site)
      SITE_QUEUE_TS_PARITY: model.upset_queue_entry(0, 1);
      SITE_QUEUE_TIMESTAMP: model.upset_queue_entry(0, 1, bit_index);
      SITE_QUEUE_CHUNK_PARITY: model.upset_queue_entry(0, 0);
      SITE_QUEUE_TAIL_TS_PARITY: model.upset_queue_entry(1, 1);
      SITE_QUEUE_HEAD_VECTOR, SITE_QUEUE_TAIL_VECTOR: begin
        if (model.queue.size() > (site == SITE_QUEUE_TAIL_VECTOR ? 1 : 0))
          tb_error("testbench: a code flip in a queued entry is not modelled");
        model.internal_detect_next(detector);
      end
      SITE_FIFO_HEAD: model.internal_detect_head_next(detector);
      default:
      if (site_lag(site) == 0) model.internal_detect(detector);
      else model.internal_detect_next(detector);
    endcase
  endtask

  function int fifo_head_msb();
    return $bits(`JF_DUT.u_log.u_fifo.head_q) - 1;
  endfunction

  // setup shared by the tests
  task parity_bring_up();
    bring_up();
    host_gaps(0, 0);
    wr(REG_EVENT_EN, 32'h1 << EV_INTERNAL);
  endtask

  // occurrences of QUEUE_FAULT and the faults above it, pushed into the queue at edge cycle
  task queue_entry_at(longint cycle, int count = 1);
    before_edge(cycle - 4);
    for (int i = 0; i < count; i++) line(QUEUE_FAULT + i, 1);
    tick();
    for (int i = 0; i < count; i++) line(QUEUE_FAULT + i, 0);
  endtask

  task check_report(int detector, string what);
    logic [31:0] word;
    rd(REG_INTFAULT, word);
    check_eq($sformatf("%s: INTFAULT bit %0d", what, detector), 1, word[detector]);
    rd(REG_EVENTS, word);
    check_eq($sformatf("%s: INTERNAL event", what), 1, word[EV_INTERNAL]);
    check_eq($sformatf("%s: irq_o", what), 1, vif.irq);
  endtask

  task check_release_refused(string what);
    logic [31:0] state;
    expect_pin_stays(0, 40, what);
    rd(REG_STATE, state);
    check_eq($sformatf("%s: STATE.FATAL", what), 1, state[STATE_FATAL_BIT]);
    check_eq($sformatf("%s: STATE.ASSERTED", what), 1, state[STATE_ASSERTED_BIT]);
    check_eq($sformatf("%s: release request kept", what), 0, state[STATE_RELEASE_BIT]);
  endtask

  task clear_reports(string what);
    wr(REG_INTFAULT, (32'h1 << jf_ref_pkg::NUM_INTERNAL) - 1);
    clear_events();
    tick(2);
    check_eq($sformatf("%s: irq_o after the clear", what), 0, vif.irq);
    checkers_on();
  endtask

  task release_and_clear(string what);
    release_pin(what);
    check_eq($sformatf("%s: release edge", what), last_done() + 2, pin_rise_edge);
    clear_reports(what);
  endtask

  // A flip in a word that recomputes its parity every cycle is reported for one cycle. A
  // second flip lands on the edge where a pending release would take effect, and a request
  // written two edges later releases the pin.
  task upset_and_release(upset_site_e site, int fault, int bit_index, int fall_offset,
                         string what, bit logged = 1, bit occupied = 1);
    int detector, lag;
    longint flip_edge, collide;
    detector = site_detector(site);
    lag = site_lag(site);
    if (!vif.err_out_n) tb_error($sformatf("%s: pin not released before the upset", what));

    // released pin
    if (occupied && site_needs_queue_entry(site)) begin
      flip_edge = next_edge() + 6;
      queue_entry_at(flip_edge);
      before_edge(flip_edge + 1);
    end
    flip_edge = edge_num;
    upset(site, fault, bit_index);
    wait_pin(0, 12, what);
    if (fall_offset >= 0)
      check_eq($sformatf("%s: pin fall edge", what), flip_edge + fall_offset, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(detector, what);
    wr(REG_INTFAULT, 32'h1 << detector);
    rd_check(REG_INTFAULT, 32'h0, 32'h1 << detector);

    // upset on the release edge
    collide = next_edge() + 10;
    fork
      write_at(collide, REG_ERR_RELEASE, 0);
      begin
        if (occupied && site_needs_queue_entry(site)) queue_entry_at(collide - lag);
        before_edge(collide + 1 - lag);
        upset(site, fault, bit_index);
      end
    join
    write_at(collide + 2, REG_ERR_RELEASE, 0);
    wait_pin(1, 10, $sformatf("%s, release after the detection edge", what));
    check_eq($sformatf("%s: release edge after the detection edge", what), collide + 4,
             pin_rise_edge);
    clear_reports(what);

    if (!logged) return;
    drain_log();
    expect_entry(INT_BASE + detector, flip_edge + lag - 3, SEV_FATAL, 0, what);
    expect_entry(INT_BASE + detector, collide - 3, SEV_FATAL, 0,
                 $sformatf("%s, release on the detection edge", what));
  endtask

  // every configuration word, by its parity bit and by bit 0 of its value
  task test_parity_cfg_word();
    logic [11:0] addr;
    logic [31:0] original, readback;
    longint flip_edge;
    string what;
    parity_bring_up();
    for (int word = 0; word < NUM_CFG_WORDS; word++) begin
      for (int parity = 1; parity >= 0; parity--) begin
        addr = cfg_word_addr(word);
        what = $sformatf("%s %s upset", cfg_word_name(word), parity ? "parity" : "value");
        original = model.peek(addr);

        // the toggle phase must not move the pin before the report does
        if (addr == REG_ERR_CFG && !parity)
          for (int n = 0; n < 64; n++) begin
            if (model.copies[0].phase && model.copies[0].toggle_count < 2) break;
            tick();
          end
        flip_edge = edge_num;
        checkers_off();
        deposit_cfg_word(word, parity[0]);
        if (parity) model.internal_detect_word_next(INT_CFG_PARITY, addr);
        else model.upset_word(addr, 0);
        wait_pin(0, 12, what);
        check_eq($sformatf("%s: pin fall edge", what), flip_edge + 4, pin_fall_edge);
        tick(pmic_cfg.ack_delay + 12);
        check_report(INT_CFG_PARITY, what);
        rd(addr, readback);
        check_eq($sformatf("%s: read back", what), original ^ 32'(!parity), readback);

        // refused until the word is rewritten
        wr(REG_ERR_RELEASE, 0);
        check_release_refused(what);
        wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
        rd_check(REG_INTFAULT, 32'h1 << INT_CFG_PARITY, 32'h1 << INT_CFG_PARITY);
        if (addr == REG_LOCK) begin
          wr(REG_LOCK, 32'h1);
          unlock();
        end else begin
          wr(addr, original);
        end
        tick(8);
        wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
        rd_check(REG_INTFAULT, 32'h0, 32'h1 << INT_CFG_PARITY);
        release_and_clear(what);
        if (addr == REG_INJECT0) clear_status();

        drain_log();
        expect_entry(INT_BASE + INT_CFG_PARITY, flip_edge - 2, SEV_FATAL, 0, what);
      end
    end
    measure($sformatf("%0d configuration words, each upset in its parity bit and in bit 0",
                      NUM_CFG_WORDS));
    audit_log();
  endtask

  // TEST.PARITY twice repairs, a CTRL write between restarts the sequence
  task test_parity_selftest();
    longint first, written, second, both;
    logic [31:0] word;
    parity_bring_up();

    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    first = last_done();
    written = first;
    wait_pin(0, 10, "TEST.PARITY");
    check_eq("pin fall edge after TEST.PARITY", written + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_CFG_PARITY, "TEST.PARITY");
    wr(REG_ERR_RELEASE, 0);
    check_release_refused("TEST.PARITY once");
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    tick(2);
    wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    rd_check(REG_INTFAULT, 32'h0);
    release_and_clear("TEST.PARITY twice");

    // a CTRL write repairs the first flip, so the next one is an error again
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    written = last_done();
    wait_pin(0, 10, "TEST.PARITY before a CTRL write");
    wr(REG_CTRL, 32'h0);
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    second = last_done();
    tick(pmic_cfg.ack_delay + 12);
    wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    wr(REG_ERR_RELEASE, 0);
    check_release_refused("TEST.PARITY after a CTRL write");
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    tick(2);
    wr(REG_INTFAULT, 32'h1 << INT_CFG_PARITY);
    rd_check(REG_INTFAULT, 32'h0);
    release_and_clear("TEST.PARITY after a CTRL write, then again");

    // both checkers in one write
    wr(REG_TEST, (32'h1 << TEST_PARITY_BIT) | (32'h1 << TEST_MISMATCH_BIT));
    both = last_done();
    wait_pin(0, 10, "TEST with both bits");
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_INTFAULT, word);
    check_eq("TEST with both bits: INTFAULT", 32'h3, word & 32'h7F);
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    tick(2);
    release_and_clear("TEST with both bits");

    drain_log();
    expect_entry(INT_BASE + INT_CFG_PARITY, first - 2, SEV_FATAL, 0, "TEST.PARITY");
    expect_entry(INT_BASE + INT_CFG_PARITY, written - 2, SEV_FATAL, 0,
                 "TEST.PARITY before a CTRL write");
    expect_entry(INT_BASE + INT_CFG_PARITY, second - 2, SEV_FATAL, 0,
                 "TEST.PARITY after a CTRL write");
    expect_entry(INT_BASE + INT_MISMATCH, both - 2, SEV_FATAL, 0, "TEST with both bits");
    expect_entry(INT_BASE + INT_CFG_PARITY, both - 2, SEV_FATAL, 0, "TEST with both bits");
    audit_log();
  endtask

  // filtered level, occurrence, status, filter count and the policy state of one fault
  task test_parity_fault_state();
    int faults[2];
    string what;
    upset_site_e sites[10];
    int bits[10];
    parity_bring_up();
    faults = '{5, NUM_FAULTS - 1};
    sites = '{
        SITE_COUNT,
        SITE_LEVEL,
        SITE_GATED,
        SITE_OCC,
        SITE_STATUS,
        SITE_INPUT_PARITY,
        SITE_BUCKET,
        SITE_ESC,
        SITE_CODE,
        SITE_FAULT_PARITY
    };
    bits = '{2, 0, 0, 0, 0, 0, 3, 0, 0, 0};

    // interrupt faults with a filter, so a level flip makes an occurrence
    foreach (faults[f]) set_policy(faults[f], SEV_INTERRUPT, 0, 0, 3, 0);
    foreach (faults[f]) begin
      foreach (sites[s]) begin
        what = $sformatf("fault %0d %s upset", faults[f], sites[s].name());
        upset_and_release(sites[s], faults[f], bits[s], 4, what);
      end
    end
    clear_status();
    audit_log();
  endtask

  // fatal, interrupt and per-pair request flops registered at E3
  task test_parity_request_word();
    string what;
    parity_bring_up();
    wr(REG_RB_CFG, rb_cfg_word(7, 0));
    wr(REG_RB_WINDOW, 32'd64);
    upset_and_release(SITE_FATAL_REQ, 0, 0, 3, "fatal request upset");
    upset_and_release(SITE_INT_OCC, 0, 0, 4, "interrupt request upset");
    upset_and_release(SITE_REC_LEVEL, 0, 0, 4, "pair 0 level request upset");
    upset_and_release(SITE_REQ_PARITY, 0, 0, 4, "request word parity upset");
    upset_and_release(SITE_REC_OCC, 0, 0, 4, "pair 0 recoverable request upset");
    for (int n = 0; n < 2000 && model.pair_state(0) != PAIR_ACTIVE; n++) tick();
    rd_check(REG_PAIR_STATE, 32'(PAIR_ACTIVE), 32'h7);
    what = $sformatf("rollbacks of pair 0 started by request upsets: %0d", pair_requests[0]);
    measure(what);
    audit_log();
  endtask

  // pair 0 sequencer: ACTIVE read as OBSERVE, and the parity flop
  task test_parity_pair_state();
    parity_bring_up();
    upset_and_release(SITE_PAIR_STATE, 0, 2, 4, "pair 0 state upset");
    upset_and_release(SITE_PAIR_PARITY, 0, 0, 4, "pair 0 parity upset");
    upset_and_release(SITE_DONE_EVENT, 0, 0, 4, "rollback done event flop upset");
    upset_and_release(SITE_ISOLATED_EVENT, 0, 0, 4, "pair isolated event flop upset");
    upset_and_release(SITE_EVENT_PARITY, 0, 0, 4, "pair event parity upset");
    for (int n = 0; n < 600 && model.pair_state(0) != PAIR_ACTIVE; n++) tick();
    rd_check(REG_PAIR_STATE, 32'(PAIR_ACTIVE), 32'h7);
    check_eq("pair_isolate_o after the pair upsets", 0, vif.pair_isolate);
    audit_log();
  endtask

  // pin asserted by a fatal pulse and acknowledged, so only a detector can hold it afterwards
  task assert_acknowledged(string what);
    pulse(QUEUE_FATAL_FAULT, 1);
    wait_pin(0, 12, what);
    tick(pmic_cfg.ack_delay + 12);
  endtask

  task refuse_release(string what);
    wr(REG_ERR_RELEASE, 0);
    check_release_refused(what);
  endtask

  // pops the oldest entry, which must be the given one, and returns the pop edge
  task pop_expected(int index, longint ts, string what, output longint popped);
    bit valid;
    entry_t entry;
    pop_entry(valid, entry);
    popped = last_done();
    check_eq($sformatf("%s: entry popped", what), 1, valid);
    check_eq($sformatf("%s: popped fault index", what), index, entry.index);
    check_eq($sformatf("%s: popped timestamp", what), ts, entry.ts);
  endtask

  // a release written on the second edge after a pop takes effect on the next edge
  task release_after_pop(longint popped, string what);
    write_at(popped + 2, REG_ERR_RELEASE, 0);
    wait_pin(1, 10, $sformatf("%s, release after the pop", what));
    check_eq($sformatf("%s: release edge after the pop", what), popped + 4, pin_rise_edge);
  endtask

  // every LOG_PARITY rise logged from entry first of log_seen on, in order
  function void expect_log_parity_rises(int first, longint stamps[$], string what);
    longint seen[$];
    for (int k = first; k < log_seen.size(); k++)
    if (log_seen[k].index == INT_BASE + INT_LOG_PARITY) seen.push_back(log_seen[k].ts);
    check_eq($sformatf("%s: LOG_PARITY entries", what), stamps.size(), seen.size());
    foreach (stamps[k])
    if (k < seen.size())
      check_eq($sformatf("%s: LOG_PARITY entry %0d timestamp", what, k), stamps[k], seen[k]);
  endfunction

  // A corrupted timestamp goes with the entry into an empty log and is reported until its log
  // entry is popped, also when the flip lands on the edge a pending release would take effect.
  task queue_stamp_into_empty_log(upset_site_e site, int bit_index, string what);
    longint flip_edge, collide, popped, stamp;
    logic [63:0] flipped;
    int first;
    first   = log_seen.size();
    flipped = '0;
    if (site == SITE_QUEUE_TIMESTAMP) flipped[bit_index] = 1'b1;
    check_eq($sformatf("%s: log empty before the upset", what), 0, model.log_count());

    // released pin
    flip_edge = next_edge() + 6;
    queue_entry_at(flip_edge);
    before_edge(flip_edge + 1);
    flip_edge = edge_num;
    upset(site, 0, bit_index);
    wait_pin(0, 12, what);
    check_eq($sformatf("%s: pin fall edge", what), flip_edge + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, what);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_LOG_PARITY, 32'h1 << INT_LOG_PARITY);
    refuse_release($sformatf("%s, log entry unread", what));
    stamp = (flip_edge - 4) ^ longint'(flipped);
    pop_expected(QUEUE_FAULT, stamp, what, popped);
    if (site == SITE_QUEUE_TIMESTAMP) begin
      release_after_pop(popped, what);
      wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
      rd_check(REG_INTFAULT, 32'h0, 32'h1 << INT_LOG_PARITY);
      clear_reports(what);
      drain_log();
      expect_log_parity_rises(first, '{flip_edge - 2}, what);
      return;
    end
    tick(2);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h0, 32'h1 << INT_LOG_PARITY);

    // upset on the release edge, the pin still asserted and acknowledged
    collide = next_edge() + 10;
    fork
      write_at(collide, REG_ERR_RELEASE, 0);
      begin
        queue_entry_at(collide - 1);
        before_edge(collide);
        upset(site, 0, bit_index);
      end
    join
    write_at(collide + 2, REG_ERR_RELEASE, 0);
    check_release_refused($sformatf("%s on the release edge, log entry unread", what));
    pop_expected(INT_BASE + INT_LOG_PARITY, flip_edge - 2, what, popped);
    refuse_release($sformatf("%s on the release edge, log entry at the head", what));
    pop_expected(QUEUE_FAULT, collide - 5, $sformatf("%s on the release edge", what), popped);
    release_after_pop(popped, $sformatf("%s on the release edge", what));
    clear_reports(what);
    drain_log();
    expect_log_parity_rises(first, '{flip_edge - 2, collide - 3}, what);
  endtask

  // A vector parity error is not carried, so it is reported until its entry of three
  // occurrences leaves the queue. A release written offset edges after that is judged.
  task queue_vector_parity_held(int offset);
    longint push, leave;
    int first;
    string what;
    what = $sformatf("queue vector parity upset, release %0d edges after the entry leaves", offset);
    assert_acknowledged(what);
    drain_log();
    first = log_seen.size();
    push  = next_edge() + 8;
    leave = push + 3;
    fork
      begin
        queue_entry_at(push, 3);
        before_edge(push + 1);
        upset(SITE_QUEUE_CHUNK_PARITY, 0, QUEUE_FAULT / 32);
      end
      write_at(leave + offset, REG_ERR_RELEASE, 0);
    join
    if (offset <= 1) begin
      check_release_refused(what);
      release_pin(what);
    end else begin
      wait_pin(1, 10, what);
      check_eq($sformatf("%s: release edge", what), leave + offset + 2, pin_rise_edge);
    end
    clear_reports(what);
    drain_log();
    expect_log_parity_rises(first, '{push - 2}, what);
  endtask

  // The entry of three occurrences is written behind older log entries, so the report stops
  // when it leaves the queue and starts again when a pop moves it to the second-oldest place.
  task queue_stamp_behind_older_entries();
    longint push, leave, moved, popped;
    int first;
    string what;
    what = "queue timestamp parity upset behind two log entries";
    assert_acknowledged(what);
    drain_log();
    first = log_seen.size();
    for (int k = 0; k < 2; k++) begin
      pulse(QUEUE_FAULT, 1);
      tick(4);
    end
    tick(10);
    check_eq($sformatf("%s: log entries before the upset", what), 2, model.log_count());

    // refused up to the edge the entry leaves, released while it is deep in the log
    push  = next_edge() + 8;
    leave = push + 3;
    fork
      begin
        queue_entry_at(push, 3);
        before_edge(push + 1);
        upset(SITE_QUEUE_TS_PARITY);
      end
      write_at(leave + 1, REG_ERR_RELEASE, 0);
    join
    write_at(leave + 3, REG_ERR_RELEASE, 0);
    wait_pin(1, 10, what);
    check_eq($sformatf("%s: release edge while deep in the log", what), leave + 5, pin_rise_edge);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h0, 32'h1 << INT_LOG_PARITY);

    // reported again from the pop that moves it up
    pop_entry_any(what);
    moved = last_done();
    wait_pin(0, 12, $sformatf("%s, moved up", what));
    check_eq($sformatf("%s: pin fall edge after the move", what), moved + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, $sformatf("%s, moved up", what));
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_LOG_PARITY, 32'h1 << INT_LOG_PARITY);
    refuse_release($sformatf("%s, second-oldest", what));
    pop_entry_any(what);
    for (int i = 0; i < 3; i++) begin
      refuse_release($sformatf("%s, fault %0d at the head", what, QUEUE_FAULT + i));
      pop_expected(QUEUE_FAULT + i, push - 4, what, popped);
    end
    release_after_pop(popped, what);
    clear_reports(what);
    drain_log();
    expect_log_parity_rises(first, '{push - 2, moved - 2}, what);
  endtask

  // The second of two queued entries takes the flip and carries it through the head slot into
  // the third place of the log.
  task queue_stamp_in_tail();
    longint push, moved, released, popped;
    int first;
    string what;
    what = "queue tail timestamp parity upset with two entries queued";
    drain_log();
    first = log_seen.size();
    check_eq($sformatf("%s: log empty before the upset", what), 0, model.log_count());
    push = next_edge() + 8;
    fork
      queue_entry_at(push, 2);
      begin
        before_edge(push - 3);
        line(QUEUE_SECOND_FAULT, 1);
        tick();
        line(QUEUE_SECOND_FAULT, 0);
      end
    join
    before_edge(push + 2);
    upset(SITE_QUEUE_TAIL_TS_PARITY);
    wait_pin(0, 12, what);
    check_eq($sformatf("%s: pin fall edge", what), push + 5, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, what);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h0, 32'h1 << INT_LOG_PARITY);
    wr(REG_ERR_RELEASE, 0);
    released = last_done();
    wait_pin(1, 10, $sformatf("%s, deep in the log", what));
    check_eq($sformatf("%s: release edge while deep in the log", what), released + 2,
             pin_rise_edge);

    pop_expected(QUEUE_FAULT, push - 4, what, moved);
    wait_pin(0, 12, $sformatf("%s, moved up", what));
    check_eq($sformatf("%s: pin fall edge after the move", what), moved + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, $sformatf("%s, moved up", what));
    refuse_release($sformatf("%s, second-oldest", what));
    pop_expected(QUEUE_FAULT + 1, push - 4, what, popped);
    refuse_release($sformatf("%s, at the head", what));
    pop_expected(QUEUE_SECOND_FAULT, push - 3, what, popped);
    release_after_pop(popped, what);
    clear_reports(what);
    drain_log();
    expect_log_parity_rises(first, '{push - 1, moved - 2}, what);
  endtask

  task pop_entry_any(string what);
    bit valid;
    entry_t entry;
    pop_entry(valid, entry);
    check_eq($sformatf("%s: entry popped", what), 1, valid);
  endtask

  // A queued entry keeps its parity error until it leaves the queue. A corrupted timestamp is
  // written into its log entries, which are checked in the two oldest places of the log.
  task test_parity_log_queue();
    parity_bring_up();
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    set_policy(QUEUE_FAULT + 1, SEV_INTERRUPT, 0, 0, 0, 0);
    set_policy(QUEUE_FAULT + 2, SEV_INTERRUPT, 0, 0, 0, 0);
    set_policy(QUEUE_SECOND_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    set_policy(QUEUE_FATAL_FAULT, SEV_FATAL, 0, 0, 0, 0);
    queue_stamp_into_empty_log(SITE_QUEUE_TS_PARITY, 0, "queue timestamp parity upset");
    upset_and_release(SITE_QUEUE_CHUNK_PARITY, 0, QUEUE_FAULT / 32, 4,
                      "queue vector parity upset");
    queue_vector_parity_held(1);
    queue_vector_parity_held(2);
    queue_stamp_behind_older_entries();
    queue_stamp_in_tail();
    queue_stamp_into_empty_log(SITE_QUEUE_TIMESTAMP, 1, "queue timestamp bit 1 upset");
    audit_log();
  endtask

  // with the log full the drain reads the entry to count it as overflow
  task test_parity_log_overflow();
    upset_site_e sites[2];
    logic [31:0] count;
    parity_bring_up();
    set_all_policies(SEV_INTERRUPT);
    sites = '{SITE_QUEUE_TS_PARITY, SITE_QUEUE_CHUNK_PARITY};
    foreach (sites[s]) begin
      lines_all(1);
      tick();
      lines_all(0);
      tick(2 * NUM_FAULTS + 40);
      check_eq($sformatf("log full before the %s upset", sites[s].name()), LOG_DEPTH,
               model.log_count());
      upset_and_release(sites[s], 0, QUEUE_FAULT / 32, 4,
                        $sformatf("%s upset with the log full", sites[s].name()), 0);
      rd(REG_LOG_OVERFLOW, count);
      check_eq($sformatf("LOG_OVERFLOW after the %s upset", sites[s].name()),
               model.overflow_total - snap_overflow - log_overflow_read, count);
      drain_log();
    end
    audit_log();
  endtask

  // queue slots and the log head are checked every cycle, even while they hold no entry
  task test_parity_log_idle();
    gap_bring_up();
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    upset_and_release(SITE_QUEUE_TS_PARITY, 0, 0, 4, "empty queue head timestamp parity upset",
                      1, 0);
    upset_and_release(SITE_QUEUE_HEAD_VECTOR, 0, QUEUE_FAULT * CODE_W, 4,
                      "empty queue head vector upset");
    upset_and_release(SITE_QUEUE_TAIL_TS_PARITY, 0, 0, 4,
                      "empty queue tail timestamp parity upset", 1, 0);
    upset_and_release(SITE_QUEUE_TAIL_VECTOR, 0, QUEUE_FAULT * CODE_W, 4,
                      "empty queue tail vector upset", 1, 0);

    // the tail slot behind a single queued entry holds nothing either
    upset_and_release(SITE_QUEUE_TAIL_TS_PARITY, 0, 0, 4,
                      "tail timestamp parity upset behind one entry");
    upset_and_release(SITE_QUEUE_TAIL_VECTOR, 0, QUEUE_FAULT * CODE_W, 4,
                      "tail vector upset behind one entry");

    // the head of an empty log reloads on every edge, so the report lasts one cycle
    probe_window(SITE_FIFO_HEAD, 0, fifo_head_msb(), "empty log head parity upset", 0);
    probe_window(SITE_LOG_PLACE0, 0, 3, "empty log head index upset", 0, 0, REG_LOG_HEAD);
    rd_check(REG_LOG_HEAD, 32'h0);
    audit_log();
  endtask

  // the oldest log entry is checked while software reads it, and its pop repairs the log
  task test_parity_log_store();
    longint flip_edge;
    bit valid;
    entry_t entry;
    parity_bring_up();
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    for (int k = 0; k < 3; k++) begin
      pulse(QUEUE_FAULT, 1);
      tick(4);
    end
    tick(10);
    check_eq("log entries before the upset", 3, model.log_count());

    flip_edge = edge_num;
    upset(SITE_FIFO_HEAD, 0, fifo_head_msb());
    wait_pin(0, 12, "log head upset");
    check_eq("log head upset: pin fall edge", flip_edge + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, "log head upset");
    wr(REG_ERR_RELEASE, 0);
    check_release_refused("log head upset");
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_LOG_PARITY, 32'h1 << INT_LOG_PARITY);

    pop_entry(valid, entry);
    check_eq("log head upset: entry popped", 1, valid);
    tick(4);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h0);
    release_and_clear("log head upset");
    drain_log();
    expect_entry(INT_BASE + INT_LOG_PARITY, flip_edge - 2, SEV_FATAL, 0, "log head upset");
    audit_log();
  endtask

  // leak counter and tick of one profile, then escalation after the profile is rewritten
  task test_parity_leak_counter();
    int profile;
    logic [31:0] word;
    parity_bring_up();
    profile = 1;
    word = esc_word(2, 40);
    wr(REG_ESC_PROF0 + 12'(4 * profile), word);
    set_policy(5, SEV_INTERRUPT, 0, profile, 0, 0);
    set_policy(9, SEV_INTERRUPT, 0, profile, 0, 0);
    for (int k = 0; k < 3; k++) begin
      pulse(5, 1);
      tick(3);
    end
    upset_and_release(SITE_LEAK_COUNT, profile, 3, 4, "leak counter upset");
    upset_and_release(SITE_TICK, profile, 0, 4, "tick upset");
    upset_and_release(SITE_LEAK_PARITY, profile, 0, 4, "leak counter parity upset");

    // a rewrite restarts the ticks, the buckets converge by leaking
    wr(REG_ESC_PROF0 + 12'(4 * profile), word);
    tick(40 * 16);
    for (int k = 0; k < 4; k++) begin
      pulse(9, 1);
      tick(5);
    end
    tick(20);
    drain_log();
    audit_log();
  endtask

  // previous internal-fault levels that the log compares against
  task test_parity_log_levels();
    longint flip_edge;
    parity_bring_up();
    upset_and_release(SITE_INTERNAL_PREVIOUS, 0, INT_MISMATCH, 4,
                      "previous level of a quiet detector upset");
    upset_and_release(SITE_INTERNAL_PARITY, 0, 0, 4, "previous level parity upset");

    // a live detector logged a second time
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    wait_pin(0, 10, "TEST.PARITY before the level upset");
    tick(4);
    flip_edge = edge_num;
    upset(SITE_INTERNAL_PREVIOUS, 0, INT_CFG_PARITY);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, "previous level of a live detector upset");
    wr(REG_TEST, 32'h1 << TEST_PARITY_BIT);
    tick(2);
    release_and_clear("previous level of a live detector upset");
    drain_log();
    expect_entry(INT_BASE + INT_CFG_PARITY, flip_edge - 3, SEV_FATAL, 0,
                 "live detector logged again");
    expect_entry(INT_BASE + INT_LOG_PARITY, flip_edge - 2, SEV_FATAL, 0,
                 "previous level of a live detector upset");
    audit_log();
  endtask

  // one copy of the timestamp counter, with occurrences stamped around the flip
  task test_vote_timestamp();
    upset_site_e copies[3];
    int bits[2];
    longint first_sample;
    string what;
    parity_bring_up();
    for (int i = 1; i <= 4; i++) set_policy(i, SEV_INTERRUPT, 0, 0, 0, 0);
    copies = '{SITE_TS_A, SITE_TS_B, SITE_TS_C};
    bits = '{0, 40};
    foreach (copies[c]) begin
      foreach (bits[b]) begin
        what = $sformatf("timestamp %s bit %0d upset", copies[c].name(), bits[b]);
        first_sample = next_edge() + 2;
        fork
          for (int i = 1; i <= 4; i++) begin
            before_edge(first_sample + i - 1);
            if (i > 1) line(i - 1, 0);
            line(i, 1);
            if (i == 4) begin
              tick();
              line(4, 0);
            end
          end
        join_none
        before_edge(first_sample + 5);
        upset_and_release(copies[c], 0, bits[b], 4, what);
        for (int i = 1; i <= 4; i++)
          expect_entry(i, first_sample + i - 1, SEV_INTERRUPT, 0,
                       $sformatf("%s, occurrence of fault %0d", what, i));
      end
    end
    audit_log();
  endtask

  // voted acknowledge flags, one replica at a time
  task test_vote_ack_flags();
    parity_bring_up();
    for (int replica = 0; replica < 3; replica++) begin
      upset_and_release(SITE_SEEN, 0, replica, 4, $sformatf("seen flag replica %0d upset", replica));
      upset_and_release(SITE_ACK_PREVIOUS, 0, replica, 4,
                        $sformatf("previous acknowledge replica %0d upset", replica));
      upset_and_release(SITE_PIN_ASSERTED, 0, replica, 4,
                        $sformatf("previous asserted state replica %0d upset", replica));
      upset_and_release(SITE_SYNC_STARTED, 0, replica, 4,
                        $sformatf("synchronizer started flag replica %0d upset", replica));
      upset_and_release(SITE_SYNC_FILLED, 0, replica, 4,
                        $sformatf("synchronizer filled flag replica %0d upset", replica));
    end
    audit_log();
  endtask

  // the comparator and every parity and vote detector flop
  task test_detector_flops();
    parity_bring_up();
    upset_and_release(SITE_MISMATCH, 0, 0, 1, "comparator flop upset");
    upset_and_release(SITE_REGS_DETECTOR, 0, 0, 3, "configuration detector upset");
    upset_and_release(SITE_INPUT_DETECTOR, 0, 0, 3, "input detector upset");
    upset_and_release(SITE_POLICY_DETECTOR, 0, 0, 3, "policy detector upset");
    upset_and_release(SITE_PAIR_DETECTOR, 0, 0, 3, "pair detector upset");
    upset_and_release(SITE_LOG_DETECTOR, 0, 0, 3, "log detector upset");
    upset_and_release(SITE_LOG_VOTE_DETECTOR, 0, 0, 3, "timestamp vote detector upset");
    upset_and_release(SITE_CORE_VOTE_DETECTOR, 0, 0, 3, "acknowledge vote detector upset");
    upset_and_release(SITE_ACK_SYNC_DETECTOR, 0, 0, 3, "acknowledge chain detector upset");
    upset_and_release(SITE_RST_SYNC_DETECTOR, 0, 0, 3, "reset chain detector upset");
    probe_never(SITE_RST_DIFFER, 0, 0, "reset chain disagreement flop upset");
    audit_log();
  endtask

  `undef JF_DUT
