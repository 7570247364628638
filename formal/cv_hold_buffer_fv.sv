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
      assume (u_hold.u_control.ring_q.placed == u_hold.u_control.ring_q.tail && u_hold.u_control.ring_q.posted == u_hold.u_control.ring_q.tail);
    end
  end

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

  // WATCHED WRITE
  cv_hold_release_sva u_release (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .watch          (watch),
      .watch_beat     (watch_beat),
      .commit         (commit),
      .discard        (discard),
      .early          (u_hold.u_control.early),
      .head           (u_hold.u_control.ring_q.head),
      .aw_issue       (u_hold.u_control.ring_q.aw_issue),
      .commit_ptr     (u_hold.u_control.ring_q.commit),
      .placed         (u_hold.u_control.ring_q.placed),
      .tail           (u_hold.u_control.ring_q.tail),
      .hold_take      (u_hold.u_control.hold_take),
      .voted_aw       (u_hold.u_control.aw_in),
      .place_beat     (u_hold.u_control.w_place),
      .voted_w        (u_hold.u_beats.write_beat),
      .device_aw_valid(device.aw_valid),
      .device_aw_ready(device.aw_ready),
      .device_aw_held (device.aw_held),
      .device_aw      (device.aw_copy),
      .drain_w_valid  (u_hold.drain_w_valid),
      .device_w_valid (device.w_valid),
      .device_w_ready (device.w_ready),
      .device_w       (device.w_copy),
      .beat_clean     (1'b1),
      .serviced       (device.aw_ready && device.w_ready && u_hold.u_control.live_q.direct_open == '0)
  );

  // STRENGTHENING INVARIANTS
  // They tie the watched write's flags to the ring pointers and the W steering, so that
  // k-induction proves the AW properties. The invariants of the ring, the steering and the parts
  // kept in step are those of the bench checker bound to the buffer (cv_hold_parts_sva).
  localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1;
  localparam int unsigned OPEN_W = PTR_W + 1;

  logic [PTR_W-1:0] slot_age;
  logic watched_in_ring;

  assign slot_age = u_release.slot_q - u_hold.u_control.ring_q.head;
  assign watched_in_ring = u_release.watching_q && u_release.present;

  watched_sent_at_most_once :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !u_release.watching_q || u_release.aw_sent_q <= 2'd1);

  watched_waiting_turn :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q == '0) || (slot_age >= u_hold.u_control.issued_age
      && u_release.aw_ahead_q == PTR_W'(u_release.slot_q - u_hold.u_control.ring_q.aw_issue)));

  watched_sent_flags :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q != '0) || (slot_age < u_hold.u_control.issued_age
      && u_release.committed_q && u_release.placed_q));

  watched_commit_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || u_release.committed_q == (slot_age < u_hold.u_control.commit_age));

  watched_place_flag :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || (u_release.placed_q == (slot_age < u_hold.u_control.placed_age)
      && (u_release.placed_q
      || u_release.place_ahead_q == PTR_W'(u_release.slot_q - u_hold.u_control.ring_q.placed))));

  // AW of the watched write's slot, from the slot table and the payload table
  logic [HOLD_WRITE_IDX_W-1:0] watched_index;
  axi_ax_t slot_aw;

  assign watched_index = u_release.slot_q[HOLD_WRITE_IDX_W-1:0];

  always_comb begin
    slot_aw.id = u_hold.u_control.u_entries.entry_q[watched_index].id;
    slot_aw.addr = u_hold.u_payload.payload_q[watched_index].addr;
    slot_aw.len = u_hold.u_control.u_entries.entry_q[watched_index].len;
    slot_aw.size = u_hold.u_payload.payload_q[watched_index].size;
    slot_aw.burst = u_hold.u_payload.payload_q[watched_index].burst;
    slot_aw.lock = u_hold.u_payload.payload_q[watched_index].lock;
    slot_aw.cache = u_hold.u_payload.payload_q[watched_index].cache;
    slot_aw.prot = u_hold.u_payload.payload_q[watched_index].prot;
    slot_aw.qos = u_hold.u_payload.payload_q[watched_index].qos;
  end

  watched_entry_kept :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || slot_aw == u_release.aw_q);

  // W side
  localparam int unsigned SLOTS = 3;  // output queue slots of the beat store

  logic [PTR_W-1:0] answered_age;
  logic [PTR_W-1:0] done_age;
  logic [PTR_W-1:0] read_age;
  logic [2:0] lasts_in_flight;  // last beats read from the store and not yet sent
  logic newest_not_last;  // the newest beat in flight is not the last of its write
  logic prefix_ok;
  logic ids_ok;
  logic lens_ok;

  assign answered_age = PTR_W'(answered_q) - u_hold.u_control.ring_q.head;
  assign done_age = PTR_W'(done_q) - u_hold.u_control.ring_q.head;
  assign read_age = u_hold.u_control.ring_q.w_read - u_hold.u_control.ring_q.head;

  always_comb begin
    logic [1:0] newest;
    lasts_in_flight = 3'(u_hold.u_beats.state_q.reading && u_hold.u_beats.state_q.reading_last);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot < u_hold.u_beats.state_q.count
          && u_hold.u_beats.state_q.last[(u_hold.u_beats.state_q.head + slot) % SLOTS]) begin
        lasts_in_flight = lasts_in_flight + 1'b1;
      end
    end
    newest = 2'((u_hold.u_beats.state_q.tail + SLOTS - 1) % SLOTS);
    newest_not_last = u_hold.u_beats.state_q.reading ? !u_hold.u_beats.state_q.reading_last
        : (u_hold.u_beats.state_q.count != '0 && !u_hold.u_beats.state_q.last[newest]);
  end

  always_comb begin
    logic [HOLD_WRITE_IDX_W-1:0] index;
    prefix_ok = 1'b1;
    ids_ok = 1'b1;
    lens_ok = 1'b1;
    for (int unsigned offset = 0; offset < HOLD_WRITES; offset++) begin
      index = HOLD_WRITE_IDX_W'(u_hold.u_control.ring_q.head + PTR_W'(offset));
      if (PTR_W'(offset) < u_hold.u_control.tail_age) begin
        prefix_ok &= (u_hold.u_control.u_entries.entry_q[index].b_done == (PTR_W'(offset) < answered_age));
        lens_ok &= (u_hold.u_control.u_entries.entry_q[index].len == len_q);
      end
      index = HOLD_WRITE_IDX_W'(u_hold.u_control.ring_q.head + answered_age + PTR_W'(offset));
      if (PTR_W'(offset) < u_hold.u_control.issued_age - answered_age) begin
        ids_ok &= (sent_id_q[BURST_IDX_W'(answered_q + (BURST_IDX_W + 1)'(offset))]
            == u_hold.u_control.u_entries.entry_q[index].id);
      end
    end
  end

  sent_counts_issued :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      PTR_W'(sent_q) == u_hold.u_control.ring_q.aw_issue && u_release.bursts_open_q == sent_q - done_q
      && sent_q - done_q <= (BURST_IDX_W + 1)'(HOLD_WRITES)
      && done_q - answered_q <= (BURST_IDX_W + 1)'(HOLD_WRITES));

  sent_counts_read :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      PTR_W'(done_q) + PTR_W'(lasts_in_flight) == u_hold.u_control.ring_q.w_read
      && answered_age <= done_age && done_age <= read_age && read_age <= u_hold.u_control.issued_age);

  answered_prefix :
  assert property (@(posedge clk) disable iff (!rst_por_ni) prefix_ok && ids_ok && lens_ok);

  beat_queue_count :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      u_hold.u_control.credits_q
      == u_hold.u_beats.state_q.count + 2'(u_hold.u_beats.state_q.reading)
      && 3'(u_hold.u_beats.state_q.count) + 3'(u_hold.u_beats.state_q.reading) <= 3'(SLOTS)
      && u_hold.u_beats.state_q.head < 2'(SLOTS) && u_hold.u_beats.state_q.tail < 2'(SLOTS)
      && 32'(u_hold.u_beats.state_q.tail)
      == (32'(u_hold.u_beats.state_q.head) + 32'(u_hold.u_beats.state_q.count)) % SLOTS);

  beat_read_started :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      u_hold.u_control.ring_q.read_beat <= len_q && (!newest_not_last || u_hold.u_control.ring_q.read_beat != '0)
      && (u_hold.u_control.ring_q.read_beat == '0 || read_age < u_hold.u_control.issued_age));

  // Beats of the watched write on the device port
  localparam int unsigned BEAT_W = AXI_LEN_W + 1;

  logic [2:0] in_flight;
  logic [2:0] to_first_last;  // beats in flight up to and including the first last beat

  always_comb begin
    logic found;
    in_flight = 3'(u_hold.u_beats.state_q.count) + 3'(u_hold.u_beats.state_q.reading);
    to_first_last = '0;
    found = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (!found && slot < u_hold.u_beats.state_q.count) begin
        to_first_last = to_first_last + 1'b1;
        found = u_hold.u_beats.state_q.last[(u_hold.u_beats.state_q.head + slot) % SLOTS];
      end
    end
    if (!found && u_hold.u_beats.state_q.reading) begin
      to_first_last = to_first_last + 1'b1;
    end
  end

  // Beats in flight, oldest first, are the rest of one burst, whole bursts, and the first
  // read_beat beats of the burst being read.
  logic shape_ok;

  always_comb begin
    logic is_last;
    logic found;
    logic [2:0] since;  // beats after the latest last beat
    shape_ok = 1'b1;
    found = 1'b0;
    since = '0;
    for (int unsigned position = 0; position <= SLOTS; position++) begin
      if (position < 32'(in_flight)) begin
        is_last = (position < 32'(u_hold.u_beats.state_q.count))
            ? u_hold.u_beats.state_q.last[(u_hold.u_beats.state_q.head + position) % SLOTS]
            : u_hold.u_beats.state_q.reading_last;
        since = since + 1'b1;
        if (found) begin
          shape_ok &= (is_last == (since == 3'(len_q) + 1'b1));
        end else if (is_last) begin
          shape_ok &= (since <= 3'(len_q) + 1'b1);
        end
        if (is_last) begin
          found = 1'b1;
          since = '0;
        end
      end
    end
    shape_ok &= found ? (since == 3'(u_hold.u_control.ring_q.read_beat))
        : (since <= 3'(u_hold.u_control.ring_q.read_beat));
  end

  beats_in_bursts :
  assert property (@(posedge clk) disable iff (!rst_por_ni) shape_ok);

  watched_burst_turn :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q != '0)
      || (u_release.beats_done_q == (slot_age < done_age) && (u_release.beats_done_q
      || (slot_age >= done_age && u_release.w_ahead_q == OPEN_W'(slot_age - done_age)))));

  watched_no_beats_before_aw :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(u_release.watching_q && u_release.aw_sent_q == '0)
      || (!u_release.beats_done_q && u_release.sent_beats_q == '0));

  watched_beats_sent :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.aw_sent_q != '0 && !u_release.beats_done_q)
      || (slot_age != done_age ? u_release.sent_beats_q == '0
      : (read_age == slot_age
      ? u_release.sent_beats_q + BEAT_W'(in_flight) == BEAT_W'(u_hold.u_control.ring_q.read_beat)
      : u_release.sent_beats_q + BEAT_W'(to_first_last) == BEAT_W'(len_q) + 1'b1)));

  // Beat store contents
  localparam int unsigned BEAT_PTR_W = HOLD_BEAT_IDX_W + 1;

  typedef logic [BEAT_PTR_W-1:0] beat_ptr_t;

  beat_ptr_t burst_beats;
  beat_ptr_t read_base;  // first beat of the write being read
  beat_ptr_t place_rel;
  beat_ptr_t alloc_rel;
  beat_ptr_t partial;  // beats placed of the write being placed
  beat_ptr_t chosen;  // the watched write's compared beat
  logic first_beats_ok;
  logic steer_head_held;
  logic chosen_check;

  assign burst_beats = BEAT_PTR_W'(len_q) + 1'b1;
  assign read_base = u_hold.u_control.ring_q.beat_read - BEAT_PTR_W'(u_hold.u_control.ring_q.read_beat);
  assign place_rel = u_hold.u_control.ring_q.beat_place - u_hold.u_control.ring_q.beat_read;
  assign alloc_rel = u_hold.u_control.ring_q.beat_alloc - u_hold.u_control.ring_q.beat_read;
  assign partial = u_hold.u_control.ring_q.beat_place - read_base
      - BEAT_PTR_W'(u_hold.u_control.placed_age - read_age) * burst_beats;
  assign steer_head_held = u_hold.u_control.live_q.count != '0 && u_hold.u_control.live_q.held[u_hold.u_control.live_q.read_ptr];
  assign chosen = u_hold.u_control.u_entries.entry_q[watched_index].first_beat
      + BEAT_PTR_W'(u_release.beat_sel_q);

  always_comb begin
    logic [HOLD_WRITE_IDX_W-1:0] index;
    first_beats_ok = 1'b1;
    for (int unsigned offset = 0; offset < HOLD_WRITES; offset++) begin
      index = HOLD_WRITE_IDX_W'(u_hold.u_control.ring_q.head + PTR_W'(offset));
      if (PTR_W'(offset) < u_hold.u_control.tail_age) begin
        first_beats_ok &= (u_hold.u_control.u_entries.entry_q[index].first_beat
            == read_base + BEAT_PTR_W'(PTR_W'(offset) - read_age) * burst_beats);
      end
    end
  end

  logic chosen_read;
  logic chosen_unsent;

  assign chosen_read = slot_age < read_age || (slot_age == read_age
      && BEAT_W'(u_hold.u_control.ring_q.read_beat) > BEAT_W'(u_release.beat_sel_q));
  assign chosen_unsent = !u_release.beats_done_q && (u_release.aw_sent_q == '0
      || slot_age != done_age || u_release.sent_beats_q <= BEAT_W'(u_release.beat_sel_q));

  always_comb begin
    int unsigned position;
    position = 32'(in_flight) - 32'(beat_ptr_t'(u_hold.u_control.ring_q.beat_read - chosen));
    if (!chosen_read) begin
      chosen_check = u_hold.u_beats.u_ram.mem[chosen[HOLD_BEAT_IDX_W-1:0]]
          [$bits(ecc_check_t)+ECC_DATA_W-1:ECC_DATA_W] == u_release.beat_q.check;
    end else if (position < 32'(u_hold.u_beats.state_q.count)) begin
      chosen_check = u_hold.u_beats.slot_q[(u_hold.u_beats.state_q.head + position) % SLOTS]
          .word.check == u_release.beat_q.check;
    end else begin
      chosen_check = u_hold.u_beats.u_ram.rdata_q[$bits(ecc_check_t)+ECC_DATA_W-1:ECC_DATA_W]
          == u_release.beat_q.check;
    end
  end

  // Beats allocated and placed but not read, counted without wrap
  int unsigned unread_alloc;
  int unsigned unread_placed;

  assign unread_alloc = 32'(PTR_W'(u_hold.u_control.tail_age - read_age)) * (32'(len_q) + 1)
      - 32'(u_hold.u_control.ring_q.read_beat);
  assign unread_placed = 32'(PTR_W'(u_hold.u_control.placed_age - read_age)) * (32'(len_q) + 1)
      + 32'(partial) - 32'(u_hold.u_control.ring_q.read_beat);

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      unread_placed <= unread_alloc && unread_alloc <= HOLD_BEATS && first_beats_ok
      && alloc_rel == BEAT_PTR_W'(unread_alloc) && place_rel == BEAT_PTR_W'(unread_placed));

  beats_placed_in_turn :
  assert property (@(posedge clk) disable iff (!rst_por_ni) beat_q <= len_q
      && (u_hold.u_control.live_q.count != '0 || beat_q == '0) && (steer_head_held ? (partial == BEAT_PTR_W'(beat_q) && u_hold.u_control.placed_age != u_hold.u_control.tail_age)
      : partial == '0));

  watched_beats_placed :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !watched_in_ring || ((slot_age < u_hold.u_control.placed_age
      ? u_release.placed_beats_q == BEAT_W'(len_q) + 1'b1
      : slot_age == u_hold.u_control.placed_age ? u_release.placed_beats_q == BEAT_W'(partial)
      : u_release.placed_beats_q == '0)
      && u_release.beat_kept_q == (u_release.placed_beats_q > BEAT_W'(u_release.beat_sel_q))
      && (!u_release.beat_kept_q || u_release.beat_q.last == (u_release.beat_sel_q == len_q))));

  watched_beat_stored :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watched_in_ring && u_release.beat_kept_q && chosen_unsent) || chosen_check);

  watched_aw_wait :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(u_release.watching_q && u_release.aw_sent_q == '0) || (u_release.aw_due
      ? 32'(u_release.aw_wait_q) + 32'(u_release.aw_ahead_q) < HOLD_WRITES
      : u_release.aw_wait_q == '0));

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
      && u_hold.u_control.ring_q.tail[HOLD_WRITE_IDX_W] && u_hold.u_control.ring_q.head != u_hold.u_control.ring_q.tail);

  watched_aw_waits_longest :
  cover property (@(posedge clk) disable iff (!rst_por_ni) u_release.aw_due
      && u_release.aw_wait_q == (PTR_W + 1)'(HOLD_WRITES - 1));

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
