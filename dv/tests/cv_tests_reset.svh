  // RESETS IN MID-TRAFFIC
  // Power-on reset in mid-traffic, then an APB access right after it and a full second run.
  task automatic test_por_mid_traffic();
    start_system(3'b111);
    repeat (1500) @(negedge clk);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (6) @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) irq_due[lane].delete();
    rst_ni = 1'b1;
    g_lane[0].u_core.forget_sram();
    g_lane[1].u_core.forget_sram();
    g_lane[2].u_core.forget_sram();
    u_apb.read(REG_RESET_CAUSE, apb_data, apb_error);
    expect_equal("RESET_CAUSE after power-on reset", 64'(apb_data), 64'(1 << CAUSE_POWER_ON_BIT));
    expect_equal("no PSLVERR on first access", 64'(apb_error), 0);
    expect_true("APB served within the reset synchronizer delay", u_apb.timeouts == 0);
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask


  // Twelve device reads with no fence, more than the AR queue and the port hold together
  task automatic load_queue_full_script();
    script_op(0, OP_DELAY, 0, 0, 0, 0, 16'd600);
    for (int unsigned op = 0; op < 12; op++)
      script_op(1 + op, OP_DEV_LOAD, 4'(op), DEV_BASE + 48'h600 + 48'(op * 8), 0, 3'd3, 0);
    script_op(13, OP_FENCE, 0, 0, 0, 0, 0);
  endtask

  function automatic logic device_queue_full();
    return u_dut.route.ar_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) ||
        u_dut.route.aw_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH) ||
        u_dut.route.w_queued == DEVICE_COUNT_W'(DEVICE_QUEUE_DEPTH);
  endfunction

  task automatic test_supervisor_mid_traffic(input int unsigned variant);
    logic [APB_DATA_W-1:0] value;
    start_system(3'b111);
    case (variant)
      0: repeat (1500) @(negedge clk);
      1: begin
        // Mid-burst: an egress write has its AW accepted and two W beats out
        int unsigned w_seen;
        wait (m_awvalid_o && m_awready_i && m_awlen_o >= 3);
        w_seen = egress_w_count;
        wait (egress_w_count >= w_seen + 2);
      end
      2: begin
        // Mid-read with a slow device: reads are open at the egress port
        wait (egress_ar_count >= 20);
      end
      3: begin
        // AWVALID presented with AWREADY low
        fabric_freeze = 3'b001;
        wait (m_awvalid_o);
        repeat (3) @(negedge clk);
      end
      default: begin
        // AR frozen until the device AR queue holds 8 voted beats
        int unsigned start;
        fabric_freeze = 3'b100;
        start = cycle;
        while (cycle < start + 20_000 && !device_queue_full()) @(negedge clk);
        expect_true("a device queue full before the reset", device_queue_full());
      end
    endcase
    lanetime_enable = 1'b0;
    supervisor_reset(12);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    fabric_freeze = '0;
    reg_read(REG_RESET_CAUSE, value);
    expect_true("RESET_CAUSE supervisor bit", value[CAUSE_SUPERVISOR_BIT]);
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d stray responses after supervisor reset", lane),
                   64'(lane_strays(lane)), 0);

    // The model bounds both reads by the responses it saw dropped
    reg_read(REG_CNT_RSP_DROPPED, value);
    reg_read(REG_IRQ_STATUS, value);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask


  // The supervisor request rises in the first cycle after rst_ni ends.
  task automatic test_sup_after_por();
    power_on_reset_with_request(10, 12);
    configure_after_reset();
    wait_running(3'b111);
    reg_expect("RESET_CAUSE power-on and supervisor", REG_RESET_CAUSE,
               32'((1 << CAUSE_POWER_ON_BIT) | (1 << CAUSE_SUPERVISOR_BIT)));
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask

  task automatic power_on_reset_with_request(input int unsigned cycles, input int unsigned held);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
    sup_reset_req_i = 1'b1;
    repeat (held) @(negedge clk);
    sup_reset_req_i = 1'b0;
  endtask

  // Cycles from the request falling to the first cycle after the supervisor reset, taken from
  // lane 0's reset, which falls 16 cycles after the reset ends.
  task automatic supervisor_reset_timed(output int unsigned settle);
    int unsigned fall;
    supervisor_reset(12);
    fall = cycle;
    wait (lane_reset_o[0]);
    wait (!lane_reset_o[0]);
    @(negedge clk);
    settle = cycle - 1 - LANE_RESET_CYCLES - fall;
  endtask

  // A B with nothing open arrives in the first cycle after a supervisor reset ends.
  task automatic test_sup_stray();
    logic [APB_DATA_W-1:0] value;
    int unsigned settle;
    int unsigned fall;
    int unsigned strays;
    start_system(3'b111);
    repeat (800) @(negedge clk);
    lanetime_enable = 1'b0;
    supervisor_reset_timed(settle);
    $display("INFO supervisor reset ends %0d cycles after the request falls", settle);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    repeat (800) @(negedge clk);

    // Real B responses are held back so the stray goes out in the chosen cycle.
    lanetime_enable = 1'b0;
    fabric_b_hold = 1'b1;
    strays = u_fabric.strays_sent;
    supervisor_reset(12);
    fall = cycle;
    while (cycle < fall + settle - 1) @(negedge clk);
    fabric_stray_b = 1'b1;
    @(negedge clk);
    fabric_stray_b = 1'b0;
    expect_true("stray B shown in the first cycle after the reset", m_bvalid_i && stray_b_shown);
    expect_true("stray B accepted in the first cycle after the reset", m_bready_o);
    @(negedge clk);
    fabric_b_hold = 1'b0;
    expect_equal("strays sent", 64'(u_fabric.strays_sent - strays), 1);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    finish_traffic(3'b111);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("lane %0d stray responses", lane), 64'(lane_strays(lane)), 0);
    reg_read(REG_CNT_RSP_DROPPED, value);
    expect_true("CNT_RSP_DROPPED counts the stray", value != 0);
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS RSP_DROPPED or STRAY_RSP", value[IRQ_RSP_DROPPED]);
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // REGISTER WRITES OUTSIDE THE COMMON PATH
  // Byte strobes, the SCRUB_INTERVAL floor, a SRAM_BASE write, supervisor pulses of 3 and 4
  // cycles and a LANE_OFFSET write while the lanes run. Expected values are the register table's.
  task automatic test_register_corners();
    localparam logic [5:0] NEW_OFFSETS = 6'h0b;  // lanes 0, 1 and 2 at 3, 2 and 0, so S = 3
    logic [APB_DATA_W-1:0] value;
    logic                  reset_seen;
    start_system(3'b111);

    // Byte strobes
    reg_write(REG_SCRUB_INTERVAL, 32'h1234);
    reg_expect("SCRUB_INTERVAL full write", REG_SCRUB_INTERVAL, 32'h1234);
    u_apb.transfer(1'b1, REG_SCRUB_INTERVAL, 32'h5678, 4'b0010, value, apb_error);
    expect_equal("PSLVERR on strobed write", 64'(apb_error), 0);
    reg_expect("SCRUB_INTERVAL upper byte written", REG_SCRUB_INTERVAL, 32'h5634);
    u_apb.transfer(1'b1, REG_SCRUB_INTERVAL, 32'h9a08, 4'b0001, value, apb_error);
    expect_equal("PSLVERR on strobed write", 64'(apb_error), 0);
    reg_expect("SCRUB_INTERVAL lower byte written", REG_SCRUB_INTERVAL, 32'h5608);
    u_apb.transfer(1'b1, REG_SCRUB_INTERVAL, 32'h0000, 4'b0000, value, apb_error);
    reg_expect("SCRUB_INTERVAL kept by a write without strobes", REG_SCRUB_INTERVAL, 32'h5608);

    // SCRUB_INTERVAL floor
    reg_write(REG_SCRUB_INTERVAL, 32'd8);
    reg_expect("SCRUB_INTERVAL below 64 reads 64", REG_SCRUB_INTERVAL, 32'd64);
    reg_write(REG_SCRUB_INTERVAL, 32'd1024);

    // SRAM_BASE written with its own value, so the window does not move
    reg_expect("SRAM_BASE reset value", REG_SRAM_BASE, 32'h800);
    reg_write(REG_SRAM_BASE, 32'h800);
    reg_expect("SRAM_BASE after the write", REG_SRAM_BASE, 32'h800);

    // A 3-cycle supervisor request is filtered out
    @(negedge clk);
    sup_reset_req_i = 1'b1;
    repeat (3) @(negedge clk);
    sup_reset_req_i = 1'b0;
    reset_seen = 1'b0;
    repeat (60) begin
      @(negedge clk);
      reset_seen |= lane_reset_o != '0;
    end
    expect_true("no lane reset after a 3-cycle supervisor request", !reset_seen);
    reg_read(REG_RESET_CAUSE, value);
    expect_true("RESET_CAUSE supervisor bit clear after 3 cycles", !value[CAUSE_SUPERVISOR_BIT]);

    // A 4-cycle request is honored
    lanetime_enable = 1'b0;
    supervisor_reset(4);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_read(REG_RESET_CAUSE, value);
    expect_true("RESET_CAUSE supervisor bit set after 4 cycles", value[CAUSE_SUPERVISOR_BIT]);
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);

    // LANE_OFFSET written while the lanes run acts at the next restart only
    reg_write(REG_LANE_OFFSET, 32'(NEW_OFFSETS));
    lane_offset = NEW_OFFSETS;
    reg_read(REG_STATUS, value);
    expect_equal("STATUS skew kept until the restart", 64'(value[STATUS_SKEW_LSB+:2]), 2);
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    wait_sequences(1, 60_000);
    reg_read(REG_STATUS, value);
    expect_equal("STATUS skew after the restart", 64'(value[STATUS_SKEW_LSB+:2]), 3);
    finish_traffic(3'b111);
    expect_clean_counters();
  endtask

  // TEST TABLE
  task automatic run_reset_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "reset_por_mid": test_por_mid_traffic();
      "reset_sup_mid": test_supervisor_mid_traffic(0);
      "reset_sup_burst": begin
        profile = PROFILE_DEVICE;
        device_latency = 60;
        test_supervisor_mid_traffic(1);
      end
      "reset_sup_read": begin
        profile = PROFILE_DEVICE;
        device_latency = 200;
        test_supervisor_mid_traffic(2);
      end
      "reset_sup_awstall": begin
        profile = PROFILE_DEVICE;
        test_supervisor_mid_traffic(3);
      end
      "reset_sup_queue_full": begin
        profile = PROFILE_SCRIPT;
        load_queue_full_script();
        test_supervisor_mid_traffic(4);
      end
      "reset_sup_after_por": test_sup_after_por();
      "reset_sup_stray": begin
        profile = PROFILE_DEVICE;
        test_sup_stray();
      end
      "reg_write_corners": test_register_corners();
      default: found = 1'b0;
    endcase
  endtask
