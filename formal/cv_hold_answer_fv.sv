// Formal harness of the hold buffer alone, for its part of the step the discard relies on.
module cv_hold_answer_fv
  import cv_pkg::*;
#(
    parameter int unsigned MAX_LEN = 1,  // every write has the same length, at most this
    parameter int unsigned IDS     = 2   // writes use the IDs below this
) (
    input logic                  clk,
    input logic                  rst_por_ni,
    input logic                  rst_ni,
    input logic                  dmr,
    input logic                  commit,
    input logic                  discard,
    input logic                  aw_valid,
    input logic   [AXI_ID_W-1:0] aw_id,
    input logic                  w_valid,
    input logic                  device_aw_ready,
    input logic                  device_w_ready,
    input logic                  b_valid,
    input logic                  b_held,
    input rsp_b_t                b,
    input logic                  merge_b_ready
);

  logic first_cycle = 1'b1;
  logic [AXI_LEN_W-1:0] len_q;  // never written, so a free constant
  logic [AXI_LEN_W-1:0] beat_q;
  logic nothing_owed;
  logic aw_take;
  axi_ax_t aw;
  axi_w_t w_beat;
  logic hold_corrected;

  cv_lanetime_if lanetime ();
  cv_hold_ctl_if hold_ctl ();
  cv_req_if voted ();
  cv_req_if device ();
  cv_egress_rsp_if egress_rsp ();
  cv_egress_rsp_if merge_rsp ();
  cv_status_if status ();
  cv_event_if #(.SLOTS(1)) hold_events ();

  // RESETS AT THE START
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    len_q <= len_q;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_por_ni && !rst_ni);
    end else begin
      assume (rst_por_ni);
    end
    assume (len_q <= AXI_LEN_W'(MAX_LEN));
  end

  // ROUTER SIDE
  // Device writes come freely. Every write has the length len_q.
  assign aw_take = voted.aw_valid && voted.aw_ready;

  always_comb begin
    assume (32'(aw_id) < IDS);
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (voted.w_valid && voted.w_ready) begin
      beat_q <= (beat_q == len_q) ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    aw = '0;
    aw.id = aw_id;
    aw.len = len_q;
  end

  assign w_beat = '{check: '0, data: '0, strb: '0, last: (beat_q == len_q)};

  assign voted.aw_valid = aw_valid;
  assign voted.aw_copy = {LANES{aw}};
  assign voted.aw_held = 1'b0;
  assign voted.w_valid = w_valid;
  assign voted.w_copy = {LANES{w_beat}};
  assign voted.ar_valid = 1'b0;
  assign voted.ar_copy = '0;

  // SEQUENCER SIDE
  // Commit and the mode are free. A discard comes only when every write the buffer took has been
  // answered, which the merge run proves from the idle order tables that the sequencer waits for.
  assign lanetime.offset = '0;
  assign lanetime.skew = '0;
  assign lanetime.vote_mask = '1;
  assign lanetime.running = 1'b1;
  assign lanetime.grant_enable = 1'b1;
  assign lanetime.dmr = dmr;
  assign lanetime.draining = 1'b0;
  assign lanetime.restart = 1'b0;
  assign hold_ctl.commit = commit;
  assign hold_ctl.discard = discard;

  always_comb begin
    nothing_owed = 1'b1;
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      nothing_owed &= (u_answered.unanswered_q[id] == '0);
    end
    if (discard) begin
      assume (nothing_owed && !aw_valid);
    end
  end

  // DEVICE SIDE
  assign device.aw_ready = device_aw_ready;
  assign device.w_ready = device_w_ready;
  assign device.ar_ready = 1'b1;

  assign egress_rsp.b_valid = b_valid;
  assign egress_rsp.b_held = b_held;
  assign egress_rsp.b = b;
  assign egress_rsp.r_valid = 1'b0;
  assign egress_rsp.r = '0;
  assign egress_rsp.r_next_valid = 1'b0;
  assign egress_rsp.r_next = '0;

  cv_hold_b_rule_fv u_b_rule (
      .clk           (clk),
      .rst_por_ni    (rst_por_ni),
      .rst_ni        (rst_ni),
      .voted_aw_valid(voted.aw_valid),
      .voted_aw_ready(voted.aw_ready),
      .merge_b_valid (merge_rsp.b_valid),
      .merge_b_ready (merge_rsp.b_ready),
      .aw_valid      (device.aw_valid),
      .aw_ready      (device.aw_ready),
      .aw_held       (device.aw_held),
      .aw_id         (device.aw_copy[0].id),
      .w_valid       (device.w_valid),
      .w_ready       (device.w_ready),
      .w_last        (device.w_copy[0].last),
      .b_valid       (egress_rsp.b_valid),
      .b_ready       (egress_rsp.b_ready),
      .b_held        (egress_rsp.b_held),
      .b_id          (egress_rsp.b.id)
  );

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
      .events         (hold_events),
      .tmr_corrected_o(hold_corrected)
  );

  assign merge_rsp.b_ready = merge_b_ready;
  assign merge_rsp.r_ready = 1'b1;
  assign merge_rsp.r_next_ready = 1'b0;

  // PLACED AND ANSWERED
  cv_hold_answered_sva u_answered (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .aw_valid (voted.aw_valid),
      .aw_ready (voted.aw_ready),
      .aw_copy  (voted.aw_copy),
      .w_valid  (voted.w_valid),
      .w_ready  (voted.w_ready),
      .w_copy   (voted.w_copy),
      .b_valid  (merge_rsp.b_valid),
      .b_ready  (merge_rsp.b_ready),
      .b_id     (merge_rsp.b.id),
      .resp_idle(1'b0)
  );

  // REACH
  // Shows a discard after answered held writes and a supervisor reset that meets owed writes.
  logic [1:0] answered_q;  // B responses handed to the merge in DMR mode, saturating

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      answered_q <= '0;
    end else if (merge_rsp.b_valid && merge_rsp.b_ready && dmr && answered_q != '1) begin
      answered_q <= answered_q + 1'b1;
    end
  end

  discard_after_two_answered :
  cover property (@(posedge clk) disable iff (!rst_por_ni) discard && answered_q == 2'd2);

endmodule
