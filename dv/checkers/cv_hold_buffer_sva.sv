// Assertions on the DMR hold buffer: release order, kept commits, posted B and the TMR-B wait.
module cv_hold_buffer_sva
  import cv_pkg::*;
#(
    localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic                         clk,
    input logic                         rst_por_ni,
    input logic                         rst_ni,
    input logic                         dmr,
    input logic                         commit,
    input logic                         discard,
    input logic                         drained,
    input logic                         empty,
    input logic                         output_commit,
    input logic    [HOLD_WRITE_IDX_W:0] held_writes,
    input logic    [        OPEN_W-1:0] direct_open,
    input logic    [ HOLD_BEAT_IDX_W:0] beats_used,
    input logic                         voted_aw_valid,
    input logic                         voted_aw_ready,
    input axi_ax_t                      voted_aw,
    input logic                         voted_w_valid,
    input logic                         voted_w_ready,
    input logic                         voted_w_last,
    input logic                         hold_take,
    input logic                         place_beat,
    input logic                         early,
    input logic                         device_aw_valid,
    input logic                         device_aw_ready,
    input logic                         device_aw_held,
    input axi_ax_t                      device_aw,
    input logic                         drain_w_valid,
    input logic                         direct_w_valid,
    input logic                         device_w_valid,
    input logic                         device_w_ready,
    input logic                         egress_b_valid,
    input logic                         egress_b_ready,
    input logic                         egress_b_held,
    input logic    [      AXI_ID_W-1:0] egress_b_id,
    input logic                         merge_b_valid,
    input logic                         merge_b_ready,
    input logic                         merge_b_held,
    input rsp_b_t                       merge_b,
    input logic                         posted_take,
    input logic                         posted_owed
);

  // SHADOW OF THE HELD WRITES
  // One record per write taken into the buffer, oldest first, kept until its B is back.
  typedef struct packed {
    axi_ax_t aw;
    logic    committed;
    logic    placed;
    logic    posted;
    logic    released;
    logic    answered;
  } shadow_t;

  shadow_t shadow[$];
  int unsigned shadow_size;
  int unsigned shadow_committed;
  int unsigned direct_waiting;
  int unsigned direct_waiting_id[AXI_IDS];
  int unsigned release_index;
  int unsigned post_index;
  int unsigned place_index;
  int unsigned answer_index;
  logic release_in_order;
  logic post_in_order;
  logic front_committed;
  logic retire;
  logic held_release;
  logic direct_release;
  logic held_answer;

  assign held_release = device_aw_valid && device_aw_ready && device_aw_held;
  assign direct_release = device_aw_valid && device_aw_ready && !device_aw_held;
  assign held_answer = egress_b_valid && egress_b_ready && egress_b_held;

  always_comb begin
    shadow_size = shadow.size();
    shadow_committed = 0;
    release_index = shadow_size;
    post_index = shadow_size;
    place_index = shadow_size;
    answer_index = shadow_size;
    for (int index = shadow_size - 1; index >= 0; index--) begin
      if (shadow[index].committed) shadow_committed++;
      if (!shadow[index].released) release_index = index;
      if (!shadow[index].posted) post_index = index;
      if (!shadow[index].placed) place_index = index;
      if (shadow[index].released && !shadow[index].answered
          && (shadow[index].aw.id == egress_b_id)) begin
        answer_index = index;
      end
    end
    release_in_order = (release_index < shadow_size) && shadow[release_index].committed
        && shadow[release_index].placed && (shadow[release_index].aw == device_aw);
    post_in_order = (post_index < shadow_size) && shadow[post_index].placed
        && (shadow[post_index].aw.id == merge_b.id);
    front_committed = (shadow_size != 0) && shadow[0].committed;
    retire = (shadow_size != 0) && shadow[0].answered && shadow[0].posted;
  end

  // The buffer frees one answered write a cycle, so the shadow does the same.
  always @(posedge clk) begin
    if (!rst_por_ni) begin
      shadow.delete();
    end else begin
      if (held_release && (release_index < shadow_size)) shadow[release_index].released = 1'b1;
      if (posted_take && (post_index < shadow_size)) shadow[post_index].posted = 1'b1;
      if (place_beat && voted_w_last && (place_index < shadow_size)) begin
        shadow[place_index].placed = 1'b1;
      end
      if (held_answer && (answer_index < shadow_size)) shadow[answer_index].answered = 1'b1;
      if (commit) begin
        foreach (shadow[index]) shadow[index].committed = 1'b1;
      end else if (early && !discard) begin
        foreach (shadow[index]) begin
          if (!shadow[index].committed) begin
            shadow[index].committed = 1'b1;
            break;
          end
        end
      end
      if (hold_take) shadow.push_back('{aw: voted_aw, default: 1'b0});
      if (!rst_ni) begin
        while (shadow.size() != 0
               && (!shadow[shadow.size()-1].committed || !shadow[shadow.size()-1].placed)) begin
          void'(shadow.pop_back());
        end
        foreach (shadow[index]) shadow[index].posted = 1'b1;
      end else if (discard && !commit) begin
        while (shadow.size() != 0 && !shadow[shadow.size()-1].committed) begin
          void'(shadow.pop_back());
        end
      end
      if (retire) void'(shadow.pop_front());
    end
  end

  // Direct device writes still owed a B, counted at the buffer ports
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      direct_waiting <= 0;
      for (int id = 0; id < AXI_IDS; id++) direct_waiting_id[id] <= 0;
    end else begin
      direct_waiting <= direct_waiting + (direct_release ? 1 : 0)
          - ((egress_b_valid && egress_b_ready && !egress_b_held) ? 1 : 0);
      for (int id = 0; id < AXI_IDS; id++) begin
        direct_waiting_id[id] <= direct_waiting_id[id]
            + ((direct_release && device_aw.id == AXI_ID_W'(id)) ? 1 : 0)
            - ((egress_b_valid && egress_b_ready && !egress_b_held && egress_b_id == AXI_ID_W'(id))
               ? 1 : 0);
      end
    end
  end

  // RELEASE ORDER AND KEPT COMMITS
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_por_ni) held_release |-> release_in_order);

  a_held_writes_count :
  assert property (@(posedge clk) disable iff (!rst_por_ni) int'(held_writes) == shadow_size);

  a_commit_kept_by_discard :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      discard && !commit && rst_ni |=> int'(held_writes) + 1 >= int'($past(
      shadow_committed
  )));

  a_commit_kept_by_reset :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !rst_ni |=> int'(held_writes) + 1 >= int'($past(
      shadow_committed
  )));

  a_drained_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni) drained == !front_committed);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni) empty == (shadow_size == 0));

  // POSTED B
  a_posted_in_order :
  assert property (@(posedge clk) disable iff (!rst_por_ni) posted_take |-> post_in_order);

  a_posted_okay :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      posted_take |-> merge_b.resp == RESP_OKAY);

  // The sequencer discards only after the merge is idle, when no posted OKAY is owed.
  a_discard_after_placed :
  assert property (@(posedge clk) disable iff (!rst_por_ni) discard |-> place_index == shadow_size);

  a_discard_after_posted :
  assert property (@(posedge clk) disable iff (!rst_por_ni) discard |-> !posted_owed);

  a_posted_in_reset :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !rst_ni |-> !posted_take);

  a_no_held_b_to_merge :
  assert property (@(posedge clk) disable iff (!rst_por_ni) merge_b_valid |-> !merge_b_held);

  a_held_b_taken :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      egress_b_valid && egress_b_held |-> egress_b_ready);

  // TMR-B WAIT
  a_no_release_while_direct_open :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      device_aw_valid && device_aw_held |-> direct_waiting == 0);

  a_direct_open_count :
  assert property (@(posedge clk) disable iff (!rst_ni) int'(direct_open) == direct_waiting);

  a_direct_waits_for_drain :
  assert property (@(posedge clk) disable iff (!rst_por_ni) direct_release |-> drained);

  a_posted_waits_for_direct :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      posted_take |-> direct_waiting_id[merge_b.id] == 0);

  // TMR PASS-THROUGH
  a_tmr_no_intake :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !dmr |-> !hold_take);

  a_tmr_aw_through :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !dmr && drained && voted_aw_valid && device_aw_ready && !device_aw_held
      |-> voted_aw_ready && device_aw_valid);

  a_w_one_source :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !(drain_w_valid && direct_w_valid));

  a_w_source_valid :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      device_w_valid == (drain_w_valid || direct_w_valid));

  a_place_needs_handshake :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      place_beat |-> voted_w_valid && voted_w_ready);

  // OUTPUT COMMIT
  a_output_commit :
  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> output_commit == $past(
      direct_release || early
  ));

  a_early_only_full :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      early |-> dmr && voted_aw_valid && !voted_aw_ready && drained && !empty);

  // BOUNDS
  a_held_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) held_writes <= HOLD_WRITES);

  a_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) beats_used <= HOLD_BEATS);

  a_direct_open_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) direct_waiting <= MAX_OUTSTANDING);

  // INTAKE
  a_held_intake_fits :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      hold_take |-> voted_aw_valid && voted_aw_ready && dmr);

