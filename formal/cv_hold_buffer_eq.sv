// Flat-port shell of the DMR hold buffer for equivalence checks, under the rollback rule.
module cv_hold_buffer_eq
  import cv_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_por_ni,
    input  logic                                  rst_ni,
    input  logic    [    LANES-1:0][OFFSET_W-1:0] offset,
    input  logic    [ OFFSET_W-1:0]               skew,
    input  logic    [    LANES-1:0]               vote_mask,
    input  logic                                  running,
    input  logic                                  grant_enable,
    input  logic                                  dmr,
    input  logic                                  restart,
    input  logic                                  commit,
    input  logic                                  discard,
    input  logic                                  voted_aw_valid,
    input  axi_ax_t [    LANES-1:0]               voted_aw_copy,
    input  logic                                  voted_aw_held,
    input  logic                                  voted_w_valid,
    input  axi_w_t  [    LANES-1:0]               voted_w_copy,
    input  logic                                  voted_ar_valid,
    input  axi_ax_t [    LANES-1:0]               voted_ar_copy,
    input  logic                                  device_aw_ready,
    input  logic                                  device_w_ready,
    input  logic                                  device_ar_ready,
    input  logic                                  egress_r_valid,
    input  rsp_r_t                                egress_r,
    input  logic                                  egress_r_next_valid,
    input  rsp_r_t                                egress_r_next,
    input  logic                                  egress_b_valid,
    input  rsp_b_t                                egress_b,
    input  logic                                  egress_b_held,
    input  logic                                  merge_r_ready,
    input  logic                                  merge_r_next_ready,
    input  logic                                  merge_b_ready,
    output logic                                  drained,
    output logic                                  empty,
    output logic                                  output_commit,
    output logic                                  voted_aw_ready,
    output logic                                  voted_w_ready,
    output logic                                  voted_ar_ready,
    output logic                                  device_aw_valid,
    output axi_ax_t [    LANES-1:0]               device_aw_copy,
    output logic                                  device_aw_held,
    output logic                                  device_w_valid,
    output axi_w_t  [    LANES-1:0]               device_w_copy,
    output logic                                  device_ar_valid,
    output axi_ax_t [    LANES-1:0]               device_ar_copy,
    output logic                                  egress_r_ready,
    output logic                                  egress_r_next_ready,
    output logic                                  egress_b_ready,
    output logic                                  merge_r_valid,
    output rsp_r_t                                merge_r,
    output logic                                  merge_r_next_valid,
    output rsp_r_t                                merge_r_next,
    output logic                                  merge_b_valid,
    output rsp_b_t                                merge_b,
    output logic                                  merge_b_held,
    output logic    [HOLD_WRITE_IDX_W:0]          held_writes,
    output logic                                  event_valid,
    output event_t                                event_rec,
    output logic                                  tmr_corrected
);

  logic first_cycle = 1'b1;

  cv_lanetime_if lanetime ();
  cv_hold_ctl_if hold_ctl ();
  cv_req_if voted ();
  cv_req_if device ();
  cv_egress_rsp_if egress_rsp ();
  cv_egress_rsp_if merge_rsp ();
  cv_status_if status ();
  cv_event_if #(.SLOTS(1)) events ();

  // RESETS
  // A power-on reset always comes with the supervisor reset, as the reset block drives them.
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_por_ni);
    end
    if (!rst_por_ni) begin
      assume (!rst_ni);
    end
  end

  // ROLLBACK RULE
  // A rollback discards only after its drain, when every held write is wholly placed and its
  // posted OKAY has gone.
  always_comb begin
    if (discard) begin
      assume (u_hold.u_control.ring_q.placed == u_hold.u_control.ring_q.tail);
      assume (u_hold.u_control.ring_q.posted == u_hold.u_control.ring_q.tail);
    end
  end

  // PLACEMENT
  // A held beat is placed only while a held write still takes beats. These properties are
  // proved on their own, and the equivalence check then takes them as given. The ones below the
  // first make the proof inductive.
  localparam int unsigned STEER_DEPTH = MAX_OUTSTANDING;
  localparam int unsigned STEER_PTR_W = $clog2(STEER_DEPTH);
  localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1;

  logic [PTR_W-1:0] held_steered;  // held entries in the steering queue

  always_comb begin
    held_steered = '0;
    for (int unsigned slot = 0; slot < STEER_DEPTH; slot++) begin
      if (slot < 32'(u_hold.u_control.live_q.count)) begin
        held_steered += PTR_W'(u_hold.u_control.live_q.held[u_hold.u_control.live_q.read_ptr + STEER_PTR_W'(slot)]);
      end
    end
  end

  always_comb begin
    if (!first_cycle) begin
      if (u_hold.u_control.w_place) begin
        a_place_before_tail : assert (u_hold.u_control.ring_q.placed != u_hold.u_control.ring_q.tail);
      end
      a_steer_count : assert (32'(u_hold.u_control.live_q.count) <= STEER_DEPTH);
      a_steer_ptrs : assert (u_hold.u_control.live_q.write_ptr
          == u_hold.u_control.live_q.read_ptr + STEER_PTR_W'(u_hold.u_control.live_q.count));
      a_steer_held : assert (held_steered == u_hold.u_control.ring_q.tail - u_hold.u_control.ring_q.placed);
      a_issued_committed : assert (u_hold.u_control.issued_age <= u_hold.u_control.commit_age);
      a_issued_placed : assert (u_hold.u_control.issued_age <= u_hold.u_control.placed_age);
      a_posted_placed : assert (u_hold.u_control.u_ring.posted_age <= u_hold.u_control.placed_age);
      a_committed_tail : assert (u_hold.u_control.commit_age <= u_hold.u_control.tail_age);
      a_placed_tail : assert (u_hold.u_control.placed_age <= u_hold.u_control.tail_age);
      a_tail_size : assert (32'(u_hold.u_control.tail_age) <= HOLD_WRITES);
    end
  end

  // INPUTS
  assign lanetime.offset = offset;
  assign lanetime.skew = skew;
  assign lanetime.vote_mask = vote_mask;
  assign lanetime.running = running;
  assign lanetime.grant_enable = grant_enable;
  assign lanetime.dmr = dmr;
  assign lanetime.draining = 1'b0;
  assign lanetime.restart = restart;
  assign hold_ctl.commit = commit;
  assign hold_ctl.discard = discard;

  assign voted.aw_valid = voted_aw_valid;
  assign voted.aw_copy = voted_aw_copy;
  assign voted.aw_held = voted_aw_held;
  assign voted.w_valid = voted_w_valid;
  assign voted.w_copy = voted_w_copy;
  assign voted.ar_valid = voted_ar_valid;
  assign voted.ar_copy = voted_ar_copy;
  assign device.aw_ready = device_aw_ready;
  assign device.w_ready = device_w_ready;
  assign device.ar_ready = device_ar_ready;

  assign egress_rsp.r_valid = egress_r_valid;
  assign egress_rsp.r = egress_r;
  assign egress_rsp.r_next_valid = egress_r_next_valid;
  assign egress_rsp.r_next = egress_r_next;
  assign egress_rsp.b_valid = egress_b_valid;
  assign egress_rsp.b = egress_b;
  assign egress_rsp.b_held = egress_b_held;
  assign merge_rsp.r_ready = merge_r_ready;
  assign merge_rsp.r_next_ready = merge_r_next_ready;
  assign merge_rsp.b_ready = merge_b_ready;

  // OUTPUTS
  assign drained = hold_ctl.drained;
  assign empty = hold_ctl.empty;
  assign output_commit = hold_ctl.output_commit;
  assign voted_aw_ready = voted.aw_ready;
  assign voted_w_ready = voted.w_ready;
  assign voted_ar_ready = voted.ar_ready;
  assign device_aw_valid = device.aw_valid;
  assign device_aw_copy = device.aw_copy;
  assign device_aw_held = device.aw_held;
  assign device_w_valid = device.w_valid;
  assign device_w_copy = device.w_copy;
  assign device_ar_valid = device.ar_valid;
  assign device_ar_copy = device.ar_copy;
  assign egress_r_ready = egress_rsp.r_ready;
  assign egress_r_next_ready = egress_rsp.r_next_ready;
  assign egress_b_ready = egress_rsp.b_ready;
  assign merge_r_valid = merge_rsp.r_valid;
  assign merge_r = merge_rsp.r;
  assign merge_r_next_valid = merge_rsp.r_next_valid;
  assign merge_r_next = merge_rsp.r_next;
  assign merge_b_valid = merge_rsp.b_valid;
  assign merge_b = merge_rsp.b;
  assign merge_b_held = merge_rsp.b_held;
  assign held_writes = status.held_writes;
  assign event_valid = events.valid[0];
  assign event_rec = events.event_rec[0];

  cv_hold_buffer u_hold (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .rst_gate_ni    (rst_ni),
      .lanetime       (lanetime),
      .ctl            (hold_ctl),
      .voted          (voted),
      .device         (device),
      .egress_rsp     (egress_rsp),
      .merge_rsp      (merge_rsp),
      .status         (status),
      .events         (events),
      .tmr_corrected_o(tmr_corrected)
  );

endmodule
