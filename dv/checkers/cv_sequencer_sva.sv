// Assertions on the boot sequencer: lane reset length, restart, retirement and the fault rails.
module cv_sequencer_sva
  import cv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_ni,
    input logic [   LANES-1:0]               lane_enable,
    input logic [   LANES-1:0][OFFSET_W-1:0] lane_offset,
    input logic [   LANES-1:0][OFFSET_W-1:0] offset,
    input logic [OFFSET_W-1:0]               skew,
    input logic [   LANES-1:0]               vote_mask,
    input logic                              running,
    input logic                              restart,
    input logic                              halt,
    input logic [   LANES-1:0]               lane_reset,
    input logic                              state_req_valid,
    input logic                              slot_req_valid,
    input logic [   LANES-1:0]               halted,
    input logic                              sram_ready,
    input logic                              hold,
    input logic                              full_reset_req,
    input logic [         1:0]               sup_fault
);

  localparam int unsigned AGE_W = 8;

  logic [AGE_W-1:0] age;  // cycles since reset, saturating
  logic [OFFSET_W-1:0] expected_skew;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  always_comb begin
    expected_skew = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (vote_mask[lane] && offset[lane] > expected_skew) begin
        expected_skew = offset[lane];
      end
    end
  end

  // LANE RESET AFTER RESET
  lane_reset_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      32'(age) < LANE_RESET_CYCLES |-> lane_reset == '1 && halt && !running);

  lane_reset_released :
  assert property (@(posedge clk) disable iff (!rst_ni)
      32'(age) == LANE_RESET_CYCLES |-> lane_reset == ~$past(
      lane_enable
  ));

  // RESTART
  restart_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) restart |=> !restart);

  restart_starts_lanes :
  assert property (@(posedge clk) disable iff (!rst_ni) restart |-> running && !halt);

  restart_needs_lanes :
  assert property (@(posedge clk) disable iff (!rst_ni) restart |-> $past(
      sram_ready
  ) && ($past(
      halted & lane_enable
  ) == $past(
      lane_enable
  )));

  restart_loads_lane_time :
  assert property (@(posedge clk) disable iff (!rst_ni) restart |-> offset == $past(
      lane_offset
  ) && vote_mask == $past(
      lane_enable
  ) && skew == expected_skew);

  lane_time_steady :
  assert property (@(posedge clk) disable iff (!rst_ni) !restart |-> $stable(
      offset
  ) && $stable(
      skew
  ));

  halted_until_restart :
  assert property (@(posedge clk) disable iff (!rst_ni) !running |-> halt && !restart);

  running_sticky :
  assert property (@(posedge clk) disable iff (!rst_ni) running |=> running && !halt);

  // RETIREMENT
  retire_at_once :
  assert property (@(posedge clk) disable iff (!rst_ni) running && !restart |-> (vote_mask & ~$past(
      lane_enable
  )) == '0 && (vote_mask & ~$past(
      vote_mask
  )) == '0);

  retired_lane_in_reset :
  assert property (@(posedge clk) disable iff (!rst_ni) running |-> lane_reset == ~vote_mask);

  // FAULT RAILS
  rails_valid :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sup_fault == RAIL_HEALTHY || sup_fault == RAIL_FAULT);

  hold_raises_fault :
  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      hold
  ) && $past(
      rst_ni
  ) |-> sup_fault == RAIL_FAULT && full_reset_req);

  fault_sticky :
  assert property (@(posedge clk) disable iff (!rst_ni) full_reset_req |=> full_reset_req);

  fault_needs_cause :
  assert property (@(posedge clk) disable iff (!rst_ni) full_reset_req && !$past(
      full_reset_req
  ) |-> $past(
      hold
  ));

  // NOT BUILT
  state_port_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) !state_req_valid && !slot_req_valid);

endmodule

bind cv_sequencer cv_sequencer_sva u_cv_sequencer_sva (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .lane_enable    (cfg.lane_enable),
    .lane_offset    (cfg.lane_offset),
    .offset         (lanetime.offset),
    .skew           (lanetime.skew),
    .vote_mask      (lanetime.vote_mask),
    .running        (lanetime.running),
    .restart        (lanetime.restart),
    .halt           (seq_ctl.halt),
    .lane_reset     (seq_ctl.lane_reset),
    .state_req_valid(seq_ctl.state_req_valid),
    .slot_req_valid (ckpt_word.req_valid),
    .halted         (halted),
    .sram_ready     (sram_ready_i),
    .hold           (hold_i),
    .full_reset_req (status.full_reset_req),
    .sup_fault      (sup_fault_o)
);
