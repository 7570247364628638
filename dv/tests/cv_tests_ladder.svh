  // ESCALATION LADDER
  // The ladder model is told of every strike and fault a test provokes and of every restart it
  // sees, and its action is then checked at the ports and registers.
  localparam int unsigned LADDER_SEQUENCE_LIMIT = 80_000;
  localparam int unsigned LADDER_RETIRE_LIMIT = 400;
  localparam int unsigned LADDER_STALL_TIMEOUT = 2000;
  localparam int unsigned LADDER_SHORT_WINDOW = 30_000;
  localparam int unsigned LADDER_WAIT_LIMIT = 20_000;  // upset to the halt of its recovery
  // Address bit 12 moves a burst to another 4 KiB page, so the upset lane's burst stays legal
  localparam logic [AXI_DATA_W-1:0] LADDER_AW_FLIP = AXI_DATA_W'(48'h1000);

  typedef struct {
    logic [APB_DATA_W-1:0] resync;
    logic [APB_DATA_W-1:0] lane_reset;
    logic [APB_DATA_W-1:0] rollback;
    logic [APB_DATA_W-1:0] retired;
    logic [APB_DATA_W-1:0] timeout;
    logic [APB_DATA_W-1:0] strike[LANES];
  } ladder_counts_t;

  chandle ladder;
  logic ladder_watch = 1'b0;
  logic [LANES-1:0] ladder_reset_prev;
  int ladder_retired_lane;
  logic [HEARTBEAT_W-1:0] ladder_frozen[LANES];
  int unsigned ladder_reset_rise[LANES];
  int unsigned ladder_reset_length[LANES];

  // RETIREMENT AND LANE RESET WATCH
  // A lane reset that rises on one lane of the vote mask while it runs is a retirement. The lane
  // leaves the testbench's vote mask in the same cycle, and the lane-time checker follows it one
  // cycle later, before the rise reaches its common-time comparison for offsets up to 2.
  always @(negedge clk) begin
    if (ladder_watch && rst_ni) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_reset_o[lane] && !ladder_reset_prev[lane]) begin
          ladder_reset_rise[lane] = cycle;
          if (!lane_halt_o[lane] && vote_mask[lane] && (lane_reset_o & vote_mask) != vote_mask) begin
            vote_mask[lane] = 1'b0;
            checked_lanes[lane] = 1'b0;
            ladder_retired_lane = lane;
          end
        end
        if (!lane_reset_o[lane] && ladder_reset_prev[lane])
          ladder_reset_length[lane] = cycle - ladder_reset_rise[lane];
      end
    end
    ladder_reset_prev = lane_reset_o;
  end

  // COMMON STEPS
  // Waits for halt in a lane of the vote mask, or with reset set for lane 1's reset
  task automatic wait_until_halt(input logic reset);
    int unsigned start;
    start = cycle;
    while (cycle < start + LADDER_WAIT_LIMIT &&
           (reset ? !lane_reset_o[1] : (lane_halt_o & vote_mask) == '0))
      @(negedge clk);
    expect_true(reset ? "lane 1 reset after its upset" : "halt after the upset",
                cycle < start + LADDER_WAIT_LIMIT);
  endtask

  function automatic int unsigned lane_retired_count(input int lane);
    case (lane)
      0: return g_lane[0].u_core.retired;
      1: return g_lane[1].u_core.retired;
      default: return g_lane[2].u_core.retired;
    endcase
  endfunction

  // The heartbeat a lane shows is held at its present value
  task automatic freeze_heartbeat(input int lane);
    case (lane)
      0: begin
        ladder_frozen[0] = g_lane[0].u_core.heartbeat_o;
        force g_lane[0].u_core.heartbeat_o = ladder_frozen[0];
      end
      1: begin
        ladder_frozen[1] = g_lane[1].u_core.heartbeat_o;
        force g_lane[1].u_core.heartbeat_o = ladder_frozen[1];
      end
      default: begin
        ladder_frozen[2] = g_lane[2].u_core.heartbeat_o;
        force g_lane[2].u_core.heartbeat_o = ladder_frozen[2];
      end
    endcase
  endtask

  task automatic thaw_heartbeats();
    release g_lane[0].u_core.heartbeat_o;
    release g_lane[1].u_core.heartbeat_o;
    release g_lane[2].u_core.heartbeat_o;
  endtask

  function automatic logic [APB_ADDR_W-1:0] strike_counter(input int lane);
    return REG_CNT_STRIKE_LANE0 + APB_ADDR_W'(lane * 4);
  endfunction

  task automatic read_counts(output ladder_counts_t counts);
    reg_read(REG_CNT_RESYNC, counts.resync);
    reg_read(REG_CNT_LANE_RESET, counts.lane_reset);
    reg_read(REG_CNT_ROLLBACK, counts.rollback);
    reg_read(REG_CNT_RETIRED, counts.retired);
    reg_read(REG_CNT_WDT_TIMEOUT, counts.timeout);
    for (int lane = 0; lane < LANES; lane++) reg_read(strike_counter(lane), counts.strike[lane]);
  endtask

  task automatic expect_wdt_status(input string what);
    logic [APB_DATA_W-1:0] value;
    int unsigned expected;
    reg_read(REG_WDT_STATUS, value);
    expected = cv_ref_pkg::cv_ref_dpi_ladder_status(ladder, longint'(cycle));
    expect_equal(what, 64'(value[10:0]), 64'(expected));
  endtask

  // A strike the test has provoked, with its expected action
  function automatic int ladder_strike(input int lane, input strike_cause_e cause);
    int outcome;
    int unsigned rung;
    int action;
    action = cv_ref_pkg::cv_ref_dpi_ladder_strike(ladder, lane, 32'(cause), longint'(cycle),
                                                  outcome, rung);
    $display("INFO cycle=%0d ladder strike lane=%0d cause=%s outcome=%0d rung=%0d action=%0d",
             cycle, lane, cause.name(), outcome, rung, action);
    return action;
  endfunction

  // Epoch flags decide whether a fault that names no lane may roll back
  task automatic ladder_fault(output int action);
    logic [APB_DATA_W-1:0] value;
    reg_read(REG_SEQ_STATUS, value);
    action = cv_ref_pkg::cv_ref_dpi_ladder_fault(
        ladder, longint'(cycle),
        int'(!value[SEQ_STATUS_UNRECOVERABLE_BIT] && !value[SEQ_STATUS_OUTPUT_COMMITTED_BIT]));
    $display("INFO cycle=%0d ladder fault action=%0d", cycle, action);
  endtask

  // An AW beat of one lane is flipped, so the lane is outvoted once
  task automatic odd_vote(input int lane, output int action);
    int unsigned start;
    case (lane)
      0: start = g_lane[0].u_core.lane_cycle + 50;
      1: start = g_lane[1].u_core.lane_cycle + 50;
      default: start = g_lane[2].u_core.lane_cycle + 50;
    endcase
    upset_beat(lane, UPSET_FLIP, CHAN_AW, start, LADDER_AW_FLIP);
    action = ladder_strike(lane, STRIKE_ODD_VOTE);
  endtask

  // A lane reset asked for while the lanes run takes the lane out of the vote mask when halt
  // rises, before its lane reset, so the lane-time checker and the model leave it out from there.
  task automatic lane_leaves_at_halt(input int lane);
    int unsigned start;
    start = cycle;
    while ((lane_halt_o & vote_mask) == '0 && cycle < start + LADDER_SEQUENCE_LIMIT) @(negedge clk);
    lanetime_leaving[lane] = 1'b1;
    cv_ref_pkg::cv_ref_dpi_recovery_reset(u_scoreboard.model, lane, longint'(cycle));
  endtask

  // Checks the action of the model at the ports and in the registers. For a sequence it waits
  // for the restart and tells the model of it.
  task automatic ladder_follow(input int lane, input int action, input logic [2:0] mask,
                               input ladder_counts_t prior);
    ladder_counts_t after;
    logic [APB_DATA_W-1:0] status;
    logic [2:0] remaining;
    remaining = mask & ~LANES'(1 << lane);
    case (action)
      cv_ref_pkg::LADDER_RESYNC, cv_ref_pkg::LADDER_LANE_RESET: begin
        if (action == cv_ref_pkg::LADDER_LANE_RESET && !seq_open) lane_leaves_at_halt(lane);
        wait_sequences(1, LADDER_SEQUENCE_LIMIT);
        lanetime_leaving = '0;
        cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
        expect_true("the ladder's sequence is a checkpoint", !seq_last_rollback);
        expect_equal("lanes reset within the sequence", 64'(seq_last_reset),
                     action == cv_ref_pkg::LADDER_LANE_RESET ? 64'(1 << lane) : 0);
        read_counts(after);
        expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync + 1));
        expect_equal("CNT_LANE_RESET", 64'(after.lane_reset),
                     64'(prior.lane_reset + (action == cv_ref_pkg::LADDER_LANE_RESET ? 1 : 0)));
        expect_equal("CNT_ROLLBACK", 64'(after.rollback), 64'(prior.rollback));
        expect_equal("CNT_RETIRED", 64'(after.retired), 64'(prior.retired));
        expect_wdt_status("WDT_STATUS after the restart");
        expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
        reg_read(REG_STATUS, status);
        expect_equal("STATUS vote mask after the restart", 64'(status[STATUS_ACTIVE_LSB+:3]),
                     64'(mask));
      end
      cv_ref_pkg::LADDER_RETIRE: begin
        int unsigned start;
        start = cycle;
        while (ladder_retired_lane != lane && cycle < start + LADDER_RETIRE_LIMIT) @(negedge clk);
        expect_equal("lane retired at the ports", 64'(ladder_retired_lane), 64'(lane));
        repeat (16) @(negedge clk);
        reg_read(REG_STATUS, status);
        expect_equal("STATUS vote mask at once", 64'(status[STATUS_ACTIVE_LSB+:3]),
                     64'(remaining));
        expect_true("STATUS DMR", status[STATUS_DMR_BIT]);
        expect_true("STATUS full-reset request", status[STATUS_FULL_RESET_BIT]);
        expect_true("STATUS running in DMR", status[STATUS_RUNNING_BIT]);
        expect_equal("STATUS skew kept until the next restart", 64'(status[STATUS_SKEW_LSB+:2]),
                     64'(skew_of(lane_offset, mask)));
        expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_FAULT));
        expect_true("irq_error_o with the full-reset request", irq_error_o);
        expect_true("retired lane held in reset", lane_reset_o[lane]);
        expect_wdt_status("WDT_STATUS after the retirement");
        read_counts(after);
        expect_equal("CNT_RETIRED", 64'(after.retired), 64'(prior.retired + 1));
        expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync));
        expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset));
        repeat (200) @(negedge clk);
        expect_equal("remaining lanes not halted", 64'(lane_halt_o & remaining), 0);
      end
      cv_ref_pkg::LADDER_ROLLBACK: begin
        wait_sequences(1, LADDER_SEQUENCE_LIMIT);
        cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
        expect_true("the sequence is a rollback", seq_last_rollback);
        read_counts(after);
        expect_equal("CNT_ROLLBACK", 64'(after.rollback), 64'(prior.rollback + 1));
        expect_equal("CNT_RESYNC", 64'(after.resync), 64'(prior.resync));
        expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
        expect_wdt_status("WDT_STATUS after the rollback");
      end
      cv_ref_pkg::LADDER_FULL_RESET: begin
        int unsigned start;
        start = cycle;
        while ((lane_halt_o & mask) == '0 && cycle < start + LADDER_SEQUENCE_LIMIT) @(negedge clk);
        wait_phase(PHASE_STOPPED, LADDER_SEQUENCE_LIMIT);
        expect_full_reset_stop(mask);
        expect_true("irq_error_o with the full-reset request", irq_error_o);
        read_counts(after);
        expect_equal("CNT_ROLLBACK", 64'(after.rollback), 64'(prior.rollback));
      end
      default: expect_true($sformatf("ladder action %0d provoked by the test", action), 1'b0);
    endcase
  endtask

  // One episode on a lane by an odd vote, followed through
  task automatic odd_episode(input int lane, input logic [2:0] mask, output int action);
    ladder_counts_t prior;
    ladder_counts_t after;
    read_counts(prior);
    odd_vote(lane, action);
    ladder_follow(lane, action, mask, prior);
    reg_read(strike_counter(lane), after.strike[lane]);
    expect_equal($sformatf("CNT_STRIKE_LANE%0d after one odd vote", lane),
                 64'(after.strike[lane]), 64'(prior.strike[lane] + 1));
  endtask

  // CLIMB
  // Three odd votes on one lane, each after the restart of the last recovery, climb every rung.
  // LANE_RESET_LEN is set to a value of its own so the rung-2 reset shows it.
  task automatic test_ladder_climb(input int lane);
    int action;
    start_system(3'b111);
    ladder_start_after_boot();
    checked_lanes[lane] = 1'b0;
    reg_write(REG_LANE_RESET_LEN, 32'd2);
    reg_expect("LANE_RESET_LEN below 4 reads 4", REG_LANE_RESET_LEN, 32'd4);
    reg_write(REG_LANE_RESET_LEN, 32'd24);
    reg_expect("LANE_RESET_LEN", REG_LANE_RESET_LEN, 32'd24);
    repeat (300) @(negedge clk);

    odd_episode(lane, 3'b111, action);
    expect_equal("first episode resyncs", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
    repeat (300) @(negedge clk);
    odd_episode(lane, 3'b111, action);
    expect_equal("second episode resets the lane", 64'(action),
                 64'(cv_ref_pkg::LADDER_LANE_RESET));
    expect_equal("lane reset length", 64'(ladder_reset_length[lane]), 24);
    repeat (300) @(negedge clk);
    odd_episode(lane, 3'b111, action);
    expect_equal("third episode retires the lane", 64'(action), 64'(cv_ref_pkg::LADDER_RETIRE));
    finish_after_retirement(3'b111 & ~LANES'(1 << lane));
  endtask

  // The two remaining lanes finish their program, and a checkpoint commits and drains the writes
  // held since the retirement, so every device write the lanes were told of can be counted.
  task automatic finish_after_retirement(input logic [2:0] remaining);
    logic [APB_DATA_W-1:0] status;
    wait_done(remaining, 200);
    request_sequence(SEQ_CMD_CHECKPOINT_BIT);
    cv_ref_pkg::cv_ref_dpi_ladder_checkpoint(ladder, longint'(cycle));
    wait_sequences(1, LADDER_SEQUENCE_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    reg_read(REG_STATUS, status);
    expect_equal("vote mask after the restart", 64'(status[STATUS_ACTIVE_LSB+:3]), 64'(remaining));
    expect_equal("skew of the two lanes after the restart", 64'(status[STATUS_SKEW_LSB+:2]),
                 64'(skew_of(lane_offset, remaining)));
    wait_held_drained(20_000);
    expect_single_release();
    expect_lanes_agree();
    expect_equal("device writes out of program order", 64'(order_errors), 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_FAULT));
  endtask

  // The count falls back once the window after a restart has run out.
  task automatic test_ladder_window();
    int action;
    int unsigned restart;
    start_system(3'b111);
    ladder_start_after_boot();
    checked_lanes[1] = 1'b0;
    reg_write(REG_RECOVERY_WINDOW, 32'(LADDER_SHORT_WINDOW));
    reg_expect("RECOVERY_WINDOW", REG_RECOVERY_WINDOW, 32'(LADDER_SHORT_WINDOW));
    cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder, LADDER_SHORT_WINDOW);
    repeat (300) @(negedge clk);

    odd_episode(1, 3'b111, action);
    expect_equal("first episode resyncs", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
    restart = seq_last_restart;
    while (cycle < restart + LADDER_SHORT_WINDOW - 2000) @(negedge clk);
    expect_wdt_status("WDT_STATUS inside the window");
    while (cycle < restart + LADDER_SHORT_WINDOW + 2000) @(negedge clk);
    expect_wdt_status("WDT_STATUS after the window");
    odd_episode(1, 3'b111, action);
    expect_equal("an episode after the window resyncs again", 64'(action),
                 64'(cv_ref_pkg::LADDER_RESYNC));
    repeat (300) @(negedge clk);
    odd_episode(1, 3'b111, action);
    expect_equal("an episode inside the new window resets the lane", 64'(action),
                 64'(cv_ref_pkg::LADDER_LANE_RESET));
    expect_equal("lane reset length", 64'(ladder_reset_length[1]), 64'(LANE_RESET_LEN_RESET));
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // EPISODES
  // A PC upset in lane 1. The lane model's heartbeat counts retired operations, which a PC flip
  // alone leaves unchanged, so the retired count is flipped too. Lane 1's heartbeat then differs
  // in every running cycle until the halt. The model gets one strike for every STRIKE event
  // counted, so every strike but the first is logged only.
  task automatic test_ladder_pc_upset();
    ladder_counts_t prior;
    ladder_counts_t after;
    int action;
    int first;
    logic missed;
    start_system(3'b111);
    ladder_start_after_boot();
    checked_lanes[1] = 1'b0;
    lane_unchecked[1] = 1'b1;
    u_scoreboard.lane_upset(1);
    repeat (400) @(negedge clk);
    read_counts(prior);
    @(negedge clk);
    g_lane[1].u_core.pc = g_lane[1].u_core.pc ^ 64'h8;
    g_lane[1].u_core.retired = g_lane[1].u_core.retired ^ 32'h10;
    wait_until_halt(1'b0);
    wait_halted_or_missed(1, missed);
    reg_read(strike_counter(1), after.strike[1]);
    expect_true("lane 1 struck in more than one cycle", after.strike[1] > prior.strike[1] + 1);
    first = -1;
    for (int unsigned count = 0; count < after.strike[1] - prior.strike[1]; count++) begin
      action = ladder_strike(1, STRIKE_HEARTBEAT);
      if (first < 0) first = action;
      else expect_equal("strike after the first in one episode", 64'(action),
                        64'(cv_ref_pkg::LADDER_NONE));
    end
    expect_wdt_status("WDT_STATUS with the episode open");
    expect_equal("one episode resyncs once", 64'(first), 64'(cv_ref_pkg::LADDER_RESYNC));

    // Lane 1 may wait for a response to a request the vote dropped, so that it never halts
    if (missed) first = ladder_strike(1, STRIKE_STEP);
    ladder_follow(1, first, 3'b111, prior);
    reg_expect("WDT_STATUS rung 1 of lane 1", REG_WDT_STATUS, 32'h4);
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // A lane that has not reported halted HALT_STEP_LIMIT cycles after the halt reached it has
  // missed the halt step. The task returns once the lane is halted, reset or past the limit.
  localparam int unsigned HALT_STEP_LIMIT = 4096;

  task automatic wait_halted_or_missed(input int lane, output logic missed);
    int unsigned halt_at;
    halt_at = cycle;
    while (!lane_halted_i[lane] && !lane_reset_o[lane] && cycle <= halt_at + HALT_STEP_LIMIT + 64)
      @(negedge clk);
    missed = !lane_halted_i[lane];
    if (missed)
      expect_true($sformatf("lane %0d reset no earlier than the halt step limit", lane),
                  cycle + 16 >= halt_at + HALT_STEP_LIMIT);
  endtask

  // A frozen heartbeat in lane 2 differs from the other two at once and resyncs the lane.
  task automatic test_ladder_heartbeat_freeze();
    ladder_counts_t prior;
    ladder_counts_t after;
    int action;
    start_system(3'b111);
    ladder_start_after_boot();
    repeat (400) @(negedge clk);
    read_counts(prior);
    @(negedge clk);
    freeze_heartbeat(2);
    wait_until_halt(1'b0);
    thaw_heartbeats();
    action = ladder_strike(2, STRIKE_HEARTBEAT);
    ladder_follow(2, action, 3'b111, prior);
    expect_equal("frozen heartbeat resyncs the lane", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
    read_counts(after);
    expect_true("CNT_STRIKE_LANE2 counts the frozen heartbeat", after.strike[2] > prior.strike[2]);
    expect_equal("CNT_STRIKE_LANE0", 64'(after.strike[0]), 64'(prior.strike[0]));
    expect_equal("CNT_STRIKE_LANE1", 64'(after.strike[1]), 64'(prior.strike[1]));
    expect_equal("CNT_WDT_TIMEOUT", 64'(after.timeout), 64'(prior.timeout));
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // Every heartbeat stops at one lane-relative cycle, so every lane times out in one cycle. That
  // names no lane and rolls back. With twice set the stall comes again inside the window of the
  // rollback, and the lanes stop with the full-reset request.
  task automatic freeze_all_heartbeats();
    int unsigned at;
    at = cycle + 8;
    fork
      begin
        while (cycle < at + 32'(offset_of[0])) @(negedge clk);
        freeze_heartbeat(0);
      end
      begin
        while (cycle < at + 32'(offset_of[1])) @(negedge clk);
        freeze_heartbeat(1);
      end
      begin
        while (cycle < at + 32'(offset_of[2])) @(negedge clk);
        freeze_heartbeat(2);
      end
    join
    wait_until_halt(1'b0);
    thaw_heartbeats();
  endtask

  task automatic test_ladder_all_stalled(input logic twice);
    ladder_counts_t prior;
    ladder_counts_t after;
    int action;
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_WDT_TIMEOUT, 32'(LADDER_STALL_TIMEOUT));
    reg_expect("WDT_TIMEOUT", REG_WDT_TIMEOUT, 32'(LADDER_STALL_TIMEOUT));
    repeat (400) @(negedge clk);
    read_counts(prior);
    ladder_fault(action);
    freeze_all_heartbeats();
    ladder_follow(0, action, 3'b111, prior);
    expect_equal("every lane stalled rolls back", 64'(action), 64'(cv_ref_pkg::LADDER_ROLLBACK));
    read_counts(after);
    expect_equal("CNT_WDT_TIMEOUT", 64'(after.timeout), 64'(prior.timeout + 1));
    for (int lane = 0; lane < LANES; lane++)
      expect_equal($sformatf("CNT_STRIKE_LANE%0d after a stall of every lane", lane),
                   64'(after.strike[lane]), 64'(prior.strike[lane]));
    if (!twice) begin
      // A finished program stops every heartbeat too, so the timeout is turned off before it ends
      reg_write(REG_WDT_TIMEOUT, 32'd0);
      wait_done(3'b111, 200);
      expect_lanes_agree();
      expect_lockstep(3'b111);
      reg_expect("CNT_ROLLBACK after the program", REG_CNT_ROLLBACK, after.rollback);
      return;
    end
    repeat (400) @(negedge clk);
    prior = after;
    ladder_fault(action);
    freeze_all_heartbeats();
    ladder_follow(0, action, 3'b111, prior);
    expect_equal("a second stall inside the window stops the lanes", 64'(action),
                 64'(cv_ref_pkg::LADDER_FULL_RESET));
    read_counts(after);
    expect_equal("CNT_WDT_TIMEOUT", 64'(after.timeout), 64'(prior.timeout + 1));
  endtask

  // DMR AFTER A RETIREMENT
  // Lane 2 climbs to its retirement, and lane 0 is then outvoted in DMR: a DMR mismatch.
  task automatic climb_to_retirement(input int lane);
    int action;
    checked_lanes[lane] = 1'b0;
    for (int episode = 0; episode < 3; episode++) begin
      repeat (300) @(negedge clk);
      odd_episode(lane, 3'b111, action);
    end
    expect_equal("third episode retires the lane", 64'(action), 64'(cv_ref_pkg::LADDER_RETIRE));
  endtask

  task automatic test_ladder_dmr_mismatch();
    ladder_counts_t prior;
    logic [APB_DATA_W-1:0] mismatches;
    int action;
    start_system(3'b111);
    ladder_start_after_boot();
    climb_to_retirement(2);
    repeat (300) @(negedge clk);
    read_counts(prior);
    reg_read(REG_CNT_NO_MAJORITY, mismatches);
    checked_lanes = 3'b000;
    upset_beat(0, UPSET_FLIP, CHAN_AW, g_lane[0].u_core.lane_cycle + 50, LADDER_AW_FLIP);
    ladder_fault(action);
    ladder_follow(0, action, 3'b011, prior);
    expect_equal("DMR mismatch after a retirement stops the lanes", 64'(action),
                 64'(cv_ref_pkg::LADDER_FULL_RESET));
    reg_expect("CNT_NO_MAJORITY counts the DMR mismatch", REG_CNT_NO_MAJORITY, mismatches + 1);
  endtask

  // RETIREMENT IN MID-TRAFFIC
  // Offsets 0, 1 and 2, and lane 2 retired by its third episode while device traffic runs. The
  // vote mask changes at once and the skew at the next restart, and every device write the lanes
  // were told of reaches the device exactly once.
  task automatic test_ladder_retire_offsets();
    start_system(3'b111);
    ladder_start_after_boot();
    climb_to_retirement(2);
    finish_after_retirement(3'b011);
    expect_true("retired lane still in reset", lane_reset_o[2]);
  endtask

  // MISSED STEP
  // Lane 1 is outvoted and then does not report halted, so it misses the halt step of its own
  // resync. It is reset within the same sequence and the episode stays at rung 1.
  task automatic test_ladder_missed_step();
    ladder_counts_t prior;
    int action;
    int step_action;
    start_system(3'b111);
    ladder_start_after_boot();
    checked_lanes[1] = 1'b0;
    repeat (300) @(negedge clk);
    read_counts(prior);
    force g_lane[1].u_core.halted_o = 1'b0;
    odd_vote(1, action);
    wait_until_halt(1'b1);
    release g_lane[1].u_core.halted_o;
    step_action = ladder_strike(1, STRIKE_STEP);
    expect_equal("missed step of its own resync resets the lane", 64'(step_action),
                 64'(cv_ref_pkg::LADDER_LANE_RESET));
    expect_equal("first strike resyncs", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
    ladder_follow(1, step_action, 3'b111, prior);
    reg_expect("WDT_STATUS keeps rung 1 of lane 1", REG_WDT_STATUS, 32'h4);
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // RESETS IN MID-ESCALATION
  // Lane 0 is at rung 1 and its second episode is under way when the reset comes. A read of
  // WDT_STATUS is presented in the first cycle after the reset and completes in the next. After
  // the reset the next episode starts again at rung 1.
  task automatic test_ladder_reset(input logic power_on);
    ladder_counts_t zero;
    int action;
    start_system(3'b111);
    if (!power_on) measure_supervisor_settle();
    ladder_start_after_boot();
    checked_lanes[0] = 1'b0;
    repeat (300) @(negedge clk);
    odd_episode(0, 3'b111, action);
    repeat (300) @(negedge clk);
    odd_vote(0, action);
    expect_equal("second episode resets the lane", 64'(action), 64'(cv_ref_pkg::LADDER_LANE_RESET));
    lane_leaves_at_halt(0);
    wait_until_halt(1'b0);
    expect_wdt_status("WDT_STATUS with the second episode open");

    lanetime_enable = 1'b0;
    ladder_watch = 1'b0;
    access_after_reset(power_on, power_on ? 6 : 12, REG_WDT_STATUS, apb_data, apb_error);
    expect_equal("WDT_STATUS read in the first cycle after the reset", 64'(apb_data[10:0]), 0);
    expect_equal("no PSLVERR on the first access", 64'(apb_error), 0);
    if (!power_on) repeat (40) @(negedge clk);
    cv_ref_pkg::cv_ref_dpi_ladder_reset(ladder, 32'b111);
    lanetime_leaving = '0;
    vote_mask = 3'b111;
    lanetime_mask = 3'b111;
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
    ladder_watch = 1'b1;
    read_counts(zero);
    expect_equal("CNT_RESYNC after the reset", 64'(zero.resync), 0);
    expect_equal("CNT_LANE_RESET after the reset", 64'(zero.lane_reset), 0);
    expect_equal("CNT_STRIKE_LANE0 after the reset", 64'(zero.strike[0]), 0);
    expect_wdt_status("WDT_STATUS after the reset");
    repeat (300) @(negedge clk);
    odd_episode(0, 3'b111, action);
    expect_equal("first episode after the reset resyncs", 64'(action),
                 64'(cv_ref_pkg::LADDER_RESYNC));
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  task automatic ladder_start_after_boot();
    ladder = cv_ref_pkg::cv_ref_dpi_ladder_new(RECOVERY_WINDOW_RESET);
    ladder_retired_lane = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      ladder_reset_rise[lane] = 0;
      ladder_reset_length[lane] = 0;
    end
    ladder_watch = 1'b1;
    watchdog_follow = 1'b0;
    reg_expect("WDT_TIMEOUT reset value", REG_WDT_TIMEOUT, WDT_TIMEOUT_RESET);
    reg_expect("RECOVERY_WINDOW reset value", REG_RECOVERY_WINDOW, RECOVERY_WINDOW_RESET);
    reg_expect("LANE_RESET_LEN reset value", REG_LANE_RESET_LEN, 32'(LANE_RESET_LEN_RESET));
    expect_wdt_status("WDT_STATUS after the boot");
  endtask

  // HOLD ACROSS A RESTART
  // Lane 1's heartbeat is held through its own resync, so it still differs in the restart cycle
  // and strikes 2 cycles later. RECOVERY_WINDOW 1 covers only the cycle after the restart, so
  // that strike opens an episode at rung 1 and resyncs the lane again without a lane reset.
  localparam int unsigned LADDER_THAW_AFTER = 40;

  task automatic test_ladder_hold_restart();
    ladder_counts_t prior;
    ladder_counts_t after;
    int action;
    int outcome;
    int unsigned rung;
    int unsigned restart;
    start_system(3'b111);
    ladder_start_after_boot();
    reg_write(REG_RECOVERY_WINDOW, 32'd1);
    cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder, 1);
    repeat (400) @(negedge clk);
    read_counts(prior);
    @(negedge clk);
    freeze_heartbeat(1);
    wait_until_halt(1'b0);
    action = ladder_strike(1, STRIKE_HEARTBEAT);
    expect_equal("held heartbeat resyncs the lane", 64'(action), 64'(cv_ref_pkg::LADDER_RESYNC));
    wait_sequences(1, LADDER_SEQUENCE_LIMIT);
    restart = seq_last_restart;
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(restart));
    expect_true("the first resync is a checkpoint", !seq_last_rollback);
    expect_equal("no lane reset in the first resync", 64'(seq_last_reset), 0);

    // The strike from the restart cycle takes effect 2 cycles later
    while (cycle < restart + LADDER_THAW_AFTER) @(negedge clk);
    thaw_heartbeats();
    action = cv_ref_pkg::cv_ref_dpi_ladder_strike(ladder, 1, 32'(STRIKE_HEARTBEAT),
                                                  longint'(restart) + 2, outcome, rung);
    $display("INFO cycle=%0d ladder strike lane=1 at restart+2 outcome=%0d rung=%0d action=%0d",
             cycle, outcome, rung, action);
    expect_equal("strike after the window opens an episode", 64'(outcome),
                 64'(cv_ref_pkg::LADDER_OPENED));
    expect_equal("strike after the window is at rung 1", 64'(rung), 1);
    wait_sequences(1, LADDER_SEQUENCE_LIMIT);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder, longint'(seq_last_restart));
    expect_true("the second resync is a checkpoint", !seq_last_rollback);
    expect_equal("no lane reset in the second resync", 64'(seq_last_reset), 0);
    read_counts(after);
    expect_equal("CNT_RESYNC after two resyncs", 64'(after.resync), 64'(prior.resync + 2));
    expect_equal("CNT_LANE_RESET", 64'(after.lane_reset), 64'(prior.lane_reset));
    expect_equal("CNT_RETIRED", 64'(after.retired), 64'(prior.retired));
    expect_wdt_status("WDT_STATUS after the second resync");
    finish_traffic(3'b111);
    expect_lockstep(3'b111);
  endtask

  // TEST TABLE
  task automatic run_ladder_test(input string name, output logic found);
    found = 1'b1;
    case (name)
      "ladder_climb_l0", "ladder_climb_l1", "ladder_climb_l2": begin
        cycle_limit = 1_000_000;
        test_ladder_climb(name == "ladder_climb_l0" ? 0 : (name == "ladder_climb_l1" ? 1 : 2));
      end
      "ladder_window": begin
        insn_limit = 8000;
        cycle_limit = 1_000_000;
        test_ladder_window();
      end
      "ladder_pc_upset": test_ladder_pc_upset();
      "ladder_heartbeat_freeze": test_ladder_heartbeat_freeze();
      "ladder_all_stalled", "ladder_stall_twice": begin
        profile = PROFILE_ALU;
        insn_limit = 5000;
        test_ladder_all_stalled(name == "ladder_stall_twice");
      end
      "ladder_dmr_mismatch": begin
        cycle_limit = 1_000_000;
        test_ladder_dmr_mismatch();
      end
      "ladder_retire_offsets": begin
        profile = PROFILE_DEVICE;
        cycle_limit = 1_000_000;
        test_ladder_retire_offsets();
      end
      "ladder_missed_step": test_ladder_missed_step();
      "ladder_hold_restart": test_ladder_hold_restart();
      "ladder_reset_por", "ladder_reset_sup": begin
        cycle_limit = 1_000_000;
        test_ladder_reset(name == "ladder_reset_por");
      end
      default: found = 1'b0;
    endcase
  endtask
