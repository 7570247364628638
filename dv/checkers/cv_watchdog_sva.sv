// Assertions on the SEFI watchdog: episodes, rungs, requests and event slots.
module cv_watchdog_sva
  import cv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           restart,
    input logic   [LANES-1:0]             resync_req,
    input logic   [LANES-1:0]             lane_reset_req,
    input logic   [LANES-1:0]             retire_req,
    input logic                           full_reset_req,
    input logic                           fault_req,
    input logic   [LANES-1:0][RUNG_W-1:0] rung,
    input logic   [LANES-1:0]             episode,
    input logic   [LANES-1:0]             window_zero,
    input logic   [LANES-1:0]             event_valid,
    input event_t [LANES-1:0]             event_rec
);

  localparam logic [RUNG_W-1:0] RUNG_LANE_RESET = 2'd2;
  localparam logic [RUNG_W-1:0] RUNG_RETIRE = 2'd3;
  localparam int unsigned OPENED_BIT = 4;

  logic [LANES-1:0] counted;  // a record of a strike that opened an episode

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign counted[lane] = event_valid[lane] && (event_rec[lane].kind == EVT_STRIKE) &&
        event_rec[lane].syndrome[OPENED_BIT];

    // EPISODES
    one_count_per_episode :
    assert property (@(posedge clk) disable iff (!rst_ni) counted[lane] |-> !$past(
        episode[lane]
    ) || $past(
        restart
    ));

    episode_opens_with_record :
    assert property (@(posedge clk) disable iff (!rst_ni) $rose(episode[lane]) |-> counted[lane]);

    episode_ends_at_restart :
    assert property (@(posedge clk) disable iff (!rst_ni) $fell(episode[lane]) |-> $past(restart));

    // RUNGS
    // A strike is judged against the window in the cycle it takes effect, which is the cycle of
    // its record.
    climb_one_rung :
    assert property (@(posedge clk) disable iff (!rst_ni)
        counted[lane] |-> RUNG_W'(event_rec[lane].addr) == (window_zero[lane] ? RUNG_W'(1) : ($past(
        rung[lane]
    ) == RUNG_RETIRE) ? RUNG_RETIRE : $past(
        rung[lane]
    ) + 1'b1));

    lane_reset_on_rung_two :
    assert property (@(posedge clk) disable iff (!rst_ni)
        lane_reset_req[lane] |-> rung[lane] == RUNG_LANE_RESET && episode[lane]);

    retire_on_rung_three :
    assert property (@(posedge clk) disable iff (!rst_ni)
        rung[lane] == RUNG_RETIRE |-> retire_req[lane] || full_reset_req);

    retire_sticky :
    assert property (@(posedge clk) disable iff (!rst_ni) retire_req[lane] |=> retire_req[lane]);

    // EVENT SLOTS
    lane_record_in_own_slot :
    assert property (@(posedge clk) disable iff (!rst_ni)
        event_valid[lane] && (event_rec[lane].kind == EVT_STRIKE ||
        event_rec[lane].kind == EVT_LANE_RETIRED) |-> event_rec[lane].lane == LANE_W'(lane));

    strike_cause_named :
    assert property (@(posedge clk) disable iff (!rst_ni)
        event_valid[lane] && event_rec[lane].kind == EVT_STRIKE |->
        event_rec[lane].syndrome[3:0] inside {[STRIKE_ODD_VOTE : STRIKE_STATE_ODD]});
  end

  // REQUESTS
  no_request_after_giving_up :
  assert property (@(posedge clk) disable iff (!rst_ni)
      full_reset_req |-> resync_req == '0 && lane_reset_req == '0);

  full_reset_sticky :
  assert property (@(posedge clk) disable iff (!rst_ni) full_reset_req |=> full_reset_req);

  fault_with_retirement :
  assert property (@(posedge clk) disable iff (!rst_ni) fault_req |-> retire_req != '0);

  fault_sticky :
  assert property (@(posedge clk) disable iff (!rst_ni) fault_req |=> fault_req);

  one_lane_retired :
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(retire_req) <= 1);

endmodule

bind cv_watchdog cv_watchdog_sva u_cv_watchdog_sva (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .restart       (recover.restart),
    .resync_req    (recover.resync_req),
    .lane_reset_req(recover.lane_reset_req),
    .retire_req    (recover.retire_req),
    .full_reset_req(recover.full_reset_req),
    .fault_req     (recover.fault_req),
    .rung          (status.wdt_rung),
    .episode       (status.wdt_episode),
    .window_zero   (window_zero),
    .event_valid   (events.valid),
    .event_rec     (events.event_rec)
);
