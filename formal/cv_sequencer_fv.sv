// Formal harness of the recovery sequencer for the rollback rule, with every input free.
module cv_sequencer_fv
  import cv_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_ni,
    input logic                                           sram_ready,
    input logic [             LANES-1:0]                  lane_enable,
    input logic [             LANES-1:0][   OFFSET_W-1:0] lane_offset,
    input logic [   CKPT_INTERVAL_W-1:0]                  ckpt_interval,
    input logic [  LANE_RESET_LEN_W-1:0]                  lane_reset_len,
    input logic                                           sw_checkpoint,
    input logic                                           sw_rollback,
    input logic [             LANES-1:0]                  halted,
    input logic [             LANES-1:0]                  state_rsp_valid,
    input logic [             LANES-1:0][STATE_DATA_W-1:0] state_rsp_rdata,
    input logic                                           slot_req_ready,
    input logic                                           slot_rsp_valid,
    input logic [      STATE_DATA_W-1:0]                  slot_rsp_rdata,
    input logic                                           slot_rsp_error,
    input logic                                           replay_busy,
    input logic                                           replay_done,
    input logic                                           replay_error,
    input logic                                           high_water,
    input logic                                           unrecoverable,
    input logic                                           output_committed,
    input logic [      UNDO_COUNT_W-1:0]                  log_count,
    input logic                                           hold_drained,
    input logic                                           hold_empty,
    input logic                                           egress_idle,
    input logic                                           resp_idle,
    input logic                                           sram_idle,
    input logic                                           sram_fatal,
    input logic                                           sram_rollback,
    input logic [             LANES-1:0]                  resync_req,
    input logic [             LANES-1:0]                  lane_reset_req,
    input logic [             LANES-1:0]                  retire_req,
    input logic                                           rollback_req,
    input logic                                           full_reset_req,
    input logic                                           fault_req,
    input logic                                           rollback_refused,
    input logic                                           voter_hold
);

  logic first_cycle = 1'b1;
  logic [1:0] sup_fault;
  logic tmr_corrected;

  cv_cfg_if cfg ();
  cv_lanetime_if lanetime ();
  cv_seq_ctl_if seq_ctl ();
  cv_lane_mon_if lane_mon[LANES] ();
  cv_sram_word_if ckpt_word ();
  cv_status_if status ();
  cv_undo_ctl_if undo ();
  cv_hold_ctl_if hold ();
  cv_drain_if drain ();
  cv_recover_if recover ();
  cv_event_if #(.SLOTS(LANES)) events ();

  // RESET AT THE START
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  // FREE INPUTS
  assign cfg.lane_enable = lane_enable;
  assign cfg.lane_offset = lane_offset;
  assign cfg.sram_base = '0;
  assign cfg.scrub_interval = '0;
  assign cfg.ckpt_interval = ckpt_interval;
  assign cfg.log_high_water = '0;
  assign cfg.wdt_timeout = '0;
  assign cfg.recovery_window = '0;
  assign cfg.lane_reset_len = lane_reset_len;
  assign cfg.sw_checkpoint = sw_checkpoint;
  assign cfg.sw_rollback = sw_rollback;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_mon[lane].rready = 1'b0;
    assign lane_mon[lane].bready = 1'b0;
    assign lane_mon[lane].heartbeat = '0;
    assign lane_mon[lane].halted = halted[lane];
    assign lane_mon[lane].state_rsp_valid = state_rsp_valid[lane];
    assign lane_mon[lane].state_rsp_rdata = state_rsp_rdata[lane];
  end

  assign ckpt_word.req_ready = slot_req_ready;
  assign ckpt_word.rsp_valid = slot_rsp_valid;
  assign ckpt_word.rsp_rdata = slot_rsp_rdata;
  assign ckpt_word.rsp_error = slot_rsp_error;

  assign undo.replay_busy = replay_busy;
  assign undo.replay_done = replay_done;
  assign undo.replay_error = replay_error;
  assign undo.high_water = high_water;
  assign undo.unrecoverable = unrecoverable;
  assign undo.output_committed = output_committed;
  assign undo.count = log_count;

  assign hold.drained = hold_drained;
  assign hold.empty = hold_empty;

  assign drain.egress_idle = egress_idle;
  assign drain.resp_idle = resp_idle;
  assign drain.sram_idle = sram_idle;
  assign drain.sram_fatal = sram_fatal;
  assign drain.sram_rollback = sram_rollback;

  assign recover.resync_req = resync_req;
  assign recover.lane_reset_req = lane_reset_req;
  assign recover.retire_req = retire_req;
  assign recover.rollback_req = rollback_req;
  assign recover.full_reset_req = full_reset_req;
  assign recover.fault_req = fault_req;
  assign recover.rollback_refused = rollback_refused;
  assign status.hold = voter_hold;

  cv_sequencer #(
      .SRAM_BYTES(SRAM_BYTES_LAYOUT)
  ) u_seq (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .cfg            (cfg),
      .lanetime       (lanetime),
      .seq_ctl        (seq_ctl),
      .lane_mon       (lane_mon),
      .ckpt_word      (ckpt_word),
      .status         (status),
      .undo           (undo),
      .hold           (hold),
      .drain          (drain),
      .recover        (recover),
      .events         (events),
      .sram_ready_i   (sram_ready),
      .sup_fault_o    (sup_fault),
      .tmr_corrected_o(tmr_corrected)
  );

  cv_rollback_rule_sva u_rule (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .state       (u_seq.control_q.state),
      .next_state  (u_seq.control_d.state),
      .egress_idle (drain.egress_idle),
      .resp_idle   (drain.resp_idle),
      .grant_enable(lanetime.grant_enable),
      .discard     (hold.discard)
  );

  // STRENGTHENING INVARIANT
  // Every step from the drain to the discard keeps the grants closed, so the flag holds there.
  quiet_through_restore :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !(u_seq.control_q.state inside {cv_seq_pkg::SEQ_RB_RESET, cv_seq_pkg::SEQ_RB_WAIT,
      cv_seq_pkg::SEQ_REPLAY, cv_seq_pkg::SEQ_LOAD, cv_seq_pkg::SEQ_DISCARD}) || u_rule.quiet_q);

  // REACH
  discard_reached :
  cover property (@(posedge clk) disable iff (!rst_ni) hold.discard);

endmodule
