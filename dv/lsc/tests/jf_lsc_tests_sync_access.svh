  // synchronizer deposits of the tests, each read by the edge that ends its cycle
  always @(negedge tb_if.clk) begin
    if (tests != null) begin
      foreach (tests.sync_plan[i]) begin
        if (tests.sync_plan[i].cycle != edge_num) continue;
        case (tests.sync_plan[i].flop)
          SYNC_A1:
          dut.u_ctrl.u_fcu_sync.u_chain_a.stage1_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
          SYNC_A2:
          dut.u_ctrl.u_fcu_sync.u_chain_a.stage2_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
          SYNC_B1:
          dut.u_ctrl.u_fcu_sync.u_chain_b.stage1_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
          SYNC_B2:
          dut.u_ctrl.u_fcu_sync.u_chain_b.stage2_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
          SYNC_HELD_A:
          dut.u_ctrl.u_fcu_sync.held_a_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
          default: dut.u_ctrl.u_fcu_sync.held_b_q[tests.sync_plan[i].index] = tests.sync_plan[i].value;
        endcase
      end
      tests.sync_prune();
    end
  end
