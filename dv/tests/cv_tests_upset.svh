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
    finish_traffic(3'b111);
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
    finish_traffic(3'b111);
    expect_masked(lane, 1'b0);
  endtask

  // Three different address upsets on one device AR: no majority, so HOLD and a rollback. The
  // program writes only the SRAM, so the epoch is not output-committed. With committed set, a
  // device write comes first, and the rollback is refused with the full-reset request.
  task automatic load_three_differ_script(input logic committed);
    logic [AXI_ADDR_W-1:0] row;
    int unsigned op;
    row = SRAM_BASE + 48'h2_0000;
    op = 0;
    if (committed) begin
      script_op(op++, OP_DEV_STORE, 4'd4, DEV_BASE + 48'h200, 0, 3'd3, 0);
      script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    end
    script_op(op++, OP_NC_STORE, 4'd1, row, 8'd3, 3'd4, 0);
    script_op(op++, OP_NC_STORE, 4'd2, row + 48'h40, 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_DEV_LOAD, 4'd3, DEV_BASE + 48'h100, 0, 3'd3, 0);
    script_op(op++, OP_DEV_LOAD, 4'd3, DEV_BASE + 48'h140, 0, 3'd3, 0);
    script_op(op++, OP_NC_LOAD, 4'd1, row, 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
    script_op(op++, OP_NC_STORE, 4'd2, row + 48'h80, 8'd3, 3'd4, 0);
    script_op(op++, OP_NC_LOAD, 4'd2, row + 48'h40, 8'd3, 3'd4, 0);
    script_op(op++, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  task automatic test_three_differ(input logic committed);
    logic [APB_DATA_W-1:0] value;
    int unsigned ar_before;
    int unsigned aw_before;
    load_three_differ_script(committed);

    // The first AR after the boot is the first device load of the script
    fork
      start_system(3'b111);
      g_lane[0].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 0, AXI_DATA_W'(48'h40));
      g_lane[1].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 0, AXI_DATA_W'(48'h80));
      g_lane[2].u_upset.beat_upset(UPSET_FLIP, CHAN_AR, 0, AXI_DATA_W'(48'h100));
    join
    ar_before = egress_ar_count;
    aw_before = egress_aw_count;

    // Nothing new leaves in HOLD, which lasts until the rollback restarts the lanes
    for (int unsigned step = 0; step < 1000 && seq_rollbacks == 0; step++) begin
      @(negedge clk);
      expect_true("no AR presented in HOLD", !m_arvalid_o || ar_waiting);
      expect_true("no AW presented in HOLD", !m_awvalid_o || aw_waiting);
      expect_true("only null strobes in HOLD", !m_wvalid_o || m_wstrb_o == '0 || w_waiting);
    end
    expect_true("AR count frozen in HOLD", egress_ar_count <= ar_before + 1);
    expect_true("AW count frozen in HOLD", egress_aw_count <= aw_before + 1);

    if (committed) begin
      wait (sup_fault_o == RAIL_FAULT || cycle > cycle_limit - 4000);
      expect_full_reset_stop(3'b111);
      reg_read(REG_STATUS, value);
      expect_true("STATUS HOLD", value[STATUS_HOLD_BIT]);
      reg_read(REG_SEQ_STATUS, value);
      expect_true("SEQ_STATUS output-committed", value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]);
      reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 0);
      expect_equal("rollbacks seen at the lane ports", 64'(seq_rollbacks), 0);
    end else begin
      finish_traffic(3'b111);
      reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 1);
      expect_equal("rollbacks seen at the lane ports", 64'(seq_rollbacks), 1);
      reg_read(REG_STATUS, value);
      expect_true("STATUS HOLD cleared by the restart", !value[STATUS_HOLD_BIT]);
      expect_true("STATUS no full-reset request", !value[STATUS_FULL_RESET_BIT]);
      reg_read(REG_SEQ_STATUS, value);
      expect_true("SEQ_STATUS not output-committed", !value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]);
      reg_read(REG_IRQ_STATUS, value);
      expect_true("IRQ_STATUS recovery event", value[IRQ_RECOVERY]);
      expect_lockstep(3'b111);
      expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
    end
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 1);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS NO_MAJORITY", value[IRQ_NO_MAJORITY]);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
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
    finish_traffic(3'b111);
    expect_true("device reads left after the upset", egress_ar_count > reads_before);
    reg_read(REG_CNT_ODD_LANE1, value);
    expect_true("CNT_ODD_LANE1 names the upset lane", value != 0);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    reg_read(REG_STATUS, value);
    expect_true("no HOLD", !value[STATUS_HOLD_BIT]);
    reg_read(REG_CNT_RESYNC, value);
    expect_true("CNT_RESYNC counts the resync of lane 1", value != 0);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // One copy of the ID, response and last bits of a buffered egress R beat or B response is
  // flipped while the entry holds a response. +upset_copy=N pins the copy, and +egress_buffer=r
  // or +egress_buffer=b flips in that buffer only.
  localparam int unsigned EGRESS_R_TRIPLE_W = AXI_ID_W + AXI_RESP_W + 1;
  localparam int unsigned EGRESS_B_TRIPLE_W = AXI_ID_W + AXI_RESP_W;

  function automatic void flip_egress_entry(input bit write_rsp, input int entry, input int copy,
                                            input int position);
    case ({write_rsp, 1'(entry), 2'(copy)})
      4'b0000: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[0].u_triple.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
      4'b0001: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[0].u_triple.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
      4'b0010: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[0].u_triple.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      4'b0100: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[1].u_triple.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
      4'b0101: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[1].u_triple.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
      4'b0110: u_dut.u_egress.u_rsp.u_r_buffer.g_entry[1].u_triple.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      4'b1000: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[0].u_triple.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
      4'b1001: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[0].u_triple.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
      4'b1010: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[0].u_triple.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
      4'b1100: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[1].u_triple.g_copy[0].u_copy.copy_q[position] ^= 1'b1;
      4'b1101: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[1].u_triple.g_copy[1].u_copy.copy_q[position] ^= 1'b1;
      default: u_dut.u_egress.u_rsp.u_b_buffer.g_entry[1].u_triple.g_copy[2].u_copy.copy_q[position] ^= 1'b1;
    endcase
  endfunction

  // Returns a buffer entry that holds a response, or -1.
  function automatic int live_egress_entry(input bit write_rsp);
    logic [1:0] count;
    logic head;
    if (write_rsp) begin
      count = u_dut.u_egress.u_rsp.u_b_buffer.state_q.count;
      head  = u_dut.u_egress.u_rsp.u_b_buffer.state_q.head;
    end else begin
      count = u_dut.u_egress.u_rsp.u_r_buffer.state_q.count;
      head  = u_dut.u_egress.u_rsp.u_r_buffer.state_q.head;
    end
    if (count == 2'd0) return -1;
    if (count == 2'd2 && $urandom_range(1) == 1) return int'(!head);
    return int'(head);
  endfunction

  task automatic test_egress_buffer_upset();
    logic [APB_DATA_W-1:0] value;
    int unsigned flips[2];
    int copy_pin;
    string only;
    bit done;
    if (!$value$plusargs("upset_copy=%d", copy_pin)) copy_pin = -1;
    if (!$value$plusargs("egress_buffer=%s", only)) only = "";
    flips = '{0, 0};
    done = 1'b0;
    start_system(3'b111);
    reg_expect("CNT_TMR_CORRECTED before the upsets", REG_CNT_TMR_CORRECTED, 0);
    fork
      begin
        finish_traffic(3'b111);
        done = 1'b1;
      end
      begin
        int unsigned turn = 0;
        while (!done) begin
          bit write_rsp = (only == "b") || (only != "r" && turn[0]);
          int entry;
          @(negedge clk);
          entry = live_egress_entry(write_rsp);
          if (entry >= 0) begin
            flip_egress_entry(write_rsp, entry, copy_pin >= 0 ? copy_pin : $urandom_range(2),
                              $urandom_range((write_rsp ? EGRESS_B_TRIPLE_W : EGRESS_R_TRIPLE_W) - 1));
            flips[write_rsp]++;
            turn++;
            repeat (3 + $urandom_range(12)) @(negedge clk);
          end
        end
      end
    join
    $display("INFO %0d R entry and %0d B entry copies flipped", flips[0], flips[1]);
    if (only != "b") expect_true("R buffer entries flipped", flips[0] != 0);
    if (only != "r") expect_true("B buffer entries flipped", flips[1] != 0);
    reg_read(REG_CNT_TMR_CORRECTED, value);
    expect_true("CNT_TMR_CORRECTED counts the upsets", value != 0);
    reg_expect("CNT_RSP_DROPPED", REG_CNT_RSP_DROPPED, 0);
    expect_clean_counters();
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
      "three_differ": begin
        profile = PROFILE_SCRIPT;
        test_three_differ(1'b0);
      end
      "three_differ_committed": begin
        profile = PROFILE_SCRIPT;
        test_three_differ(1'b1);
      end
      "reset_sync_upset": test_reset_sync_upset();
      "tmr_copy_upset": test_tmr_copy_upset();
      "egress_buffer_upset": test_egress_buffer_upset();
      "fifo_pointer_upset": test_fifo_pointer_upset();
      default: found = 1'b0;
    endcase
  endtask