endmodule

bind cv_hold_buffer cv_hold_buffer_sva u_hold_buffer_sva (
    .clk            (clk),
    .rst_por_ni     (rst_por_ni),
    .rst_ni         (rst_ni),
    .dmr            (lanetime.dmr),
    .commit         (ctl.commit),
    .discard        (ctl.discard),
    .drained        (ctl.drained),
    .empty          (ctl.empty),
    .output_commit  (ctl.output_commit),
    .held_writes    (status.held_writes),
    .direct_open    (u_control.live_q.direct_open),
    .beats_used     (u_control.beats_used[HOLD_BEAT_IDX_W:0]),
    .voted_aw_valid (voted.aw_valid),
    .voted_aw_ready (voted.aw_ready),
    .voted_aw       (u_control.aw_in),
    .voted_w_valid  (voted.w_valid),
    .voted_w_ready  (voted.w_ready),
    .voted_w_last   (u_control.w_last),
    .hold_take      (u_control.hold_take),
    .place_beat     (u_control.w_place),
    .early          (u_control.early),
    .device_aw_valid(device.aw_valid),
    .device_aw_ready(device.aw_ready),
    .device_aw_held (device.aw_held),
    .device_aw      (device.aw_copy[0]),
    .drain_w_valid  (drain_w_valid),
    .direct_w_valid (u_control.direct_w_valid),
    .device_w_valid (device.w_valid),
    .device_w_ready (device.w_ready),
    .egress_b_valid (egress_rsp.b_valid),
    .egress_b_ready (egress_rsp.b_ready),
    .egress_b_held  (egress_rsp.b_held),
    .egress_b_id    (egress_rsp.b.id),
    .merge_b_valid  (merge_rsp.b_valid),
    .merge_b_ready  (merge_rsp.b_ready),
    .merge_b_held   (merge_rsp.b_held),
    .merge_b        (merge_rsp.b),
    .posted_take    (u_control.posted_take),
    .posted_owed    (u_control.ring_q.posted != u_control.ring_q.placed)
);
