// Invariants of the DMR hold buffer's ring, W steering and the state its parts keep in step.
module cv_hold_parts_sva
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input logic                           clk,
    input logic                           rst_por_ni,
    input write_ptr_t                     tail_age,
    input write_ptr_t                     commit_age,
    input write_ptr_t                     issued_age,
    input write_ptr_t                     placed_age,
    input write_ptr_t                     posted_age,
    input live_t                          live,
    input logic                           hold_take,
    input logic                           payload_take,
    input write_ptr_t                     aw_issue,
    input write_idx_t                     payload_issue,
    input payload_t                       issue_stage,
    input payload_t                       issue_slot,
    input out_credit_t                    credits,
    input logic        [OUT_CREDIT_W-1:0] out_count,
    input logic                           out_reading,
    input logic                           place_beat,
    input logic                           beat_write,
    input logic                           read_issue,
    input logic                           beat_read
);

  write_ptr_t held_steered;  // held writes in the steering queue

  always_comb begin
    held_steered = '0;
    for (int unsigned entry = 0; entry < STEER_DEPTH; entry++) begin
      if (entry < 32'(live.count)
          && live.held[STEER_PTR_W'(live.read_ptr + STEER_PTR_W'(entry))]) begin
        held_steered = held_steered + 1'b1;
      end
    end
  end

  // RING AND STEERING
  a_ring_age_order :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      32'(tail_age) <= HOLD_WRITES && commit_age <= tail_age && issued_age <= commit_age
      && issued_age <= placed_age && placed_age <= tail_age && posted_age <= placed_age);

  a_steer_count :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      32'(live.count) <= STEER_DEPTH
      && STEER_PTR_W'(live.write_ptr - live.read_ptr) == STEER_PTR_W'(live.count));

  a_steer_holds_unplaced :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      held_steered == write_ptr_t'(tail_age - placed_age));

  // PARTS IN STEP
  a_same_intake :
  assert property (@(posedge clk) disable iff (!rst_por_ni) payload_take == hold_take);

  a_issue_pointer :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      payload_issue == aw_issue[HOLD_WRITE_IDX_W-1:0]);

  a_issue_stage :
  assert property (@(posedge clk) disable iff (!rst_por_ni) issue_stage == issue_slot);

  a_beat_credits :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      32'(credits) == 32'(out_count) + 32'(out_reading)
      && 32'(out_count) + 32'(out_reading) <= OUT_SLOTS);

  a_same_ram_choice :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      beat_write == place_beat && beat_read == read_issue);

endmodule

bind cv_hold_buffer cv_hold_parts_sva u_hold_parts_sva (
    .clk          (clk),
    .rst_por_ni   (rst_por_ni),
    .tail_age     (u_control.tail_age),
    .commit_age   (u_control.commit_age),
    .issued_age   (u_control.issued_age),
    .placed_age   (u_control.placed_age),
    .posted_age   (u_control.u_ring.posted_age),
    .live         (u_control.live_q),
    .hold_take    (u_control.hold_take),
    .payload_take (u_payload.take),
    .aw_issue     (u_control.ring_q.aw_issue),
    .payload_issue(u_payload.issue_q),
    .issue_stage  (u_control.issue_q),
    .issue_slot   (issue_now),
    .credits      (u_control.credits_q),
    .out_count    (u_beats.state_q.count),
    .out_reading  (u_beats.state_q.reading),
    .place_beat   (u_control.w_place),
    .beat_write   (u_beats.write),
    .read_issue   (u_control.read_issue),
    .beat_read    (u_beats.read)
);
