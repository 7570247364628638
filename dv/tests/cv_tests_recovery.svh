  // LANE ENABLE AND RECOVERY
  task automatic retire_lanes(input logic [2:0] enable);
    reg_write(REG_CTRL, 32'(enable));
    vote_mask = enable;
    checked_lanes = enable;
  endtask

  // RETIRE A LANE IN MID-TRAFFIC
  // Lane 2 leaves the vote mask while W bursts are in flight. Device writes are then held until
  // a commit, so the release check waits for a checkpoint and the drain of the hold buffer.
  task automatic test_retire_lane();
    logic [APB_DATA_W-1:0] status;
    start_system(3'b111);
    wait (m_wvalid_o && !m_wlast_o);
    retire_lanes(3'b011);
    reg_read(REG_STATUS, status);
    expect_equal("vote mask after retiring lane 2", 64'(status[STATUS_ACTIVE_LSB+:3]), 64'(3'b011));
    expect_true("DMR after retiring lane 2", status[STATUS_DMR_BIT]);
    expect_equal("skew kept until the next restart", 64'(status[STATUS_SKEW_LSB+:2]),
                 64'(skew_of(lane_offset, 3'b111)));
    repeat (4) @(negedge clk);
    expect_true("retired lane held in reset", lane_reset_o[2]);
    reg_write(REG_CTRL, 32'b001, 1'b1);
    reg_expect("CTRL after a write leaving one lane", REG_CTRL, 32'b011);
    wait_done(3'b011, 200);

    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    wait_sequences(1, 60_000);
    reg_read(REG_STATUS, status);
    expect_equal("vote mask after the restart", 64'(status[STATUS_ACTIVE_LSB+:3]), 64'(3'b011));
    expect_equal("skew of the two lanes after the restart", 64'(status[STATUS_SKEW_LSB+:2]),
                 64'(skew_of(lane_offset, 3'b011)));
    wait_held_drained(20_000);
    expect_single_release();
    expect_lanes_agree();
    expect_true("retired lane still in reset", lane_reset_o[2]);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
  endtask

  task automatic wait_held_drained(input int unsigned limit);
    logic [APB_DATA_W-1:0] value;
    int unsigned start;
    start = cycle;
    do begin
      repeat (32) @(negedge clk);
      reg_read(REG_SEQ_STATUS, value);
    end while (value[SEQ_STATUS_HELD_LSB+:5] != 0 && cycle < start + limit);
    expect_equal("SEQ_STATUS held writes after the drain", 64'(value[SEQ_STATUS_HELD_LSB+:5]), 0);
    repeat (200) @(negedge clk);
  endtask

  // TEST TABLE
  task automatic run_recovery_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "retire_lane": begin
        profile = PROFILE_DEVICE;
        test_retire_lane();
      end
      default: found = 1'b0;
    endcase
  endtask
