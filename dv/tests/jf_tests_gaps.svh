  `define JF_DUT $root.jf_tb_top.dut
  `define JF_ACCESS $root.jf_tb_top.u_upset_access

  typedef enum int {
    CMD_WE_CTRL,
    CMD_WE_LOCK,
    CMD_UNLOCK,
    CMD_LOCK_VIOLATION,
    CMD_ALARM_ACK,
    CMD_RELEASE,
    CMD_LOG_POP,
    CMD_FF_CLEAR,
    CMD_OVF_CLEAR,
    CMD_ESC_RESTART,
    CMD_TEST_PARITY
  } command_e;

  typedef enum int {
    READ_MISC,
    READ_STATUS,
    READ_INJECT,
    READ_LEVEL,
    READ_POLICY
  } read_select_e;

  localparam int PAIR_FIELD_STATE = 0;
  localparam int PAIR_FIELD_ATTEMPT = 1;
  localparam int PAIR_FIELD_REQ = 5;
  localparam int PAIR_FIELD_ISOLATE = 6;
  localparam int PAIR_FIELD_PARITY = 7;

  // bits of a log entry word
  localparam int ENTRY_INDEX_BIT = 0;
  localparam int ENTRY_SEV_BIT = 10;
  localparam int ENTRY_ESC_WORD_BIT = 12;
  localparam int ENTRY_TS_BIT = 13;
  localparam int ENTRY_PARITY_BIT = 77;

  bit gap_monitor_started = 0;
  bit [31:0] command_data = '0;

  function int gap_site_detector(upset_site_e site);
    if (site >= SITE_PAIR_ANY_STATE && site <= SITE_PAIR_ANY_PARITY) return INT_PAIR_PARITY;
    if (site >= SITE_LOG_PLACE0 && site <= SITE_FIRST_PARITY) return INT_LOG_PARITY;
    if (site >= SITE_APB_PREADY && site <= SITE_EVENT_FLOP_PARITY) return INT_CFG_PARITY;
    if (site >= SITE_QUEUE_OCCUPANCY_B && site <= SITE_FIFO_BYPASS_FLAG_B) return INT_LOG_PARITY;
    if (site >= SITE_APB_STATE && site <= SITE_APB_STATE_PARITY) return INT_CFG_PARITY;
    if (site == SITE_ACK_SYNC_DETECTOR) return INT_ACK_SYNC;
    if (site == SITE_RST_SYNC_DETECTOR) return jf_ref_pkg::INT_RST_SYNC;
    return -1;
  endfunction

  // The detector flops, INTFAULT and the two oldest log places against the model, read one
  // time step after every rising edge, away from the upsets at the falling edge.
  task gap_monitor();
    logic [77:0] place;
    logic [76:0] expected;
    jf_ref_pkg::entry_t entry;
    forever begin
      @(posedge vif.clk);
      #1;
      if (!vif.rst_n || model.internal_reset() || edge_num < 2) continue;
      check_eq("CFG_PARITY detector flop", model.detect[INT_CFG_PARITY],
               `JF_DUT.u_regs.parity_err_q);
      check_eq("PAIR_PARITY detector flop", model.detect[INT_PAIR_PARITY],
               `JF_DUT.u_rollback.parity_err_q);
      check_eq("LOG_PARITY detector flop", model.detect[INT_LOG_PARITY],
               `JF_DUT.u_log.parity_err_q);
      check_eq("INTFAULT flops", 32'(model.intfault), 32'(`JF_DUT.u_regs.u_event.intfault_q));
      check_eq("log count", model.log_total(), `JF_DUT.u_log.u_fifo.count_q);
      for (int k = 0; k < 2 && k < model.log_count(); k++) begin
        entry = model.log_entry(k);
        expected = {entry.ts, entry.esc, entry.sev, entry.index};
        place = (k == 0) ? `JF_DUT.u_log.u_fifo.head_q : `JF_DUT.u_log.u_fifo.second_q;
        check_eq($sformatf("log place %0d fields", k), expected[12:0], place[12:0]);
        check_eq($sformatf("log place %0d timestamp", k), expected[76:13], place[76:13]);
      end
    end
  endtask

  task gap_bring_up();
    parity_bring_up();
    if (!gap_monitor_started) begin
      gap_monitor_started = 1;
      fork
        gap_monitor();
      join_none
    end
  endtask

  // one pair sequencer field inverted by mask, reported when the mask has odd weight
  task flip_pair(int p, int field, bit [23:0] mask);
    `JF_ACCESS.pair_index = p;
    `JF_ACCESS.pair_field = field;
    `JF_ACCESS.pair_mask = mask;
    ->`JF_ACCESS.pair_flip;
    case (field)
      PAIR_FIELD_STATE: model.pairs[p].state ^= mask[2:0];
      PAIR_FIELD_ATTEMPT: model.pairs[p].attempt ^= mask[2:0];
      2: model.pairs[p].recur ^= mask[0];
      3: model.pairs[p].handshake_count ^= mask;
      4: model.pairs[p].window_count ^= mask;
      PAIR_FIELD_REQ: model.pairs[p].req ^= mask[0];
      PAIR_FIELD_ISOLATE: model.pairs[p].isolate ^= mask[0];
      default: ;
    endcase
    if (field == PAIR_FIELD_PARITY || $countones(mask) % 2 == 1)
      model.internal_detect_next(INT_PAIR_PARITY);
    model.refresh_pair_outputs();
    model.refresh_read();
  endtask

  task flip_command(command_e command, int bit_index);
    case (command)
      CMD_WE_CTRL: begin
        `JF_DUT.u_regs.u_apb.we_ctrl_q <= `JF_DUT.u_regs.u_apb.we_ctrl_q ^ 1'b1;
        model.upset_command(REG_CTRL, command_data);
      end
      CMD_WE_LOCK: begin
        `JF_DUT.u_regs.u_apb.we_lock_q <= `JF_DUT.u_regs.u_apb.we_lock_q ^ 1'b1;
        model.upset_command(REG_LOCK, command_data);
      end
      CMD_UNLOCK: begin
        `JF_DUT.u_regs.u_apb.unlock_q <= `JF_DUT.u_regs.u_apb.unlock_q ^ 1'b1;
        model.upset_unlock = 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      CMD_LOCK_VIOLATION: begin
        `JF_DUT.u_regs.u_apb.lock_violation_q <= `JF_DUT.u_regs.u_apb.lock_violation_q ^ 1'b1;
        model.upset_violation = 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      CMD_ALARM_ACK: begin
        `JF_DUT.u_regs.u_apb.cmd_alarm_ack_q <= `JF_DUT.u_regs.u_apb.cmd_alarm_ack_q ^ 1'b1;
        model.upset_command(REG_ALARM_ACK, 0);
      end
      CMD_RELEASE: begin
        `JF_DUT.u_regs.u_apb.cmd_release_q <= `JF_DUT.u_regs.u_apb.cmd_release_q ^ 1'b1;
        model.upset_command(REG_ERR_RELEASE, 0);
      end
      CMD_LOG_POP: begin
        `JF_DUT.u_regs.u_apb.cmd_log_pop_q <= `JF_DUT.u_regs.u_apb.cmd_log_pop_q ^ 1'b1;
        model.upset_command(REG_LOG_POP, 0);
      end
      CMD_FF_CLEAR: begin
        `JF_DUT.u_regs.u_apb.cmd_ff_clear_q <= `JF_DUT.u_regs.u_apb.cmd_ff_clear_q ^ 1'b1;
        model.upset_command(REG_FF_INFO, 0);
      end
      CMD_OVF_CLEAR: begin
        `JF_DUT.u_regs.u_apb.cmd_ovf_clear_q <= `JF_DUT.u_regs.u_apb.cmd_ovf_clear_q ^ 1'b1;
        model.upset_command(REG_LOG_OVERFLOW, 0);
      end
      CMD_ESC_RESTART: begin
        `JF_DUT.u_regs.u_apb.cmd_esc_restart_q[bit_index] <=
            !`JF_DUT.u_regs.u_apb.cmd_esc_restart_q[bit_index];
        model.upset_restart[bit_index] = 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      default: begin
        `JF_DUT.u_regs.u_apb.we_test_parity_q <= `JF_DUT.u_regs.u_apb.we_test_parity_q ^ 1'b1;
        model.upset_command(REG_TEST, 32'h1 << TEST_PARITY_BIT);
      end
    endcase
  endtask

  // Sites added with the live-time rules. Each inverts one flop in the design and gives the
  // model the same upset.
  task gap_upset(upset_site_e site, int index, int bit_index);
    case (site)
      SITE_PAIR_ANY_STATE: flip_pair(index, PAIR_FIELD_STATE, 24'(1 << bit_index));
      SITE_PAIR_ANY_ATTEMPT: flip_pair(index, PAIR_FIELD_ATTEMPT, 24'(1 << bit_index));
      SITE_PAIR_ANY_REQ: flip_pair(index, PAIR_FIELD_REQ, 24'h1);
      SITE_PAIR_ANY_ISOLATE: flip_pair(index, PAIR_FIELD_ISOLATE, 24'h1);
      SITE_PAIR_ANY_PARITY: flip_pair(index, PAIR_FIELD_PARITY, 24'h1);

      // log places and store
      SITE_LOG_PLACE0: begin
        `JF_DUT.u_log.u_fifo.head_q[bit_index] <= !`JF_DUT.u_log.u_fifo.head_q[bit_index];
        model.upset_log_place(0, bit_index);
      end
      SITE_LOG_PLACE1: begin
        `JF_DUT.u_log.u_fifo.second_q[bit_index] <= !`JF_DUT.u_log.u_fifo.second_q[bit_index];
        model.upset_log_place(1, bit_index);
      end
      SITE_STORE_WORD: begin
        `JF_ACCESS.g_store.flip_word(index, bit_index);
        model.upset_store_word(index, bit_index);
      end
      SITE_STORE_READ: begin
        `JF_ACCESS.g_store.flip_read(bit_index);
        model.upset_store_read(bit_index, 0);
      end
      SITE_STORE_BYPASS: begin
        `JF_DUT.u_log.u_fifo.bypass_word_q[bit_index] <=
            !`JF_DUT.u_log.u_fifo.bypass_word_q[bit_index];
        model.upset_store_read(bit_index, 1);
      end

      // queue and log FIFO control words
      SITE_QUEUE_OCCUPANCY, SITE_QUEUE_NEXT_INDEX, SITE_QUEUE_CONTROL_PARITY: begin
        if (site == SITE_QUEUE_OCCUPANCY)
          `JF_DUT.u_log.u_queue.occupancy_q[bit_index] <=
              !`JF_DUT.u_log.u_queue.occupancy_q[bit_index];
        else if (site == SITE_QUEUE_NEXT_INDEX)
          `JF_DUT.u_log.u_queue.next_index_q[bit_index] <=
              !`JF_DUT.u_log.u_queue.next_index_q[bit_index];
        else `JF_DUT.u_log.u_queue.control_par_q <= `JF_DUT.u_log.u_queue.control_par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_QUEUE_OCCUPANCY_B: begin
        `JF_DUT.u_log.u_queue.u_occupancy_b.value_q[bit_index] <=
            !`JF_DUT.u_log.u_queue.u_occupancy_b.value_q[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_QUEUE_NEXT_INDEX_B: begin
        `JF_DUT.u_log.u_queue.u_next_index_b.value_q[bit_index] <=
            !`JF_DUT.u_log.u_queue.u_next_index_b.value_q[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIFO_COUNT: begin
        `JF_DUT.u_log.u_fifo.count_q[bit_index] <= !`JF_DUT.u_log.u_fifo.count_q[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIFO_COUNT_B: begin
        `JF_DUT.u_log.u_fifo.u_count_b.value_q[bit_index] <=
            !`JF_DUT.u_log.u_fifo.u_count_b.value_q[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIFO_READ_POINTER_B, SITE_FIFO_WRITE_POINTER_B, SITE_FIFO_HEAD_VALID_B,
          SITE_FIFO_BYPASS_FLAG_B: begin
        case (site)
          SITE_FIFO_READ_POINTER_B:
          `JF_DUT.u_log.u_fifo.u_read_ptr_b.value_q <= `JF_DUT.u_log.u_fifo.u_read_ptr_b.value_q ^ 1'b1;
          SITE_FIFO_WRITE_POINTER_B:
          `JF_DUT.u_log.u_fifo.u_write_ptr_b.value_q <= `JF_DUT.u_log.u_fifo.u_write_ptr_b.value_q ^ 1'b1;
          SITE_FIFO_HEAD_VALID_B:
          `JF_DUT.u_log.u_fifo.u_head_valid_b.value_q <= `JF_DUT.u_log.u_fifo.u_head_valid_b.value_q ^ 1'b1;
          default: `JF_DUT.u_log.u_fifo.u_bypass_b.value_q <= `JF_DUT.u_log.u_fifo.u_bypass_b.value_q ^ 1'b1;
        endcase
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIFO_READ_POINTER, SITE_FIFO_WRITE_POINTER, SITE_FIFO_HEAD_VALID,
          SITE_FIFO_BYPASS_FLAG, SITE_FIFO_CONTROL_PARITY: begin
        case (site)
          SITE_FIFO_READ_POINTER:
          `JF_DUT.u_log.u_fifo.read_ptr_q <= `JF_DUT.u_log.u_fifo.read_ptr_q ^ 1'b1;
          SITE_FIFO_WRITE_POINTER:
          `JF_DUT.u_log.u_fifo.write_ptr_q <= `JF_DUT.u_log.u_fifo.write_ptr_q ^ 1'b1;
          SITE_FIFO_HEAD_VALID:
          `JF_DUT.u_log.u_fifo.head_valid_q <= `JF_DUT.u_log.u_fifo.head_valid_q ^ 1'b1;
          SITE_FIFO_BYPASS_FLAG:
          `JF_DUT.u_log.u_fifo.bypass_q <= `JF_DUT.u_log.u_fifo.bypass_q ^ 1'b1;
          default: `JF_DUT.u_log.u_fifo.control_par_q <= `JF_DUT.u_log.u_fifo.control_par_q ^ 1'b1;
        endcase
        model.internal_detect_next(INT_LOG_PARITY);
      end

      // overflow pipeline and count
      SITE_OVERFLOW_GROUP, SITE_OVERFLOW_PART, SITE_OVERFLOW_TOTAL: begin
        if (site == SITE_OVERFLOW_GROUP)
          `JF_DUT.u_log.u_overflow.group_sum_q[bit_index] <=
              !`JF_DUT.u_log.u_overflow.group_sum_q[bit_index];
        else if (site == SITE_OVERFLOW_PART)
          `JF_DUT.u_log.u_overflow.part_sum_q[bit_index] <=
              !`JF_DUT.u_log.u_overflow.part_sum_q[bit_index];
        else
          `JF_DUT.u_log.u_overflow.total_q[bit_index] <=
              !`JF_DUT.u_log.u_overflow.total_q[bit_index];
        if (!model.upset_overflow_stage(site - SITE_OVERFLOW_GROUP, bit_index))
          tb_error("testbench: an upset of a busy overflow stage is not modelled");
      end
      SITE_OVERFLOW_GROUP_PARITY: begin
        `JF_DUT.u_log.u_overflow.group_par_q <= `JF_DUT.u_log.u_overflow.group_par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_OVERFLOW_PART_PARITY: begin
        `JF_DUT.u_log.u_overflow.part_par_q <= `JF_DUT.u_log.u_overflow.part_par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_OVERFLOW_TOTAL_PARITY: begin
        `JF_DUT.u_log.u_overflow.total_par_q <= `JF_DUT.u_log.u_overflow.total_par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_OVERFLOW_COUNT: begin
        `JF_DUT.u_log.u_overflow.count_q[bit_index] <=
            !`JF_DUT.u_log.u_overflow.count_q[bit_index];
        model.overflow_count[bit_index] = !model.overflow_count[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_OVERFLOW_GREW: begin
        `JF_DUT.u_log.u_overflow.grew_q <= `JF_DUT.u_log.u_overflow.grew_q ^ 1'b1;
        model.overflow_added = !model.overflow_added;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_OVERFLOW_COUNT_PARITY: begin
        `JF_DUT.u_log.u_overflow.count_par_q <= `JF_DUT.u_log.u_overflow.count_par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end

      // first-fault capture
      SITE_FIRST_VALID: begin
        `JF_DUT.u_log.u_first.valid_q <= `JF_DUT.u_log.u_first.valid_q ^ 1'b1;
        model.first_valid = !model.first_valid;
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIRST_INDEX: begin
        `JF_DUT.u_log.u_first.index_q[bit_index] <= !`JF_DUT.u_log.u_first.index_q[bit_index];
        model.first_entry.index[bit_index] = !model.first_entry.index[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIRST_CODE: begin
        `JF_DUT.u_log.u_first.code_q[bit_index] <= !`JF_DUT.u_log.u_first.code_q[bit_index];
        if (bit_index == CODE_ESC_BIT) model.first_entry.esc = !model.first_entry.esc;
        else model.first_entry.sev[bit_index] = !model.first_entry.sev[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIRST_TS: begin
        `JF_DUT.u_log.u_first.ts_q[bit_index] <= !`JF_DUT.u_log.u_first.ts_q[bit_index];
        model.first_entry.ts[bit_index] = !model.first_entry.ts[bit_index];
        model.internal_detect_next(INT_LOG_PARITY);
      end
      SITE_FIRST_PARITY: begin
        `JF_DUT.u_log.u_first.par_q <= `JF_DUT.u_log.u_first.par_q ^ 1'b1;
        model.internal_detect_next(INT_LOG_PARITY);
      end

      // register file transfer flops
      SITE_APB_PREADY: begin
        `JF_DUT.u_regs.u_apb.pready_q <= `JF_DUT.u_regs.u_apb.pready_q ^ 1'b1;
        model.pready = !model.pready;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_PSLVERR: begin
        `JF_DUT.u_regs.u_apb.pslverr_q <= `JF_DUT.u_regs.u_apb.pslverr_q ^ 1'b1;
        model.pslverr = !model.pslverr;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_WRITE_DATA: begin
        `JF_DUT.u_regs.u_apb.wr_data_q[bit_index] <= !`JF_DUT.u_regs.u_apb.wr_data_q[bit_index];
        model.upset_transfer_data(bit_index);
      end
      SITE_APB_INDEX: begin
        `JF_DUT.u_regs.u_apb.index_q[bit_index] <= !`JF_DUT.u_regs.u_apb.index_q[bit_index];
        model.upset_select_index(bit_index);
      end
      SITE_APB_READ_BAD: begin
        `JF_DUT.u_regs.u_apb.read_bad_q <= `JF_DUT.u_regs.u_apb.read_bad_q ^ 1'b1;
        model.upset_read_error();
      end
      SITE_APB_STATE: begin
        `JF_DUT.u_regs.u_apb.state_q[bit_index] <= !`JF_DUT.u_regs.u_apb.state_q[bit_index];
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_STATE_B: begin
        `JF_DUT.u_regs.u_apb.u_state_b.value_q[bit_index] <=
            !`JF_DUT.u_regs.u_apb.u_state_b.value_q[bit_index];
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_STATE_PARITY: begin
        `JF_DUT.u_regs.u_apb.state_par_q <= `JF_DUT.u_regs.u_apb.state_par_q ^ 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_KEY_ARMED: begin
        `JF_DUT.u_regs.u_apb.key_armed_q <= `JF_DUT.u_regs.u_apb.key_armed_q ^ 1'b1;
        model.key_armed = !model.key_armed;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_APB_CONTROL_PARITY: begin
        `JF_DUT.u_regs.u_apb.control_parity_q <= `JF_DUT.u_regs.u_apb.control_parity_q ^ 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end

      SITE_COMMAND: flip_command(command_e'(index), bit_index);

      // register file read flops
      SITE_READ_SELECT: begin
        case (read_select_e'(index))
          READ_MISC: `JF_DUT.u_regs.u_apb.rd_misc_q <= `JF_DUT.u_regs.u_apb.rd_misc_q ^ 1'b1;
          READ_STATUS:
          `JF_DUT.u_regs.u_apb.rd_status_q <= `JF_DUT.u_regs.u_apb.rd_status_q ^ 1'b1;
          READ_INJECT:
          `JF_DUT.u_regs.u_apb.rd_inject_q <= `JF_DUT.u_regs.u_apb.rd_inject_q ^ 1'b1;
          READ_LEVEL: `JF_DUT.u_regs.u_apb.rd_level_q <= `JF_DUT.u_regs.u_apb.rd_level_q ^ 1'b1;
          default:
          `JF_DUT.u_regs.u_apb.rd_policy_q <= `JF_DUT.u_regs.u_apb.rd_policy_q ^ 1'b1;
        endcase
        model.upset_read_select(index);
      end
      SITE_READ_DATA: begin
        `JF_DUT.u_regs.u_rdmux.prdata_q[bit_index] <= !`JF_DUT.u_regs.u_rdmux.prdata_q[bit_index];
        model.prdata[bit_index] = !model.prdata[bit_index];
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_READ_PARITY: begin
        `JF_DUT.u_regs.u_rdmux.parity_q <= `JF_DUT.u_regs.u_rdmux.parity_q ^ 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end

      // register file event flops
      SITE_EVENT_FLOP: begin
        `JF_DUT.u_regs.u_event.events_q[bit_index] <= !`JF_DUT.u_regs.u_event.events_q[bit_index];
        model.events[bit_index] = !model.events[bit_index];
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_INTFAULT_FLOP: begin
        `JF_DUT.u_regs.u_event.intfault_q[bit_index] <=
            !`JF_DUT.u_regs.u_event.intfault_q[bit_index];
        model.intfault[bit_index] = !model.intfault[bit_index];
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_IRQ_FLOP: begin
        `JF_DUT.u_regs.u_event.irq_q <= `JF_DUT.u_regs.u_event.irq_q ^ 1'b1;
        model.irq = !model.irq;
        model.internal_detect_next(INT_CFG_PARITY);
      end
      SITE_EVENT_FLOP_PARITY: begin
        `JF_DUT.u_regs.u_event.parity_q <= `JF_DUT.u_regs.u_event.parity_q ^ 1'b1;
        model.internal_detect_next(INT_CFG_PARITY);
      end

      // synchronizer detectors and the reset chain disagreement flop
      SITE_ACK_SYNC_DETECTOR: begin
        `JF_DUT.ack_sync_err_q <= `JF_DUT.ack_sync_err_q ^ 1'b1;
        model.internal_detect(INT_ACK_SYNC);
      end
      SITE_RST_SYNC_DETECTOR: begin
        `JF_DUT.rst_sync_err_q <= `JF_DUT.rst_sync_err_q ^ 1'b1;
        model.internal_detect(jf_ref_pkg::INT_RST_SYNC);
      end
      SITE_RST_DIFFER: `JF_DUT.u_reset_sync.differ_q <= `JF_DUT.u_reset_sync.differ_q ^ 1'b1;
      default: tb_error($sformatf("testbench: no upset for %s", site.name()));
    endcase
    model.refresh_read();
  endtask

  // entries in the log and the write data flop ahead of an upset
  task prepare_flip(int entries, logic [11:0] data_addr, logic [31:0] data);
    if (entries >= 0) begin
      drain_log();
      fill_log(entries);
    end
    if (data_addr != 0) wr(data_addr, data);
    command_data = data;
    while (host.busy) tick();
  endtask

  // A detector live for exactly one cycle, from edge D = U + 1. With the pin released, the pin
  // must fall on D + 3, and an INTFAULT clear on D + 1 must leave the bit set. Read selects
  // drive prdata in cycle D, where that clear is answered, so for them a release written on D
  // must be refused instead. With the pin asserted and acknowledged, a release written on D + 2
  // must take effect on D + 3. Each upset lands in a cycle with no transfer answered.
  task probe_window(upset_site_e site, int index, int bit_index, string what, int entries = -1,
                    bit refuse_probe = 0, logic [11:0] read_addr = '0,
                    logic [11:0] data_addr = '0, logic [31:0] data = '0);
    int detector;
    longint flips[$];
    longint flip_edge;
    logic [31:0] word;
    detector = site_detector(site);
    if (!vif.err_out_n) tb_error($sformatf("%s: pin not released before the upset", what));

    // released pin
    prepare_flip(entries, data_addr, data);
    flip_edge = edge_num;
    flips.push_back(flip_edge);
    fork
      upset(site, index, bit_index);
      if (!refuse_probe) write_at(flip_edge + 2, REG_INTFAULT, 32'h1 << detector);
    join
    if (!refuse_probe) begin
      rd(REG_INTFAULT, word);
      check_eq($sformatf("%s: INTFAULT bit %0d kept by a clear on the edge after detection",
                         what, detector), 1, word[detector]);
    end
    wait_pin(0, 12, what);
    check_eq($sformatf("%s: pin fall edge", what), flip_edge + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(detector, what);
    if (read_addr != 0) rd(read_addr, word);
    wr(REG_INTFAULT, 32'h1 << detector);
    rd_check(REG_INTFAULT, 32'h0, 32'h1 << detector);

    // asserted pin, a release on the detection edge
    if (refuse_probe) begin
      prepare_flip(entries, data_addr, data);
      flip_edge = next_edge();
      flips.push_back(flip_edge);
      fork
        write_at(flip_edge + 1, REG_ERR_RELEASE, 0);
        begin
          before_edge(flip_edge + 1);
          upset(site, index, bit_index);
        end
      join
      check_release_refused($sformatf("%s, release on the detection edge", what));
      wr(REG_INTFAULT, 32'h1 << detector);
    end

    // asserted pin, a release on the second edge after detection
    prepare_flip(entries, data_addr, data);
    flip_edge = edge_num;
    flips.push_back(flip_edge);
    fork
      upset(site, index, bit_index);
      write_at(flip_edge + 3, REG_ERR_RELEASE, 0);
    join
    wait_pin(1, 10, $sformatf("%s, release on the second edge after detection", what));
    check_eq($sformatf("%s: release edge", what), flip_edge + 5, pin_rise_edge);
    clear_reports(what);

    drain_log();
    foreach (flips[k])
      expect_entry(INT_BASE + detector, flips[k] - 2, SEV_FATAL, 0,
                   $sformatf("%s, upset %0d", what, k));
  endtask

  // an upset that the specification says is never read
  task probe_never(upset_site_e site, int index, int bit_index, string what);
    logic [31:0] word;
    upset(site, index, bit_index);
    expect_pin_stays(1, 40, what);
    rd(REG_INTFAULT, word);
    check_eq($sformatf("%s: INTFAULT", what), 0, word);
    checkers_on();
  endtask

  // QUEUE_FAULT pulsed count times, one log entry each
  task fill_log(int count);
    for (int k = 0; k < count; k++) begin
      pulse(QUEUE_FAULT, 1);
      tick(4);
    end
    tick(10);
  endtask

  // log places and the pops that end their reports: the oldest entry first
  task log_setup();
    gap_bring_up();
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    drain_log();
  endtask

  // Pops every entry up to and including the corrupted one, which must read back with the
  // inverted bit, and releases on the second edge after the pop that removes it.
  task pop_through(int place, jf_ref_pkg::entry_t expected, string what);
    bit valid;
    entry_t entry;
    longint popped;
    for (int k = 0; k <= place; k++) begin
      refuse_release($sformatf("%s, %0d pops to go", what, place + 1 - k));
      pop_entry(valid, entry);
      popped = last_done();
      check_eq($sformatf("%s: entry popped", what), 1, valid);
    end
    check_eq($sformatf("%s: popped index", what), expected.index, entry.index);
    check_eq($sformatf("%s: popped severity", what), expected.sev, entry.sev);
    check_eq($sformatf("%s: popped escalated flag", what), expected.esc, entry.esc);
    check_eq($sformatf("%s: popped timestamp", what), expected.ts, entry.ts);
    release_after_pop(popped, what);
    clear_reports(what);
  endtask

  // a log register or store word that is read before software sees it
  task corrupt_log(upset_site_e site, int place, int entries, int bit_index, string what);
    longint flip_edge;
    int first;
    jf_ref_pkg::entry_t expected;
    first = log_seen.size();
    fill_log(entries);
    check_eq($sformatf("%s: log entries before the upset", what), entries, model.log_count());
    expected = jf_ref_pkg::jf_ref_model::flip_entry(model.log_entry(place), bit_index);
    flip_edge = edge_num;
    if (site == SITE_STORE_WORD)
      upset(site, int'(model.fifo_serial[place] % LOG_DEPTH), bit_index);
    else upset(site, 0, bit_index);
    if (site != SITE_STORE_WORD) begin
      wait_pin(0, 12, what);
      check_eq($sformatf("%s: pin fall edge", what), flip_edge + 4, pin_fall_edge);
    end else begin
      // read only once it reaches place 1
      expect_pin_stays(1, 20, $sformatf("%s, before the pops", what));
      for (int k = 0; k < place - 1; k++) pop_entry_any(what);
      flip_edge = last_done();
      wait_pin(0, 12, what);
      check_eq($sformatf("%s: pin fall edge after the pop into place 1", what), flip_edge + 4,
               pin_fall_edge);
      place = 1;
    end
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, what);
    wr(REG_INTFAULT, 32'h1 << INT_LOG_PARITY);
    rd_check(REG_INTFAULT, 32'h1 << INT_LOG_PARITY, 32'h1 << INT_LOG_PARITY);
    pop_through(place, expected, what);
    drain_log();
    expect_log_parity_rises(first, '{flip_edge - 2}, what);
  endtask

  // the store is read one cycle ahead, so a flip in the word that a pop on the next edge moves
  // into place 1 is never seen
  task store_word_read_ahead(string what);
    longint flip_edge;
    int first;
    first = log_seen.size();
    fill_log(4);
    flip_edge = next_edge() + 3;
    fork
      write_at(flip_edge + 1, REG_LOG_POP, 0);
      begin
        before_edge(flip_edge + 1);
        upset(SITE_STORE_WORD, int'(model.fifo_serial[2] % LOG_DEPTH), ENTRY_INDEX_BIT);
      end
    join
    log_popped++;
    expect_pin_stays(1, 40, what);
    rd_check(REG_INTFAULT, 32'h0);
    checkers_on();
    drain_log();
    expect_log_parity_rises(first, '{}, what);
  endtask

  // the read register or bypass word on the cycle before a pop that moves place 2 up
  task store_read_before_pop(bit bypass, string what);
    longint flip_edge, moved;
    int first;
    jf_ref_pkg::entry_t expected;
    first = log_seen.size();
    fill_log(bypass ? 2 : 3);
    flip_edge = next_edge() + 8;
    fork
      write_at(flip_edge + 1, REG_LOG_POP, 0);
      begin
        if (bypass) queue_entry_at(flip_edge - 1);
        before_edge(flip_edge + 1);
        check_eq($sformatf("%s: log entries before the upset", what), 3, model.log_count());
        if (bypass)
          check_eq($sformatf("%s: place 2 written on the upset edge", what), flip_edge,
                   model.fifo_written_edge[2]);
        expected = jf_ref_pkg::jf_ref_model::flip_entry(model.log_entry(2), ENTRY_TS_BIT + 2);
        upset(bypass ? SITE_STORE_BYPASS : SITE_STORE_READ, 0, ENTRY_TS_BIT + 2);
      end
    join
    log_popped++;
    moved = flip_edge + 1;
    wait_pin(0, 12, what);
    check_eq($sformatf("%s: pin fall edge", what), moved + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    check_report(INT_LOG_PARITY, what);
    pop_through(1, expected, what);
    drain_log();
    expect_log_parity_rises(first, '{moved - 2}, what);
  endtask

  // Unused pair state code 7, reached from RB_DROP, FAILED and ISOLATED by one inverted bit,
  // from ACTIVE by three and from OBSERVE by two, which parity does not see.
  task unused_code_case(int p, int route, string what);
    bit [2:0] from;
    bit [2:0] mask;
    bit was_released;
    bit isolate_before;
    longint flip_edge;
    logic [31:0] word;
    gap_bring_up();
    pair_lines_default();
    pair_defaults(p);
    pair_cfg[p].lines[p] = 1;
    set_policy(p, SEV_RECOVERABLE, p, 0, 0, 0);
    wr(REG_RB_TIMEOUT, 32'd400);
    wr(REG_RB_WINDOW, 32'd2000);
    case (route)
      0: begin
        from = PAIR_RB_DROP;
        mask = 3'b100;
        pair_cfg[p].drop_latency = 60;
      end
      1: begin
        from = PAIR_FAILED;
        mask = 3'b001;
        pair_cfg[p].never_ack = 1;
        wr(REG_RB_CFG, rb_cfg_word(1, 0));
        wr(REG_RB_TIMEOUT, 32'd16);
      end
      2: begin
        from = PAIR_ISOLATED;
        mask = 3'b010;
        pair_cfg[p].never_ack = 1;
        wr(REG_RB_CFG, rb_cfg_word(1, 1));
        wr(REG_RB_TIMEOUT, 32'd16);
      end
      3: begin
        from = PAIR_ACTIVE;
        mask = 3'b111;
      end
      default: begin
        from = PAIR_OBSERVE;
        mask = 3'b011;
      end
    endcase

    // reach the state
    if (from != PAIR_ACTIVE) pair_trigger[p]++;
    for (int n = 0; n < 400 && model.pair_state(3'(p)) != from; n++) tick();
    check_eq($sformatf("%s: pair %0d state before the upset", what, p), from,
             model.pair_state(3'(p)));
    tick(6);
    if (from == PAIR_FAILED) begin
      tick(pmic_cfg.ack_delay + 12);
      if (route == 1 && p == 0) begin
        // an isolate flop set in a FAILED pair stays set
        upset(SITE_PAIR_ANY_ISOLATE, p, 0);
        tick(4);
        check_eq($sformatf("%s: pair_isolate_o after the isolate flop upset", what), 1,
                 vif.pair_isolate[p]);
        wr(REG_INTFAULT, 32'h1 << INT_PAIR_PARITY);
      end
    end
    was_released = vif.err_out_n;
    isolate_before = vif.pair_isolate[p];

    // code 7 from the upset in cycle U, read with its setup on edge U
    flip_edge = next_edge() + 4;
    fork
      begin
        if (route == 3) begin
          before_edge(flip_edge - 3);
          line(p, 1);
          tick();
          line(p, 0);
        end
        before_edge(flip_edge);
        rd(REG_PAIR_STATE, word);
        check_eq($sformatf("%s: PAIR_STATE field in the upset cycle", what), 7,
                 pair_state_of(word, p));
      end
      begin
        before_edge(flip_edge + 1);
        checkers_off();
        flip_pair(p, PAIR_FIELD_STATE, 24'(mask));
      end
    join
    tick(3);
    if (was_released) check_eq($sformatf("%s: pin fall edge", what), flip_edge + 3, pin_fall_edge);
    check_eq($sformatf("%s: rb_req_o", what), 0, vif.rb_req[p]);
    check_eq($sformatf("%s: pair_isolate_o kept", what), isolate_before, vif.pair_isolate[p]);
    rd(REG_PAIR_STATE, word);
    check_eq($sformatf("%s: PAIR_STATE after the upset", what), PAIR_FAILED,
             pair_state_of(word, p));
    rd_check(REG_PAIR_ATTEMPT, 32'h0, 32'h7 << (4 * p));
    rd(REG_STATE, word);
    check_eq($sformatf("%s: STATE.GLOBAL", what), GLOBAL_SAFE_FAILURE,
             word[STATE_GLOBAL_LSB+:GLOBAL_STATE_W]);
    check_eq($sformatf("%s: STATE.FATAL", what), 1, word[STATE_FATAL_BIT]);
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_INTFAULT, word);
    check_eq($sformatf("%s: PAIR_PARITY reported", what), $countones(mask) % 2,
             word[INT_PAIR_PARITY]);
    refuse_release(what);
    checkers_on();
    drain_log();
    if ($countones(mask) % 2 == 1)
      expect_entry(INT_BASE + INT_PAIR_PARITY, flip_edge - 2, SEV_FATAL, 0, what);
    if (route == 3) expect_entry(p, flip_edge - 3, SEV_RECOVERABLE, 0, what);
    pair_lines_default();
    pair_defaults(p);
  endtask

  task test_pair_state_unused();
    int pairs[$];
    int cases;
    string routes[5];
    routes = '{"RB_DROP", "FAILED", "ISOLATED", "ACTIVE", "OBSERVE"};
    cases = 0;
    pairs.push_back(0);
    if (NUM_PAIRS > 1) pairs.push_back(NUM_PAIRS - 1);
    foreach (pairs[k]) begin
      for (int route = 0; route < 5; route++) begin
        // ISOLATED needs a spare, which a one-pair build cannot have
        if (route == 2 && NUM_PAIRS == 1) continue;
        unused_code_case(pairs[k], route, $sformatf("pair %0d %s to code 7", pairs[k],
                                                    routes[route]));
        cases++;
      end
    end
    measure($sformatf("code 7 reached %0d times in %0d pairs, ISOLATED route %s", cases,
                      pairs.size(), NUM_PAIRS > 1 ? "included" : "not reachable"));
  endtask

  // every pair state word, then the request, isolate, attempt and parity flops
  task test_parity_pair_every();
    int ends[$];
    gap_bring_up();
    for (int p = 0; p < NUM_PAIRS; p++)
      probe_window(SITE_PAIR_ANY_STATE, p, 2, $sformatf("pair %0d state bit 2 upset", p), -1, 0,
                   REG_PAIR_STATE);
    ends.push_back(0);
    if (NUM_PAIRS > 1) ends.push_back(NUM_PAIRS - 1);
    foreach (ends[k]) begin
      probe_window(SITE_PAIR_ANY_REQ, ends[k], 0,
                   $sformatf("pair %0d request flop upset", ends[k]));
      probe_window(SITE_PAIR_ANY_ISOLATE, ends[k], 0,
                   $sformatf("pair %0d isolate flop upset", ends[k]));
      probe_window(SITE_PAIR_ANY_ATTEMPT, ends[k], 1,
                   $sformatf("pair %0d attempt bit 1 upset", ends[k]));
      probe_window(SITE_PAIR_ANY_PARITY, ends[k], 0,
                   $sformatf("pair %0d parity flop upset", ends[k]));
    end
    for (int n = 0; n < 2000 && model.global_state() != GLOBAL_NORMAL; n++) tick();
    rd_check(REG_PAIR_STATE, 32'h0);
    audit_log();
  endtask

  task test_parity_log_places();
    log_setup();

    // oldest entry in the head register, and the second-oldest
    corrupt_log(SITE_LOG_PLACE0, 0, 3, ENTRY_TS_BIT + 3, "log head timestamp upset");
    corrupt_log(SITE_LOG_PLACE0, 0, 1, ENTRY_INDEX_BIT, "log head index upset, one entry");
    corrupt_log(SITE_LOG_PLACE0, 0, 2, ENTRY_PARITY_BIT, "log head parity upset");
    corrupt_log(SITE_LOG_PLACE1, 1, 3, ENTRY_SEV_BIT, "second log entry severity upset");
    corrupt_log(SITE_LOG_PLACE1, 1, 2, ENTRY_ESC_WORD_BIT, "second log entry escalated upset");
    probe_window(SITE_LOG_PLACE1, 0, ENTRY_INDEX_BIT, "second log place upset, log empty", 0);
    probe_window(SITE_LOG_PLACE1, 0, ENTRY_TS_BIT, "second log place upset, one entry", 1);
    drain_log();

    // store words of a middle and of the newest entry, read once they reach place 1
    corrupt_log(SITE_STORE_WORD, 2, 5, ENTRY_TS_BIT + 1, "middle store word upset");
    corrupt_log(SITE_STORE_WORD, 4, 5, ENTRY_INDEX_BIT + 1, "newest store word upset");

    // store words never read again: the two oldest places, and one read ahead
    fill_log(3);
    probe_never(SITE_STORE_WORD, int'(model.fifo_serial[0] % LOG_DEPTH), ENTRY_INDEX_BIT,
                "oldest store word upset");
    probe_never(SITE_STORE_WORD, int'(model.fifo_serial[1] % LOG_DEPTH), ENTRY_INDEX_BIT,
                "second store word upset");
    drain_log();
    store_word_read_ahead("store word upset one edge before its pop");

    // read register and bypass word, with and without a pop on the next edge
    store_read_before_pop(0, "store read register upset before a pop");
    store_read_before_pop(1, "store bypass word upset before a pop");
    fill_log(3);
    probe_never(SITE_STORE_READ, 0, ENTRY_INDEX_BIT, "store read register upset, no pop");
    probe_never(SITE_STORE_BYPASS, 0, ENTRY_INDEX_BIT, "store bypass word upset, no pop");
    drain_log();
    audit_log();
  endtask

  // control words of the queue and the log, both copies, reported for one cycle and without
  // any effect on the log
  task test_parity_log_control();
    upset_site_e sites[$];
    log_setup();
    sites = '{
        SITE_QUEUE_OCCUPANCY,
        SITE_QUEUE_NEXT_INDEX,
        SITE_QUEUE_CONTROL_PARITY,
        SITE_QUEUE_OCCUPANCY_B,
        SITE_QUEUE_NEXT_INDEX_B,
        SITE_FIFO_COUNT,
        SITE_FIFO_COUNT_B,
        SITE_FIFO_READ_POINTER,
        SITE_FIFO_READ_POINTER_B,
        SITE_FIFO_WRITE_POINTER,
        SITE_FIFO_WRITE_POINTER_B,
        SITE_FIFO_HEAD_VALID,
        SITE_FIFO_HEAD_VALID_B,
        SITE_FIFO_BYPASS_FLAG,
        SITE_FIFO_BYPASS_FLAG_B,
        SITE_FIFO_CONTROL_PARITY
    };
    foreach (sites[k]) begin
      probe_window(sites[k], 0, 0, $sformatf("%s upset, log empty", sites[k].name()), 0);
      probe_window(sites[k], 0, 1, $sformatf("%s upset, 2 entries", sites[k].name()), 2);
    end
    probe_window(SITE_FIFO_COUNT, 0, 6, "log count bit 6 upset, 1 entry", 1);
    probe_window(SITE_FIFO_COUNT_B, 0, 6, "second log count bit 6 upset, 1 entry", 1);
    fill_log(3);
    drain_log();
    audit_log();
  endtask

  // an idle pipeline gains 2^bit from each stage upset, the count reads its inverted bit
  task test_parity_log_overflow_pipe();
    upset_site_e stages[3];
    int bits[3];
    gap_bring_up();
    wr(REG_EVENT_EN, (32'h1 << EV_INTERNAL) | (32'h1 << EV_LOG_OVERFLOW));
    overflow_cleared = 1;
    checkers_held_off = 1;
    stages = '{SITE_OVERFLOW_GROUP, SITE_OVERFLOW_PART, SITE_OVERFLOW_TOTAL};
    bits = '{2, 3, 5};
    foreach (stages[s]) begin
      probe_window(stages[s], 0, bits[s], $sformatf("%s bit %0d upset", stages[s].name(), bits[s]),
                   -1, 0, REG_LOG_OVERFLOW);
      rd_check(REG_LOG_OVERFLOW, 32'(2 << bits[s]));
      wr(REG_LOG_OVERFLOW, 0);
      clear_events();
    end
    probe_window(SITE_OVERFLOW_GROUP_PARITY, 0, 0, "overflow group parity upset");
    probe_window(SITE_OVERFLOW_PART_PARITY, 0, 0, "overflow partial sum parity upset");
    probe_window(SITE_OVERFLOW_TOTAL_PARITY, 0, 0, "overflow total parity upset");
    probe_window(SITE_OVERFLOW_COUNT, 0, 4, "LOG_OVERFLOW bit 4 upset", -1, 0, REG_LOG_OVERFLOW);
    rd_check(REG_LOG_OVERFLOW, 32'h0);

    // a count left corrupted counts on until cleared
    upset(SITE_OVERFLOW_COUNT, 0, 9);
    rd_check(REG_LOG_OVERFLOW, 32'h1 << 9);
    tick(pmic_cfg.ack_delay + 12);
    release_and_clear("LOG_OVERFLOW bit 9 upset");
    rd_check(REG_LOG_OVERFLOW, 32'h1 << 9);
    wr(REG_LOG_OVERFLOW, 0);
    probe_window(SITE_OVERFLOW_GREW, 0, 0, "overflow grown flag upset", -1, 0, REG_EVENTS);
    probe_window(SITE_OVERFLOW_COUNT_PARITY, 0, 0, "overflow count parity upset");
    clear_events();
    audit_log();
  endtask

  task test_parity_first_fault();
    logic [31:0] word;
    gap_bring_up();
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    pulse(QUEUE_FAULT, 1);
    tick(8);

    // a held capture corrupted in place
    rd(REG_FF_INFO, word);
    check_eq("FF_INFO index before the upsets", QUEUE_FAULT, word[ENTRY_INDEX_LSB+:INDEX_W]);
    probe_window(SITE_FIRST_INDEX, 0, 0, "first-fault index bit 0 upset", -1, 0, REG_FF_INFO);
    rd_check(REG_FF_INFO, word);
    probe_window(SITE_FIRST_CODE, 0, CODE_ESC_BIT, "first-fault escalated flag upset", -1, 0,
                 REG_FF_INFO);
    probe_window(SITE_FIRST_CODE, 0, 0, "first-fault severity bit 0 upset", -1, 0, REG_FF_INFO);
    probe_window(SITE_FIRST_TS, 0, 7, "first-fault timestamp bit 7 upset", -1, 0, REG_FF_TS_LO);
    probe_window(SITE_FIRST_PARITY, 0, 0, "first-fault parity upset", -1, 0, REG_FF_INFO);
    rd_check(REG_FF_INFO, word);

    // valid cleared, so the detector rise is captured next
    probe_window(SITE_FIRST_VALID, 0, 0, "first-fault valid bit upset", -1, 0, REG_FF_INFO);
    wr(REG_FF_INFO, 0);
    rd_check(REG_FF_INFO, 32'h0);

    // valid set on an empty capture blocks capture until FF_INFO is written
    upset(SITE_FIRST_VALID, 0, 0);
    tick(pmic_cfg.ack_delay + 12);
    rd_check(REG_FF_INFO, 32'h1 << ENTRY_VALID_BIT);
    pulse(QUEUE_FAULT, 1);
    tick(8);
    rd_check(REG_FF_INFO, 32'h1 << ENTRY_VALID_BIT);
    wr(REG_FF_INFO, 0);
    pulse(QUEUE_FAULT, 1);
    tick(8);
    rd(REG_FF_INFO, word);
    check_eq("FF_INFO index after the clear", QUEUE_FAULT, word[ENTRY_INDEX_LSB+:INDEX_W]);
    release_and_clear("first-fault valid bit set on an empty capture");
    drain_log();
    audit_log();
  endtask

  task test_parity_regs_flops();
    logic [31:0] word;
    longint flip_edge;
    gap_bring_up();

    // transfer flops with no transfer under way
    probe_window(SITE_APB_PREADY, 0, 0, "pready flop upset");
    probe_window(SITE_APB_PSLVERR, 0, 0, "pslverr flop upset");
    probe_window(SITE_APB_WRITE_DATA, 0, 3, "write data bit 3 upset");
    probe_window(SITE_APB_INDEX, 0, 0, "word index bit 0 upset");
    probe_window(SITE_APB_READ_BAD, 0, 0, "read error flag upset");
    probe_window(SITE_APB_CONTROL_PARITY, 0, 0, "transfer parity upset");
    probe_window(SITE_APB_KEY_ARMED, 0, 0, "key armed flop upset");

    // a key-armed flop set by an upset lets the second key value unlock
    wr(REG_LOCK, 32'h1);
    upset(SITE_APB_KEY_ARMED, 0, 0);
    wr(REG_KEY, KEY_SECOND);
    rd_check(REG_LOCK, 32'h0);
    tick(pmic_cfg.ack_delay + 12);
    release_and_clear("key armed by an upset");

    // command flops act as their write on the next edge
    probe_window(SITE_COMMAND, CMD_WE_CTRL, 0, "CTRL write strobe upset", -1, 0, REG_CTRL,
                 REG_EVENTS, 32'h1 << CTRL_ALARM_EN_BIT);
    rd_check(REG_CTRL, 32'h1 << CTRL_ALARM_EN_BIT);
    wr(REG_CTRL, 32'h0);
    probe_window(SITE_COMMAND, CMD_WE_LOCK, 0, "LOCK write strobe upset", -1, 0, REG_LOCK);
    rd_check(REG_LOCK, 32'h1);
    probe_window(SITE_COMMAND, CMD_UNLOCK, 0, "unlock strobe upset", -1, 0, REG_LOCK);
    rd_check(REG_LOCK, 32'h0);
    probe_window(SITE_COMMAND, CMD_LOCK_VIOLATION, 0, "lock violation strobe upset", -1, 0,
                 REG_EVENTS);
    probe_window(SITE_COMMAND, CMD_ALARM_ACK, 0, "alarm acknowledge strobe upset");
    probe_window(SITE_COMMAND, CMD_RELEASE, 0, "release strobe upset");
    probe_window(SITE_COMMAND, CMD_FF_CLEAR, 0, "FF_INFO clear strobe upset", -1, 0, REG_FF_INFO);
    probe_window(SITE_COMMAND, CMD_OVF_CLEAR, 0, "LOG_OVERFLOW clear strobe upset");
    wr(REG_ESC_PROF0, esc_word(2, 40));
    probe_window(SITE_COMMAND, CMD_ESC_RESTART, 0, "profile 0 restart strobe upset");
    wr(REG_ESC_PROF0, 32'h0);

    // a pop strobe takes the oldest entry
    set_policy(QUEUE_FAULT, SEV_INTERRUPT, 0, 0, 0, 0);
    fill_log(2);
    upset(SITE_COMMAND, CMD_LOG_POP, 0);
    rd_check(REG_LOG_STATUS, 32'd1);
    log_popped++;
    tick(pmic_cfg.ack_delay + 12);
    release_and_clear("log pop strobe upset");
    drain_log();

    // a TEST.PARITY strobe leaves CTRL with bad parity until CTRL is written
    flip_edge = edge_num;
    upset(SITE_COMMAND, CMD_TEST_PARITY, 0);
    wait_pin(0, 12, "TEST.PARITY strobe upset");
    check_eq("TEST.PARITY strobe upset: pin fall edge", flip_edge + 4, pin_fall_edge);
    tick(pmic_cfg.ack_delay + 12);
    refuse_release("TEST.PARITY strobe upset");
    wr(REG_CTRL, 32'h0);
    flip_edge = last_done();
    write_at(flip_edge + 2, REG_ERR_RELEASE, 0);
    wait_pin(1, 10, "TEST.PARITY strobe upset, CTRL written");
    check_eq("TEST.PARITY strobe upset: release edge after the CTRL write", flip_edge + 4,
             pin_rise_edge);
    clear_reports("TEST.PARITY strobe upset");

    // read flops outside a read
    probe_window(SITE_READ_SELECT, READ_MISC, 0, "miscellaneous read select upset", -1, 1);
    probe_window(SITE_READ_SELECT, READ_STATUS, 0, "STATUS read select upset", -1, 1);
    probe_window(SITE_READ_SELECT, READ_INJECT, 0, "INJECT read select upset", -1, 1);
    probe_window(SITE_READ_SELECT, READ_LEVEL, 0, "LEVEL read select upset", -1, 1);
    probe_window(SITE_READ_SELECT, READ_POLICY, 0, "POLICY read select upset", -1, 1);
    probe_window(SITE_READ_DATA, 0, 4, "read data bit 4 upset");
    probe_window(SITE_READ_PARITY, 0, 0, "read data parity upset");

    // a read data bit inverted in the response cycle reaches software
    flip_edge = next_edge() + 2;
    fork
      begin
        before_edge(flip_edge - 1);
        rd(REG_ID, word);
      end
      begin
        before_edge(flip_edge + 1);
        upset(SITE_READ_DATA, 0, 4);
      end
    join
    check_eq("ID read with data bit 4 inverted in the response", ID_VALUE ^ 32'h10, word);
    tick(pmic_cfg.ack_delay + 12);
    release_and_clear("read data upset in a response");

    // event flops
    probe_window(SITE_EVENT_FLOP, 0, EV_LOCK_VIOLATION, "LOCK_VIOLATION event flop upset", -1, 0,
                 REG_EVENTS);
    probe_window(SITE_EVENT_FLOP, 0, EV_INTERNAL, "INTERNAL event flop upset");
    probe_window(SITE_INTFAULT_FLOP, 0, INT_VOTE, "INTFAULT VOTE flop upset");
    probe_window(SITE_IRQ_FLOP, 0, 0, "irq_o flop upset");
    probe_window(SITE_EVENT_FLOP_PARITY, 0, 0, "event parity upset");

    // an INTFAULT bit set by an upset is no live fault
    upset(SITE_INTFAULT_FLOP, 0, INT_VOTE);
    tick(pmic_cfg.ack_delay + 12);
    rd(REG_INTFAULT, word);
    check_eq("INTFAULT VOTE set by an upset", 1, word[INT_VOTE]);
    release_and_clear("INTFAULT flop set by an upset");
    rd_check(REG_INTFAULT, 32'h0);
    audit_log();
  endtask

  `undef JF_ACCESS
  `undef JF_DUT
