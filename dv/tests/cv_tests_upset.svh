  // LANE AND SELF-PROTECTION UPSETS
  task automatic test_beat_upset(input int lane, input int unsigned kind,
                                 input channel_e channel);
    logic [AXI_DATA_W-1:0] mask;
    start_system(3'b111);
    checked_lanes[lane] = 1'b0;

    // A dropped or repeated beat breaks AXI at the upset lane's own port, which is the upset
    // itself and not a fault of the subsystem, so that port's protocol checker is cleared.
    if (kind == UPSET_DROP || kind == UPSET_READY) lane_unchecked[lane] = 1'b1;
    mask = (channel == CHAN_W) ? {32'h0, 32'h0100_0000, 64'h0} : AXI_DATA_W'(48'h40);
    upset_beat(lane, kind, channel, 300, mask);
    finish_traffic(3'b111 & ~(3'b001 << lane));
    expect_masked(lane, kind != UPSET_READY);
  endtask

  task automatic test_state_upset(input int lane, input int unsigned what);
    start_system(3'b111);
    checked_lanes[lane] = 1'b0;
    lane_unchecked[lane] = 1'b1;
    repeat (400) @(negedge clk);
    case (what)
      0: g_lane[1].u_upset.flip_pc(3);
      1: g_lane[2].u_upset.flip_register(seed % 16, 2);
      default: g_lane[0].u_upset.flip_l1(0, 200, 2000);
    endcase
    finish_traffic(3'b111 & ~(3'b001 << lane));
    expect_masked(lane, 1'b0);
  endtask

  // Different address upsets in every lane on the same beat: no majority.
  task automatic test_three_differ();
    int unsigned hold_cycle;
    start_system(3'b111);
    checked_lanes = '0;
    fork
      g_lane[0].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 300, AXI_DATA_W'(48'h40));
      g_lane[1].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 300, AXI_DATA_W'(48'h80));
      g_lane[2].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 300, AXI_DATA_W'(48'h100));
    join
    wait (sup_fault_o == RAIL_FAULT || cycle > cycle_limit - 2000);
    expect_equal("two-rail fault after no majority", 64'(sup_fault_o), 64'(RAIL_FAULT));
    hold_cycle = cycle;

    // Nothing new leaves once the hold is in place
    repeat (20) @(negedge clk);
    begin
      int unsigned ar_before;
      int unsigned aw_before;
      ar_before = egress_ar_count;
      aw_before = egress_aw_count;
      repeat (1000) begin
        @(negedge clk);
        expect_true("no AR presented in HOLD", !m_arvalid_o || ar_waiting);
        expect_true("no AW presented in HOLD", !m_awvalid_o || aw_waiting);
        expect_true("only null strobes in HOLD", !m_wvalid_o || m_wstrb_o == '0 || w_waiting);
      end
      expect_true("AR count frozen in HOLD", egress_ar_count <= ar_before + 1);
      expect_true("AW count frozen in HOLD", egress_aw_count <= aw_before + 1);
    end
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 1);
    begin
      logic [APB_DATA_W-1:0] status;
      reg_read(REG_STATUS, status);
      expect_true("STATUS HOLD", status[STATUS_HOLD_BIT]);
      expect_true("STATUS full-reset request", status[STATUS_FULL_RESET_BIT]);
      reg_read(REG_IRQ_STATUS, status);
      expect_true("IRQ_STATUS NO_MAJORITY", status[IRQ_NO_MAJORITY]);
    end
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    $display("INFO hold seen at cycle %0d", hold_cycle);
  endtask


  // One copy of the rst_ni synchronizer drops for one cycle in mid-traffic.
  task automatic test_reset_sync_upset();
    int unsigned rises;
    start_system(3'b111);
    reg_write(REG_SCRUB_INTERVAL, 32'd777);
    repeat (600) @(negedge clk);
    expect_true("synchronizer output stage found", sync_output_bit >= 0);
    rises = lane_reset_rises;

    // The flop is deposited low, so it reloads from the stage before it at the next edge.
    u_dut.u_reset_ctrl.g_copy[1].u_sync.stage_q[sync_output_bit] = 1'b0;
    finish_traffic(3'b111);
    expect_equal("lane resets after the synchronizer upset", 64'(lane_reset_rises - rises), 0);
    reg_expect("SCRUB_INTERVAL kept", REG_SCRUB_INTERVAL, 32'd777);
    reg_expect("RESET_CAUSE", REG_RESET_CAUSE, 32'(1 << CAUSE_POWER_ON_BIT));
    expect_clean_counters();
  endtask

  // One copy of a voter and an egress TMR register are flipped in mid-traffic.
  task automatic test_tmr_copy_upset();
    logic [APB_DATA_W-1:0] value;
    start_system(3'b111);
    repeat (500) @(negedge clk);
    reg_expect("CNT_TMR_CORRECTED before the upsets", REG_CNT_TMR_CORRECTED, 0);
    u_dut.u_voter.u_aw.u_history.g_copy[1].u_copy.copy_q[0] =
        !u_dut.u_voter.u_aw.u_history.g_copy[1].u_copy.copy_q[0];
    repeat (300) @(negedge clk);
    u_dut.u_egress.u_aw_stage.u_valid.g_copy[2].u_copy.copy_q[0] =
        !u_dut.u_egress.u_aw_stage.u_valid.g_copy[2].u_copy.copy_q[0];
    finish_traffic(3'b111);
    reg_read(REG_CNT_TMR_CORRECTED, value);
    expect_true("CNT_TMR_CORRECTED counts the upsets", value != 0);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS TMR copy corrected", value[IRQ_TMR]);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
    expect_clean_counters();
  endtask

  // Lane 1's AR FIFO write pointer is flipped: lanes 0 and 2 carry on and lane 1 is named.
  task automatic test_fifo_pointer_upset();
    logic [APB_DATA_W-1:0] value;
    int unsigned reads_before;
    start_system(3'b111);
    checked_lanes[1] = 1'b0;
    repeat (500) @(negedge clk);
    u_scoreboard.lane_upset(1);
    reads_before = egress_ar_count;
    u_dut.g_ingress[1].u_ingress.u_ar_fifo.write_ptr_q[0] =
        !u_dut.g_ingress[1].u_ingress.u_ar_fifo.write_ptr_q[0];
    finish_traffic(3'b101);
    expect_true("device reads left after the upset", egress_ar_count > reads_before);
    reg_read(REG_CNT_ODD_LANE1, value);
    expect_true("CNT_ODD_LANE1 names the upset lane", value != 0);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    reg_read(REG_STATUS, value);
    expect_true("no HOLD", !value[STATUS_HOLD_BIT]);
    reg_read(REG_LAST_EVENT_INFO, value);
    expect_equal("LAST_EVENT_INFO lane", 64'(value[9:8]), 1);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // TEST TABLE
  task automatic run_upset_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "upset_aw_l0": test_beat_upset(0, UPSET_FLIP, CHAN_AW);
      "upset_aw_l1": test_beat_upset(1, UPSET_FLIP, CHAN_AW);
      "upset_aw_l2": test_beat_upset(2, UPSET_FLIP, CHAN_AW);
      "upset_w_l0": test_beat_upset(0, UPSET_FLIP, CHAN_W);
      "upset_w_l1": test_beat_upset(1, UPSET_FLIP, CHAN_W);
      "upset_w_l2": test_beat_upset(2, UPSET_FLIP, CHAN_W);
      "upset_ar_l0": test_beat_upset(0, UPSET_FLIP, CHAN_AR);
      "upset_ar_l1": test_beat_upset(1, UPSET_FLIP, CHAN_AR);
      "upset_ar_l2": test_beat_upset(2, UPSET_FLIP, CHAN_AR);
      "upset_drop_w_l1": test_beat_upset(1, UPSET_DROP, CHAN_W);
      "upset_drop_ar_l2": test_beat_upset(2, UPSET_DROP, CHAN_AR);
      "upset_ready_aw_l0": test_beat_upset(0, UPSET_READY, CHAN_AW);
      "upset_pc_l1": test_state_upset(1, 0);
      "upset_reg_l2": test_state_upset(2, 1);
      "upset_l1_l0": test_state_upset(0, 2);
      "three_differ": test_three_differ();
      "reset_sync_upset": test_reset_sync_upset();
      "tmr_copy_upset": test_tmr_copy_upset();
      "fifo_pointer_upset": test_fifo_pointer_upset();
      default: found = 1'b0;
    endcase
  endtask
