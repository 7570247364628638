// DMR hold buffer for device writes, between the router and the egress port.
module cv_hold_buffer
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_por_ni,
    input  logic                      rst_ni,
    input  logic                      rst_gate_ni,
           cv_lanetime_if.unit        lanetime,
           cv_hold_ctl_if.hold_buffer ctl,
           cv_req_if.sink             voted,
           cv_req_if.source           device,
           cv_egress_rsp_if.merge     egress_rsp,
           cv_egress_rsp_if.egress    merge_rsp,
           cv_status_if.hold_buffer   status,
           cv_event_if.source         events,
    output logic                      tmr_corrected_o
);

  logic [LANES-1:0] w_last_copy;
  write_idx_t take_idx;
  payload_t issue_now;
  payload_t issue_next;
  logic place_ready;
  logic [HOLD_BEAT_IDX_W-1:0] place_idx;
  logic read_ok;
  logic [HOLD_BEAT_IDX_W-1:0] read_idx;
  logic read_last;
  logic drain_w_valid;
  logic unused_drain_error;
  logic held_error;
  write_idx_t held_error_idx;
  logic beats_corrected;
  logic payload_corrected;

  for (genvar copy = 0; copy < LANES; copy++) begin : g_w_last
    assign w_last_copy[copy] = voted.w_copy[copy].last;
  end

  // CONTROL
  cv_hold_control u_control (
      .clk                (clk),
      .rst_por_ni         (rst_por_ni),
      .rst_ni             (rst_ni),
      .rst_gate_ni        (rst_gate_ni),
      .dmr_i              (lanetime.dmr),
      .commit_i           (ctl.commit),
      .discard_i          (ctl.discard),
      .aw_valid_i         (voted.aw_valid),
      .aw_copy_i          (voted.aw_copy),
      .aw_ready_o         (voted.aw_ready),
      .w_valid_i          (voted.w_valid),
      .w_last_i           (w_last_copy),
      .w_ready_o          (voted.w_ready),
      .device_aw_valid_o  (device.aw_valid),
      .device_aw_ready_i  (device.aw_ready),
      .device_aw_held_o   (device.aw_held),
      .device_aw_copy_o   (device.aw_copy),
      .device_w_valid_o   (device.w_valid),
      .device_w_ready_i   (device.w_ready),
      .take_idx_o         (take_idx),
      .issue_now_i        (issue_now),
      .issue_next_i       (issue_next),
      .place_ready_o      (place_ready),
      .place_idx_o        (place_idx),
      .read_ok_o          (read_ok),
      .read_idx_o         (read_idx),
      .read_last_o        (read_last),
      .drain_w_valid_i    (drain_w_valid),
      .b_valid_i          (egress_rsp.b_valid),
      .b_held_i           (egress_rsp.b_held),
      .b_i                (egress_rsp.b),
      .b_ready_o          (egress_rsp.b_ready),
      .merge_b_valid_o    (merge_rsp.b_valid),
      .merge_b_o          (merge_rsp.b),
      .merge_b_held_o     (merge_rsp.b_held),
      .merge_b_ready_i    (merge_rsp.b_ready),
      .error_o            (held_error),
      .error_idx_o        (held_error_idx),
      .drained_o          (ctl.drained),
      .empty_o            (ctl.empty),
      .output_commit_o    (ctl.output_commit),
      .held_writes_o      (status.held_writes),
      .beats_corrected_i  (beats_corrected),
      .payload_corrected_i(payload_corrected),
      .corrected_o        (tmr_corrected_o)
  );

  // AW PAYLOADS AND EVENTS
  cv_hold_payload u_payload (
      .clk              (clk),
      .rst_por_ni       (rst_por_ni),
      .rst_ni           (rst_ni),
      .rst_gate_ni      (rst_gate_ni),
      .dmr_i            (lanetime.dmr),
      .aw_valid_i       (voted.aw_valid),
      .aw_ready_i       (voted.aw_ready),
      .aw_copy_i        (voted.aw_copy),
      .take_idx_i       (take_idx),
      .device_aw_held_i (device.aw_held),
      .device_aw_ready_i(device.aw_ready),
      .issue_now_o      (issue_now),
      .issue_next_o     (issue_next),
      .error_i          (held_error),
      .error_idx_i      (held_error_idx),
      .event_valid_o    (events.valid[0]),
      .event_rec_o      (events.event_rec[0]),
      .corrected_o      (payload_corrected)
  );

  // BEATS
  cv_hold_beats u_beats (
      .clk          (clk),
      .rst_por_ni   (rst_por_ni),
      .rst_gate_ni  (rst_gate_ni),
      .w_valid_i    (voted.w_valid),
      .w_copy_i     (voted.w_copy),
      .place_ready_i(place_ready),
      .place_idx_i  (place_idx),
      .read_ok_i    (read_ok),
      .read_idx_i   (read_idx),
      .read_last_i  (read_last),
      .out_valid_o  (drain_w_valid),
      .out_ready_i  (device.w_ready),
      .w_copy_o     (device.w_copy),
      .out_error_o  (unused_drain_error),
      .corrected_o  (beats_corrected)
  );

  // READ ADDRESS AND READ DATA
  // Device reads are never ordered behind held writes.
  assign device.ar_valid = voted.ar_valid;
  assign voted.ar_ready = device.ar_ready;
  assign device.ar_copy = voted.ar_copy;

  assign merge_rsp.r_valid = egress_rsp.r_valid;
  assign egress_rsp.r_ready = merge_rsp.r_ready;
  assign merge_rsp.r = egress_rsp.r;
  assign merge_rsp.r_next_valid = egress_rsp.r_next_valid;
  assign egress_rsp.r_next_ready = merge_rsp.r_next_ready;
  assign merge_rsp.r_next = egress_rsp.r_next;

endmodule
