// Recovery requests held for the sequencer, the checkpoint timer and the recovery time.
module cv_seq_requests
  import cv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       running_i,
    input  logic                       restart_i,
    input  logic                       rolled_i,
    input  logic                       stopped_i,
    input  logic                       in_rollback_i,
    input  logic                       in_checkpoint_i,
    input  logic                       sequence_start_i,
    input  logic                       rollback_start_i,
    input  logic [          LANES-1:0] being_reset_i,
    input  logic [          LANES-1:0] resync_req_i,
    input  logic [          LANES-1:0] lane_reset_req_i,
    input  logic [          LANES-1:0] retire_req_i,
    input  logic                       rollback_req_i,
    input  logic                       sw_checkpoint_i,
    input  logic                       sw_rollback_i,
    input  logic [CKPT_INTERVAL_W-1:0] ckpt_interval_i,
    output logic [          LANES-1:0] resync_o,
    output logic [          LANES-1:0] lane_reset_o,
    output logic [          LANES-1:0] retired_o,
    output logic                       checkpoint_o,
    output logic                       rollback_o,
    output logic                       timer_due_o,
    output logic [               31:0] last_recovery_o,
    output logic                       tmr_corrected_o
);

  typedef struct packed {
    logic [LANES-1:0] resync;
    logic [LANES-1:0] lane_reset;
    logic [LANES-1:0] retired;
    logic             checkpoint;
    logic             rollback;
    logic             rolled;      // restart of a rollback in the cycle before
  } pending_t;

  pending_t pending_q;
  pending_t pending_d;
  logic [3:0] corrected;

  // CHECKPOINT TIMER AND RECOVERY TIME
  logic [31:0] since_restart;
  logic [31:0] recovery_cycles;

  cv_seq_counter u_timer (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .clear_i        (!running_i),
      .count_i        (1'b1),
      .value_o        (since_restart),
      .tmr_corrected_o(corrected[0])
  );

  // The count stops at the restart cycle, which is the cycle it is copied.
  cv_seq_counter u_recovery (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .clear_i        (running_i && !restart_i),
      .count_i        (!running_i),
      .value_o        (recovery_cycles),
      .tmr_corrected_o(corrected[1])
  );

  assign timer_due_o = (ckpt_interval_i != '0) && (since_restart >= ckpt_interval_i);

  cv_tmr_reg #(
      .WIDTH(32)
  ) u_last_recovery (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (restart_i),
      .d_i        (recovery_cycles),
      .q_o        (last_recovery_o),
      .corrected_o(corrected[2])
  );

  // PENDING REQUESTS
  // A rollback request seen in the restart cycle is the HOLD that this restart ends. A rollback
  // repairs every lane, so a software rollback written during one is dropped too. SEQ_CMD reaches
  // the sequencer one cycle after the write, so the drop reaches one cycle past the restart.
  always_comb begin
    logic sw_dropped;
    sw_dropped = in_rollback_i || rolled_i || pending_q.rolled;

    pending_d = pending_q;
    pending_d.rolled = rolled_i;
    pending_d.retired = pending_q.retired | retire_req_i;
    if (!stopped_i) begin
      pending_d.resync = pending_q.resync | (resync_req_i & ~being_reset_i);
      pending_d.lane_reset = pending_q.lane_reset | (lane_reset_req_i & ~being_reset_i);
      pending_d.checkpoint = pending_q.checkpoint || sw_checkpoint_i;
      pending_d.rollback = pending_q.rollback || (sw_rollback_i && !sw_dropped) ||
          (rollback_req_i && !restart_i && !in_rollback_i);
    end

    // A checkpoint applies a lane reset at once, so none is kept for later.
    if (in_checkpoint_i) begin
      pending_d.lane_reset = '0;
    end

    if (sequence_start_i) begin
      pending_d.resync = '0;
      pending_d.lane_reset = '0;
      pending_d.checkpoint = 1'b0;
      pending_d.rollback = 1'b0;
    end
    if (rollback_start_i) begin
      pending_d.rollback = 1'b0;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pending_d),
      .q_o        (pending_q),
      .corrected_o(corrected[3])
  );

  assign resync_o = pending_q.resync;
  assign lane_reset_o = pending_q.lane_reset;
  assign retired_o = pending_q.retired;
  assign checkpoint_o = pending_q.checkpoint;
  assign rollback_o = pending_q.rollback;

  assign tmr_corrected_o = |corrected;

endmodule
