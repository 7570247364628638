// SEFI watchdog: per-lane strikes, episodes and the escalation ladder.
module cv_watchdog
  import cv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_ni,
           cv_cfg_if.unit          cfg,
           cv_lanetime_if.unit     lanetime,
           cv_lane_mon_if.monitor  lane_mon         [LANES],
           cv_event_if.sink        voter_events,
           cv_event_if.sink        replicator_events,
           cv_recover_if.requester recover,
           cv_status_if.watchdog   status,
           cv_event_if.source      events,
    output logic                   tmr_corrected_o
);

  localparam int unsigned CAUSE_W = $bits(strike_cause_e);
  localparam logic [RUNG_W-1:0] RUNG_RESYNC = 2'd1;
  localparam logic [RUNG_W-1:0] RUNG_LANE_RESET = 2'd2;
  localparam logic [RUNG_W-1:0] RUNG_RETIRE = 2'd3;

  typedef struct packed {
    logic [LANES-1:0][HEARTBEAT_W-1:0] heartbeat;
    logic [LANES-1:0]                  changed;      // heartbeat differs from the cycle before
    logic [LANES-1:0]                  compare;      // running and in the vote mask
    logic [LANES-1:0]                  voting;
    logic [LANES-1:0]                  odd_vote;
    logic [LANES-1:0]                  rsp_low;
    logic [LANES-1:0]                  step_missed;
    logic [LANES-1:0]                  state_odd;
  } sample_t;

  typedef struct packed {
    logic [LANES-1:0]             episode;
    logic [LANES-1:0][RUNG_W-1:0] rung;         // rung of the lane's last episode
    logic [LANES-1:0]             retired;
    logic [LANES-1:0]             retire_post;  // LANE_RETIRED record due
    logic [LANES-1:0]             enabled;      // CTRL.LANE_ENABLE one cycle ago
    logic                         fault;
    logic                         full_reset;
  } ladder_t;

  typedef struct packed {
    logic [LANES-1:0] resync;
    logic [LANES-1:0] lane_reset;
    logic             rollback;
  } request_t;

  localparam ladder_t LADDER_RESET = '{
      episode: '0,
      rung: '0,
      retired: '0,
      retire_post: '0,
      enabled: '1,
      fault: 1'b0,
      full_reset: 1'b0
  };

  sample_t sample_q;
  sample_t sample_d;
  ladder_t ladder_q;
  ladder_t ladder_d;
  request_t request_q;
  request_t request_d;
  logic [3:0] corrected;
  logic [LANES-1:0] timeout_corrected;
  logic [LANES-1:0] window_corrected;
  logic rollback_window_corrected;

  // SAMPLE
  logic [LANES-1:0][HEARTBEAT_W-1:0] heartbeat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_heartbeat
    assign heartbeat[lane] = lane_mon[lane].heartbeat;
  end

  always_comb begin
    sample_d = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      sample_d.heartbeat[lane] = heartbeat[lane];
      sample_d.changed[lane] = (heartbeat[lane] != sample_q.heartbeat[lane]);
      sample_d.compare[lane] = lanetime.running && lanetime.vote_mask[lane];
      sample_d.voting[lane] = lanetime.vote_mask[lane];
      sample_d.step_missed[lane] = recover.step_missed[lane];
      sample_d.state_odd[lane] = recover.state_odd[lane];
      if (replicator_events.valid[lane] &&
          (replicator_events.event_rec[lane].kind == EVT_LANE_RSP_LOW)) begin
        sample_d.rsp_low[replicator_events.event_rec[lane].lane] = 1'b1;
      end
      if (voter_events.valid[lane] && (voter_events.event_rec[lane].kind == EVT_ODD_LANE)) begin
        sample_d.odd_vote[voter_events.event_rec[lane].lane] = 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(sample_t))
  ) u_sample (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (sample_d),
      .q_o        (sample_q),
      .corrected_o(corrected[0])
  );

  // HEARTBEAT COMPARE
  // Three lanes: the lane that differs from two agreeing ones is struck, and three different
  // values name no lane. Two lanes: a difference strikes both.
  logic [LANES-1:0] heartbeat_strike;
  logic heartbeat_no_lane;

  always_comb begin
    logic same01;
    logic same02;
    logic same12;

    same01 = (sample_q.heartbeat[0] == sample_q.heartbeat[1]);
    same02 = (sample_q.heartbeat[0] == sample_q.heartbeat[2]);
    same12 = (sample_q.heartbeat[1] == sample_q.heartbeat[2]);
    heartbeat_strike = '0;
    heartbeat_no_lane = 1'b0;
    unique case (sample_q.compare)
      3'b111: begin
        heartbeat_no_lane   = !same01 && !same02 && !same12;
        heartbeat_strike[0] = same12 && !same01;
        heartbeat_strike[1] = same02 && !same01;
        heartbeat_strike[2] = same01 && !same02;
      end
      3'b011: heartbeat_strike = same01 ? '0 : sample_q.compare;
      3'b101: heartbeat_strike = same02 ? '0 : sample_q.compare;
      3'b110: heartbeat_strike = same12 ? '0 : sample_q.compare;
      default: begin
      end
    endcase
  end

  // PROGRESS TIMEOUTS
  // The count restarts at every heartbeat change and every cycle out of the run, and a lane
  // times out once, on the running cycle that takes its count from 1 to 0.
  logic [LANES-1:0] timeout_last;
  logic [LANES-1:0] timeout_hit;
  logic [LANES-1:0] timeout_strike;
  logic timeout_all;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_timeout
    logic unused_zero;

    cv_wdt_countdown u_quiet (
        .clk            (clk),
        .rst_ni         (rst_ni),
        .load_i         (!sample_q.compare[lane] || sample_q.changed[lane]),
        .value_i        (cfg.wdt_timeout),
        .count_i        (1'b1),
        .zero_o         (unused_zero),
        .last_o         (timeout_last[lane]),
        .tmr_corrected_o(timeout_corrected[lane])
    );

    assign timeout_hit[lane] = sample_q.compare[lane] && !sample_q.changed[lane] &&
        timeout_last[lane];
  end

  assign timeout_all = (sample_q.compare != '0) && (timeout_hit == sample_q.compare);
  assign timeout_strike = timeout_all ? '0 : timeout_hit;

  // RECOVERY WINDOWS
  // A lane's window starts at the restart that ends its episode, or at its retirement.
  logic [LANES-1:0] window_load;
  logic [LANES-1:0] window_zero;
  logic [LANES-1:0] window_last;
  logic rollback_window_zero;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    cv_wdt_countdown u_window (
        .clk            (clk),
        .rst_ni         (rst_ni),
        .load_i         (window_load[lane]),
        .value_i        (cfg.recovery_window),
        .count_i        (1'b1),
        .zero_o         (window_zero[lane]),
        .last_o         (window_last[lane]),
        .tmr_corrected_o(window_corrected[lane])
    );
  end

  logic unused_rollback_last;

  cv_wdt_countdown u_rollback_window (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .load_i         (recover.rollback_done),
      .value_i        (cfg.recovery_window),
      .count_i        (1'b1),
      .zero_o         (rollback_window_zero),
      .last_o         (unused_rollback_last),
      .tmr_corrected_o(rollback_window_corrected)
  );

  // STRIKES
  // A step missed by every voting lane at once, such as the halt of a rollback under HOLD, names
  // no lane, and the sequencer deals with it.
  logic [LANES-1:0] eligible;
  logic [LANES-1:0] step_strike;
  logic [LANES-1:0] strike;
  logic [LANES-1:0][CAUSE_W-1:0] cause;

  assign eligible = cfg.lane_enable & ~ladder_q.retired;
  assign step_strike = ((sample_q.step_missed & sample_q.voting) == sample_q.voting) ? '0 :
      sample_q.step_missed;

  // Several causes in one cycle make one strike, named by the lowest cause code.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (sample_q.odd_vote[lane]) begin
        cause[lane] = STRIKE_ODD_VOTE;
      end else if (heartbeat_strike[lane]) begin
        cause[lane] = STRIKE_HEARTBEAT;
      end else if (timeout_strike[lane]) begin
        cause[lane] = STRIKE_TIMEOUT;
      end else if (step_strike[lane]) begin
        cause[lane] = STRIKE_STEP;
      end else if (sample_q.rsp_low[lane]) begin
        cause[lane] = STRIKE_RSP_LOW;
      end else if (sample_q.state_odd[lane]) begin
        cause[lane] = STRIKE_STATE_ODD;
      end else begin
        cause[lane] = STRIKE_NONE;
      end
      strike[lane] = eligible[lane] && (cause[lane] != STRIKE_NONE);
    end
  end

  // LADDER
  logic dmr;
  logic [LANES-1:0] tmr_lanes;
  logic [LANES-1:0] episode_open;
  logic [LANES-1:0] window_open;
  logic [LANES-1:0] opens;
  logic [LANES-1:0][RUNG_W-1:0] record_rung;
  logic [LANES-1:0] retire_now;
  logic [LANES-1:0] software_retire;
  logic timeout_post_q;  // WDT_TIMEOUT record waiting for a free slot
  logic timeout_post_d;

  // A retirement by the ladder means DMR from the next cycle on, before the vote mask shows it.
  // A lane that a rollback left out is judged by the TMR ladder even then, because its strike is
  // for the step that took it out of the vote.
  assign dmr = lanetime.dmr || (ladder_q.retired != '0);
  assign tmr_lanes = dmr ? recover.left_out : '1;

  always_comb begin
    logic [LANES-1:0] climbing;

    ladder_d = ladder_q;
    request_d = '0;
    window_load = '0;
    retire_now = '0;

    // Episodes end at the restart, which starts their windows. A strike takes effect in the next
    // cycle, so it is judged against the window as it stands then.
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      episode_open[lane] = ladder_q.episode[lane] && !recover.restart;
      window_open[lane] = (!window_zero[lane] && !window_last[lane]) ||
          (ladder_q.episode[lane] && recover.restart && (cfg.recovery_window != '0));
      window_load[lane] = ladder_q.episode[lane] && recover.restart;
    end
    ladder_d.episode = episode_open;

    // Counted strikes
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      opens[lane] = strike[lane] && !episode_open[lane];
      record_rung[lane] = ladder_q.rung[lane];
      if (opens[lane]) begin
        record_rung[lane] = !window_open[lane] ? RUNG_RESYNC :
            (ladder_q.rung[lane] == RUNG_RETIRE) ? RUNG_RETIRE : ladder_q.rung[lane] + 1'b1;
        ladder_d.rung[lane] = record_rung[lane];
        ladder_d.episode[lane] = 1'b1;
      end
    end

    // One lane at most is retired in a cycle, and a strike on another lane in that cycle is
    // already a DMR strike.
    climbing = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (opens[lane] && tmr_lanes[lane] && (record_rung[lane] == RUNG_RETIRE) &&
          (climbing == '0)) begin
        climbing[lane] = 1'b1;
      end
    end

    if (!ladder_q.full_reset) begin
      retire_now = climbing;
      if ((climbing != '0) && ((strike & ~climbing) != '0)) begin
        ladder_d.full_reset = 1'b1;
      end

      // A sequence under way resyncs every lane, so an episode opened in it asks for no resync
      // of its own. A left-out lane asks for nothing, because it is reset when it joins again.
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (!dmr && opens[lane] && (climbing == '0)) begin
          request_d.resync[lane] = !recover.busy;
          request_d.lane_reset[lane] = (record_rung[lane] == RUNG_LANE_RESET);
        end
        if (retire_now[lane]) begin
          ladder_d.episode[lane] = 1'b0;
          window_load[lane] = 1'b1;
        end
      end
    end

    // Retirement
    ladder_d.retired = ladder_q.retired | retire_now;
    ladder_d.retire_post = retire_now;
    ladder_d.fault = ladder_q.fault || (retire_now != '0);
    ladder_d.enabled = cfg.lane_enable;

    // In DMR any strike on a voting lane gives up, counted or not.
    if (dmr && ((strike & ~recover.left_out) != '0)) begin
      ladder_d.full_reset = 1'b1;
    end

    // Faults that name no lane
    request_d.rollback = (heartbeat_no_lane || timeout_all) && !ladder_q.full_reset;
  end

  assign software_retire = ladder_q.enabled & ~cfg.lane_enable & ~ladder_q.retired;

  cv_tmr_reg #(
      .WIDTH      ($bits(ladder_t)),
      .RESET_VALUE(LADDER_RESET)
  ) u_ladder (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (ladder_d),
      .q_o        (ladder_q),
      .corrected_o(corrected[1])
  );

  cv_tmr_reg #(
      .WIDTH($bits(request_t))
  ) u_request (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (request_d),
      .q_o        (request_q),
      .corrected_o(corrected[2])
  );

  // REQUESTS
  assign recover.resync_req = request_q.resync;
  assign recover.lane_reset_req = request_q.lane_reset;
  assign recover.retire_req = ladder_q.retired;
  assign recover.rollback_req = request_q.rollback;
  assign recover.full_reset_req = ladder_q.full_reset;
  assign recover.fault_req = ladder_q.fault;
  assign recover.rollback_refused = !rollback_window_zero;

  // STATUS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_status
    assign status.wdt_rung[lane] = (ladder_q.episode[lane] || !window_zero[lane]) ?
        ladder_q.rung[lane] : '0;
  end

  assign status.wdt_episode = ladder_q.episode;

  // EVENTS
  // Slot i carries lane i's record, and the WDT_TIMEOUT record takes the lowest free slot.
  logic   [LANES-1:0] event_valid_d;
  event_t [LANES-1:0] event_d;

  always_comb begin
    logic timeout_due;

    timeout_due = timeout_post_q || timeout_all;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      event_valid_d[lane] = 1'b0;
      event_d[lane] = '{kind: EVT_NONE, lane: LANE_W'(lane), addr: '0, syndrome: '0};
      if (ladder_q.retire_post[lane] || software_retire[lane]) begin
        event_valid_d[lane] = 1'b1;
        event_d[lane].kind  = EVT_LANE_RETIRED;
      end else if (strike[lane]) begin
        event_valid_d[lane] = 1'b1;
        event_d[lane].kind = EVT_STRIKE;
        event_d[lane].addr = AXI_ADDR_W'(record_rung[lane]);
        event_d[lane].syndrome = ECC_SYND_W'({opens[lane], cause[lane]});
      end else if (timeout_due) begin
        event_valid_d[lane] = 1'b1;
        event_d[lane] = '{kind: EVT_WDT_TIMEOUT, lane: '0, addr: '0, syndrome: '0};
        timeout_due = 1'b0;
      end
    end
    timeout_post_d = timeout_due;
  end

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_timeout_post (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (timeout_post_d),
      .q_o        (timeout_post_q),
      .corrected_o(corrected[3])
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      events.valid <= '0;
      events.event_rec <= '0;
    end else begin
      events.valid <= event_valid_d;
      events.event_rec <= event_d;
    end
  end

  assign tmr_corrected_o = (|corrected) || (|timeout_corrected) || (|window_corrected) ||
      rollback_window_corrected;

endmodule
