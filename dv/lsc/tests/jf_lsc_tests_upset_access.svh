  // protection upsets of the fatal-cause tests, applied between edges
  always @(negedge tb_if.clk) begin
    if (tests != null && tests.flip_pending && edge_num >= tests.flip_edge) begin
      case (tests.flip_kind)
        UPSET_PC: dut.u_ckpt.pc_code_q = dut.u_ckpt.pc_code_q ^ tests.flip_mask;
        UPSET_STATE_PARITY: dut.u_ctrl.state_parity_q = !dut.u_ctrl.state_parity_q;
        UPSET_QUEUE: dut.u_bus.store_parity_q = ~dut.u_bus.store_parity_q;
        default: ;
      endcase
      tests.flip_done = edge_num;
      tests.flip_pending = 0;
    end
  end
