// DMR hold buffer for device writes, between the router and the egress port.
module cv_hold_buffer
  import cv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_por_ni,
    input  logic                   rst_ni,
           cv_lanetime_if.unit     lanetime,
           cv_hold_ctl_if.hold_buffer ctl,
           cv_req_if.sink          voted,
           cv_req_if.source        device,
           cv_egress_rsp_if.merge  egress_rsp,
           cv_egress_rsp_if.egress merge_rsp,
           cv_status_if.hold_buffer status,
           cv_event_if.source      events,
    output logic                   tmr_corrected_o
);

  // Placeholder body: every device beat passes straight through.
  assign device.aw_valid = voted.aw_valid;
  assign voted.aw_ready = device.aw_ready;
  assign device.aw_copy = voted.aw_copy;
  assign device.aw_held = 1'b0;
  assign device.w_valid = voted.w_valid;
  assign voted.w_ready = device.w_ready;
  assign device.w_copy = voted.w_copy;
  assign device.ar_valid = voted.ar_valid;
  assign voted.ar_ready = device.ar_ready;
  assign device.ar_copy = voted.ar_copy;

  assign merge_rsp.r_valid = egress_rsp.r_valid;
  assign egress_rsp.r_ready = merge_rsp.r_ready;
  assign merge_rsp.r = egress_rsp.r;
  assign merge_rsp.r_next_valid = egress_rsp.r_next_valid;
  assign egress_rsp.r_next_ready = merge_rsp.r_next_ready;
  assign merge_rsp.r_next = egress_rsp.r_next;
  assign merge_rsp.b_valid = egress_rsp.b_valid;
  assign egress_rsp.b_ready = merge_rsp.b_ready;
  assign merge_rsp.b = egress_rsp.b;
  assign merge_rsp.b_held = egress_rsp.b_held;

  assign ctl.drained = 1'b1;
  assign ctl.empty = 1'b1;
  assign ctl.output_commit = 1'b0;
  assign status.held_writes = '0;
  assign events.valid = '0;
  assign events.event_rec = '0;
  assign tmr_corrected_o = 1'b0;

endmodule
