// Single release of one watched held write, in a form both Verilator and SymbiYosys take.
module cv_hold_release_sva
  import cv_pkg::*;
#(
    // Serviced cycles a committed, wholly placed write may wait until its last beat has left. The
    // bound covers the older AWs and beats ahead of it, its own beats, one placement of a newer
    // beat per beat read out, and the read pipeline.
    parameter int unsigned RELEASE_BOUND = 3 * HOLD_BEATS + HOLD_WRITES + 8,
    localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1,
    localparam int unsigned BEAT_W = AXI_LEN_W + 1,
    localparam int unsigned OPEN_W = PTR_W + 1
) (
    input logic                    clk,
    input logic                    rst_por_ni,
    input logic                    rst_ni,
    input logic                    watch,            // watch the next held write
    input logic    [AXI_LEN_W-1:0] watch_beat,       // beat of it whose data is compared
    input logic                    commit,
    input logic                    discard,
    input logic                    early,
    input logic    [    PTR_W-1:0] head,
    input logic    [    PTR_W-1:0] aw_issue,
    input logic    [    PTR_W-1:0] commit_ptr,
    input logic    [    PTR_W-1:0] placed,
    input logic    [    PTR_W-1:0] tail,
    input logic                    hold_take,
    input axi_ax_t                 voted_aw,
    input logic                    place_beat,
    input axi_w_t                  voted_w,
    input logic                    device_aw_valid,
    input logic                    device_aw_ready,
    input logic                    device_aw_held,
    input axi_ax_t [    LANES-1:0] device_aw,
    input logic                    drain_w_valid,
    input logic                    device_w_valid,
    input logic                    device_w_ready,
    input axi_w_t  [    LANES-1:0] device_w,
    input logic                    beat_clean,       // the beat left the store uncorrected
    input logic                    serviced          // device takes AW and W, no direct B owed
);

  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 2);

  // The watched write is found on the device port by counting, from its intake, the held AWs and
  // held bursts that must leave ahead of it. The ring pointers are read at intake, to tell a
  // dropped write from a released one, and to catch a second AW from the same slot.

  logic held_aw_out;
  logic held_w_out;
  logic held_last_out;
  logic [OPEN_W-1:0] bursts_open_q;  // held AWs sent whose last beat has not left

  logic watching_q;
  logic [PTR_W-1:0] slot_q;
  axi_ax_t aw_q;
  logic [AXI_LEN_W-1:0] beat_sel_q;
  logic committed_q;
  logic placed_q;
  logic [PTR_W-1:0] aw_ahead_q;
  logic [PTR_W-1:0] place_ahead_q;
  logic [BEAT_W-1:0] placed_beats_q;
  logic beat_kept_q;
  axi_w_t beat_q;
  logic [1:0] aw_sent_q;
  logic [OPEN_W-1:0] w_ahead_q;
  logic [BEAT_W-1:0] sent_beats_q;
  logic beats_done_q;
  logic [WAIT_W-1:0] wait_q;  // serviced cycles since committed and wholly placed
  logic [OPEN_W-1:0] aw_wait_q;  // the same, until its AW has left

  logic start;
  logic due;
  logic aw_due;
  logic present;
  logic is_watched_aw;
  logic own_place;
  logic own_w_out;
  logic dropped;
  logic again;

  assign held_aw_out = device_aw_valid && device_aw_ready && device_aw_held;
  assign held_w_out = device_w_valid && device_w_ready && drain_w_valid;
  assign held_last_out = held_w_out && device_w[0].last;

  // A write is in the ring while its slot lies between head and tail.
  assign present = (PTR_W'(slot_q - head) < PTR_W'(tail - head));
  assign start = !watching_q && watch && hold_take;
  assign is_watched_aw = watching_q && held_aw_out && (aw_ahead_q == '0) && (aw_sent_q == '0);
  assign again = watching_q && held_aw_out && (aw_sent_q != '0) && (aw_issue == slot_q);
  assign own_place = watching_q && place_beat && (place_ahead_q == '0) && !placed_q;
  assign own_w_out = watching_q && held_w_out && (aw_sent_q != '0) && (w_ahead_q == '0)
      && !beats_done_q;
  assign dropped = watching_q && !present && (aw_sent_q == '0);
  assign due = watching_q && committed_q && placed_q && !beats_done_q;
  assign aw_due = due && (aw_sent_q == '0);

  // HELD BURSTS ON THE DEVICE PORT
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      bursts_open_q <= '0;
    end else begin
      bursts_open_q <= bursts_open_q + OPEN_W'(held_aw_out) - OPEN_W'(held_last_out);
    end
  end

  // WATCHED WRITE
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      watching_q <= 1'b0;
      slot_q <= '0;
      aw_q <= '0;
      beat_sel_q <= '0;
      committed_q <= 1'b0;
      placed_q <= 1'b0;
      aw_ahead_q <= '0;
      place_ahead_q <= '0;
      placed_beats_q <= '0;
      beat_kept_q <= 1'b0;
      beat_q <= '0;
      aw_sent_q <= '0;
      w_ahead_q <= '0;
      sent_beats_q <= '0;
      beats_done_q <= 1'b0;
    end else if (start) begin
      watching_q <= 1'b1;
      slot_q <= tail;
      aw_q <= voted_aw;
      beat_sel_q <= watch_beat;
      committed_q <= 1'b0;
      placed_q <= 1'b0;
      aw_ahead_q <= PTR_W'(tail - aw_issue) - PTR_W'(held_aw_out);
      place_ahead_q <= PTR_W'(tail - placed) - PTR_W'(place_beat && voted_w.last);
      placed_beats_q <= '0;
      beat_kept_q <= 1'b0;
      beat_q <= '0;
      aw_sent_q <= '0;
      w_ahead_q <= '0;
      sent_beats_q <= '0;
      beats_done_q <= 1'b0;
    end else if (watching_q) begin
      // Commit, or early release as the oldest uncommitted write. A supervisor reset in the same
      // cycle wins over both.
      if (rst_ni && (commit || (early && !discard && commit_ptr == slot_q))) begin
        committed_q <= 1'b1;
      end

      // Intake of the write's own beats
      if (place_beat && voted_w.last && place_ahead_q != '0) begin
        place_ahead_q <= place_ahead_q - 1'b1;
      end
      if (own_place) begin
        placed_beats_q <= placed_beats_q + 1'b1;
        if (placed_beats_q == BEAT_W'(beat_sel_q)) begin
          beat_kept_q <= 1'b1;
          beat_q <= voted_w;
        end
        if (voted_w.last) begin
          placed_q <= 1'b1;
        end
      end

      // Release of its AW behind the older ones
      if (held_aw_out && aw_ahead_q != '0) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
      if (is_watched_aw || again) begin
        aw_sent_q <= 2'd1 + 2'(again);
      end
      if (is_watched_aw) begin
        w_ahead_q <= bursts_open_q - OPEN_W'(held_last_out);
      end

      // Its beats behind the bursts of the older AWs
      if (held_last_out && (aw_sent_q != '0) && (w_ahead_q != '0)) begin
        w_ahead_q <= w_ahead_q - 1'b1;
      end
      if (own_w_out) begin
        sent_beats_q <= sent_beats_q + 1'b1;
        if (device_w[0].last) begin
          beats_done_q <= 1'b1;
        end
      end

      // Freed after its B, or dropped
      if (!present && (aw_sent_q != '0 || dropped)) begin
        watching_q <= 1'b0;
      end
    end
  end

  // RELEASE IN BOUND
  always_ff @(posedge clk) begin
    if (!rst_por_ni || start) begin
      wait_q <= '0;
    end else if (due && serviced && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_por_ni || start) begin
      aw_wait_q <= '0;
    end else if (aw_due && serviced && aw_wait_q != '1) begin
      aw_wait_q <= aw_wait_q + 1'b1;
    end
  end

  // AW
  watched_aw_once :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !again);

  watched_aw_in_turn :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watching_q && held_aw_out && aw_sent_q == '0) || ((aw_ahead_q == '0) == (aw_issue == slot_q)));

  watched_aw_intact :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !is_watched_aw || (device_aw[0] == aw_q && device_aw[1] == aw_q && device_aw[2] == aw_q));

  watched_aw_committed :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !is_watched_aw || (committed_q && placed_q));

  // W
  watched_w_once_each :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !own_w_out || (sent_beats_q <= BEAT_W'(aw_q.len)
      && device_w[0].last == (sent_beats_q == BEAT_W'(aw_q.len))));

  // The lane check bits pass the store unchanged, so they tell one beat from another without the
  // decoder. A beat the store had to correct may differ in them and is not compared.
  watched_w_intact :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(own_w_out && beat_kept_q && beat_clean && sent_beats_q == BEAT_W'(beat_sel_q)) ||
      (device_w[0].check == beat_q.check && device_w[0].last == beat_q.last &&
       device_w[1] == device_w[0] && device_w[2] == device_w[0]));

  watched_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watching_q && held_w_out && aw_sent_q == '0) || bursts_open_q != '0);

  // KEPT
  // A supervisor reset may drop a committed write whose beats are not all placed.
  committed_write_kept :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !dropped || !(committed_q && placed_q));

  freed_after_beats :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !(watching_q && !present && aw_sent_q != '0) || beats_done_q);

  // Held AWs leave in order, one per serviced cycle, and at most HOLD_WRITES - 1 are ahead.
  watched_aw_released_in_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !aw_due || aw_wait_q < OPEN_W'(HOLD_WRITES));

  watched_released_in_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      !due || wait_q <= WAIT_W'(RELEASE_BOUND));

endmodule

`ifndef FORMAL
bind cv_hold_buffer cv_hold_release_sva u_cv_hold_release_sva (
    .clk            (clk),
    .rst_por_ni     (rst_por_ni),
    .rst_ni         (rst_ni),
    .watch          (1'b1),
    .watch_beat     (AXI_LEN_W'(u_control.ring_q.tail[1:0])),
    .commit         (ctl.commit),
    .discard        (ctl.discard),
    .early          (u_control.early),
    .head           (u_control.ring_q.head),
    .aw_issue       (u_control.ring_q.aw_issue),
    .commit_ptr     (u_control.ring_q.commit),
    .placed         (u_control.ring_q.placed),
    .tail           (u_control.ring_q.tail),
    .hold_take      (u_control.hold_take),
    .voted_aw       (u_control.aw_in),
    .place_beat     (u_control.w_place),
    .voted_w        (u_beats.write_beat),
    .device_aw_valid(device.aw_valid),
    .device_aw_ready(device.aw_ready),
    .device_aw_held (device.aw_held),
    .device_aw      (device.aw_copy),
    .drain_w_valid  (drain_w_valid),
    .device_w_valid (device.w_valid),
    .device_w_ready (device.w_ready),
    .device_w       (device.w_copy),
    .beat_clean     (!u_beats.unused_data_corrected && !u_beats.data_uncorrectable),
    .serviced       (device.aw_ready && device.w_ready && u_control.live_q.direct_open == '0)
);
`endif
