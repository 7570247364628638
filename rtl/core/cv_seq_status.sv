// Sequencer phase for software and the two-rail fault indication to the supervisor.
module cv_seq_status
  import cv_pkg::*;
  import cv_seq_pkg::*;
(
    input  logic             clk,
    input  logic             rst_ni,
    input  seq_state_e       state_i,
    input  logic             stopping_i,
    input  logic             fault_i,
    output seq_phase_e       phase_o,
    output logic       [1:0] sup_fault_o,
    output logic             fault_o,
    output logic             tmr_corrected_o
);

  // PHASE
  always_comb begin
    unique case (state_i)
      SEQ_BOOT_RESET, SEQ_BOOT_WAIT: phase_o = PHASE_BOOT;
      SEQ_RUN: phase_o = PHASE_RUN;
      SEQ_HALT, SEQ_RB_HALT: phase_o = PHASE_HALT;
      SEQ_LANE_RESET, SEQ_RESET_WAIT, SEQ_RB_RESET, SEQ_RB_WAIT: phase_o = PHASE_LANE_RESET;
      SEQ_FLUSH: phase_o = PHASE_FLUSH;
      SEQ_STATE, SEQ_FILL: phase_o = PHASE_STATE;
      SEQ_COMMIT, SEQ_DISCARD: phase_o = PHASE_COMMIT;
      SEQ_RB_DRAIN: phase_o = PHASE_DRAIN;
      SEQ_REPLAY: phase_o = PHASE_REPLAY;
      SEQ_LOAD: phase_o = PHASE_LOAD;
      SEQ_RESTART_WAIT: phase_o = PHASE_RESTART;
      default: phase_o = PHASE_STOPPED;
    endcase
  end

  // FAULT RAILS
  // The two rails come from separate triplicated flops, so a single fault cannot turn 01 into 10
  // or the reverse. Both 00 and 11 then point at the indication itself.
  logic raise;
  logic healthy_rail_q;
  logic fault_rail_q;
  logic healthy_corrected;
  logic fault_corrected;

  assign raise = stopping_i || fault_i;

  cv_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_healthy_rail (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (healthy_rail_q && !raise),
      .q_o        (healthy_rail_q),
      .corrected_o(healthy_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_fault_rail (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (fault_rail_q || raise),
      .q_o        (fault_rail_q),
      .corrected_o(fault_corrected)
  );

  assign sup_fault_o = {fault_rail_q, healthy_rail_q};
  assign fault_o = fault_rail_q;
  assign tmr_corrected_o = healthy_corrected || fault_corrected;

endmodule
