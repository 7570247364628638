// Formal harness of the DMR hold buffer, watching one held write.
module cv_hold_buffer_fv
  import cv_pkg::*;
#(
    parameter int unsigned MAX_LEN = 3  // every write has the same length, at most this
) (
    input logic                       clk,
    input logic                       rst_por_ni,
    input logic                       rst_ni,
    input logic                       watch,
    input logic       [AXI_LEN_W-1:0] watch_beat,
    input logic                       dmr,
    input logic                       commit,
    input logic                       discard,
    input logic                       aw_valid,
    input logic       [ AXI_ID_W-1:0] aw_id,
    input logic                       aw_addr,
    input logic                       w_valid,
    input logic                       w_check,
    input logic                       ar_valid,
    input axi_ax_t                    ar,
    input logic                       device_aw_ready,
    input logic                       device_w_ready,
    input logic                       device_ar_ready,
    input logic                       b_valid,
    input logic                       b_held,
    input rsp_b_t                     b,
    input logic                       merge_b_ready,
    input logic                       merge_r_ready,
    input logic                       merge_r_next_ready
);

  localparam int unsigned BURSTS = 2 * HOLD_WRITES;
  localparam int unsigned BURST_IDX_W = $clog2(BURSTS);

  logic first_cycle = 1'b1;
  logic [AXI_LEN_W-1:0] len_q;  // never written, so a free constant
  logic [AXI_LEN_W-1:0] beat_q;
  axi_ax_t aw;
  axi_w_t w_beat;
  logic held_aw_out;
  logic held_last_out;
  logic held_b;
  logic [BURST_IDX_W:0] sent_q;  // held AWs sent
  logic [BURST_IDX_W:0] done_q;  // held bursts whose last beat left
  logic [BURST_IDX_W:0] answered_q;  // held B responses
  logic [BURSTS-1:0][AXI_ID_W-1:0] sent_id_q;
  logic tmr_corrected;

  cv_lanetime_if lanetime ();
  cv_hold_ctl_if hold_ctl ();
  cv_req_if voted ();
  cv_req_if device ();
  cv_egress_rsp_if egress_rsp ();
  cv_egress_rsp_if merge_rsp ();
  cv_status_if status ();
  cv_event_if #(.SLOTS(1)) events ();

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

  // LANE SIDE
  // The voter hands over three equal copies. Every write has the length len_q and every W burst
  // has len_q + 1 beats. The buffer only carries the other AW fields, the data and the strobes, so
  // they are narrowed to the ID, one address bit and one check bit. One free bit is enough to tell
  // a misplaced write or beat, because the solver can give it a value that differs from the
  // watched one.
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (voted.w_valid && voted.w_ready) begin
      beat_q <= (beat_q == len_q) ? '0 : beat_q + 1'b1;
    end
  end

  assign w_beat = '{check: ECC_CHECK_W'(w_check), data: '0, strb: '0, last: (beat_q == len_q)};

  always_comb begin
    aw = '0;
    aw.id = aw_id;
    aw.addr = AXI_ADDR_W'(aw_addr);
    aw.len = len_q;
  end

  // A rollback discards only after its drain step, when every held write is wholly placed and its
  // posted OKAY has gone.
  always_comb begin
    if (discard) begin
      assume (u_hold.ring_q.placed == u_hold.ring_q.tail && u_hold.ring_q.posted == u_hold.ring_q.tail);
    end
  end

  assign lanetime.offset = '0;
  assign lanetime.skew = '0;
  assign lanetime.vote_mask = '1;
  assign lanetime.running = 1'b1;
  assign lanetime.grant_enable = 1'b1;
  assign lanetime.dmr = dmr;
  assign lanetime.restart = 1'b0;
  assign hold_ctl.commit = commit;
  assign hold_ctl.discard = discard;

  assign voted.aw_valid = aw_valid;
  assign voted.aw_copy = {LANES{aw}};
  assign voted.aw_held = 1'b0;
  assign voted.w_valid = w_valid;
  assign voted.w_copy = {LANES{w_beat}};
  assign voted.ar_valid = ar_valid;
  assign voted.ar_copy = {LANES{ar}};

  // DEVICE SIDE
  // B responses of held writes come in the order the writes were sent, each after its last beat.
  assign device.aw_ready = device_aw_ready;
  assign device.w_ready = device_w_ready;
  assign device.ar_ready = device_ar_ready;

  assign held_aw_out = device.aw_valid && device.aw_ready && device.aw_held;
  assign held_last_out = device.w_valid && device.w_ready && u_hold.drain_w_valid
      && device.w_copy[0].last;
  assign held_b = b_valid && b_held;

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      sent_q <= '0;
      done_q <= '0;
      answered_q <= '0;
      sent_id_q <= '0;
    end else begin
      if (held_aw_out) begin
        sent_id_q[sent_q[BURST_IDX_W-1:0]] <= device.aw_copy[0].id;
      end
      sent_q <= sent_q + (BURST_IDX_W + 1)'(held_aw_out);
      done_q <= done_q + (BURST_IDX_W + 1)'(held_last_out);
      answered_q <= answered_q + (BURST_IDX_W + 1)'(held_b);
    end
  end

  always_comb begin
    if (held_b) begin
      assume (done_q != answered_q && b.id == sent_id_q[answered_q[BURST_IDX_W-1:0]]);
    end
  end

  assign egress_rsp.b_valid = b_valid;
  assign egress_rsp.b_held = b_held;
  assign egress_rsp.b = b;
  assign egress_rsp.r_valid = 1'b0;
  assign egress_rsp.r = '0;
  assign egress_rsp.r_next_valid = 1'b0;
  assign egress_rsp.r_next = '0;
  assign merge_rsp.b_ready = merge_b_ready;
  assign merge_rsp.r_ready = merge_r_ready;
  assign merge_rsp.r_next_ready = merge_r_next_ready;

  cv_hold_buffer u_hold (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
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

  // WATCHED WRITE
  cv_hold_release_sva u_release (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .watch          (watch),
      .watch_beat     (watch_beat),
      .commit         (commit),
      .discard        (discard),
      .early          (u_hold.early),
      .head           (u_hold.ring_q.head),
      .aw_issue       (u_hold.ring_q.aw_issue),
      .commit_ptr     (u_hold.ring_q.commit),
      .placed         (u_hold.ring_q.placed),
      .tail           (u_hold.ring_q.tail),
      .hold_take      (u_hold.hold_take),
      .voted_aw       (u_hold.aw_in),
      .place_beat     (u_hold.w_place),
      .voted_w        (u_hold.w_in),
      .device_aw_valid(device.aw_valid),
      .device_aw_ready(device.aw_ready),
      .device_aw_held (device.aw_held),
      .device_aw      (device.aw_copy),
      .drain_w_valid  (u_hold.drain_w_valid),
      .device_w_valid (device.w_valid),
      .device_w_ready (device.w_ready),
      .device_w       (device.w_copy),
      .beat_clean     (1'b1),
      .serviced       (device.aw_ready && device.w_ready && u_hold.live_q.direct_open == '0)
  );

  // STRENGTHENING INVARIANTS
  // They tie the ring pointers, the W steering and the watched write's flags together, so that
  // k-induction proves the AW properties. They are proof aids and are not in the bench checkers.
  localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1;
  localparam int unsigned STEER_DEPTH = MAX_OUTSTANDING;
  localparam int unsigned STEER_PTR_W = $clog2(STEER_DEPTH);

  logic [PTR_W-1:0] slot_age;
  logic [PTR_W:0] held_pending;  // held writes in the steering queue
  logic watched_in_ring;

  assign slot_age = u_release.slot_q - u_hold.ring_q.head;
  assign watched_in_ring = u_release.watching_q && u_release.present;

  always_comb begin
    held_pending = '0;
    for (int unsigned entry = 0; entry < STEER_DEPTH; entry++) begin
      if (entry < u_hold.live_q.count
          && u_hold.live_q.held[STEER_PTR_W'(u_hold.live_q.read_ptr + STEER_PTR_W'(entry))]) begin
        held_pending = held_pending + 1'b1;
      end
    end
  end

  ring_in_age_order :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      u_hold.tail_age <= PTR_W'(HOLD_WRITES) && u_hold.commit_age <= u_hold.tail_age
      && u_hold.issued_age <= u_hold.commit_age && u_hold.issued_age <= u_hold.placed_age
      && u_hold.placed_age <= u_hold.tail_age && u_hold.posted_age <= u_hold.placed_age);

  steering_count :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      u_hold.live_q.count <= (STEER_PTR_W + 1)'(STEER_DEPTH)
      && STEER_PTR_W'(u_hold.live_q.write_ptr - u_hold.live_q.read_ptr)
      == STEER_PTR_W'(u_hold.live_q.count));

  steering_holds_unplaced :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      held_pending == (PTR_W + 1)'(u_hold.tail_age - u_hold.placed_age));

  watched_sent_at_most_once :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !u_release.watching_q || u_release.aw_sent_q <= 2'd1);

  watched_waiting_turn :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q == '0) || (slot_age >= u_hold.issued_age
      && u_release.aw_ahead_q == PTR_W'(u_release.slot_q - u_hold.ring_q.aw_issue)));

  watched_sent_flags :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q != '0) || (slot_age < u_hold.issued_age
      && u_release.committed_q && u_release.placed_q));

  watched_commit_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || u_release.committed_q == (slot_age < u_hold.commit_age));

  watched_place_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || (u_release.placed_q == (slot_age < u_hold.placed_age)
      && (u_release.placed_q
      || u_release.place_ahead_q == PTR_W'(u_release.slot_q - u_hold.ring_q.placed))));

  watched_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring
      || u_hold.entry_q[u_release.slot_q[HOLD_WRITE_IDX_W-1:0]].aw == u_release.aw_q);

  // REACH
  // Shows that the bounded depth holds a watched write's whole life and the cases around it.
  watched_write_freed :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.watching_q && !u_release.present
      && u_release.aw_sent_q == 2'd1 && u_release.beats_done_q);

  watched_beat_compared :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.own_w_out && u_release.beat_kept_q
      && u_release.sent_beats_q == (AXI_LEN_W + 1)'(u_release.beat_sel_q) && len_q != '0);

  watched_behind_older_write_after_wrap :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.start
      && u_hold.ring_q.tail[HOLD_WRITE_IDX_W] && u_hold.ring_q.head != u_hold.ring_q.tail);

  watched_behind_open_burst :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.is_watched_aw && u_release.bursts_open_q != '0);

  committed_write_through_reset :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.watching_q && u_release.committed_q
      && u_release.placed_q && u_release.aw_sent_q == '0 && rst_por_ni && !rst_ni);

  committed_write_through_discard :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.watching_q && u_release.committed_q && discard
      && rst_ni && !commit);

  uncommitted_write_dropped :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.dropped);

endmodule
