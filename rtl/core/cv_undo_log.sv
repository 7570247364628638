// Undo log: old rows of logged lane writes, commit and reverse replay.
module cv_undo_log
  import cv_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_ni,
           cv_cfg_if.unit        cfg,
           cv_undo_ctl_if.log    ctl,
           cv_hold_ctl_if.log    hold,
           cv_sram_row_if.sink   handoff,
           cv_sram_row_if.source replay,
           cv_event_if.source    events,
    output logic                 tmr_corrected_o
);

  // Placeholder body: takes every hand-off and logs nothing.
  assign handoff.ready = 1'b1;
  assign replay.valid = 1'b0;
  assign replay.row_addr = '0;
  assign replay.row = '0;
  assign ctl.replay_busy = 1'b0;
  assign ctl.replay_done = ctl.replay_start;
  assign ctl.replay_error = 1'b0;
  assign ctl.high_water = 1'b0;
  assign ctl.unrecoverable = 1'b0;
  assign ctl.output_committed = 1'b0;
  assign ctl.count = '0;
  assign events.valid = '0;
  assign events.event_rec = '0;
  assign tmr_corrected_o = 1'b0;

endmodule
