// DMR hold buffer for device writes, between the router and the egress port.
module cv_hold_buffer
  import cv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_por_ni,
    input  logic                      rst_ni,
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

  localparam int unsigned PTR_W = HOLD_WRITE_IDX_W + 1;
  localparam int unsigned BEAT_PTR_W = HOLD_BEAT_IDX_W + 1;
  localparam int unsigned STEER_DEPTH = MAX_OUTSTANDING;
  localparam int unsigned STEER_PTR_W = $clog2(STEER_DEPTH);
  localparam int unsigned STEER_COUNT_W = STEER_PTR_W + 1;
  localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned SPACE_W = AXI_LEN_W + 2;

  typedef logic [PTR_W-1:0] write_ptr_t;
  typedef logic [BEAT_PTR_W-1:0] beat_ptr_t;

  typedef struct packed {
    axi_ax_t   aw;
    beat_ptr_t first_beat;
    logic      b_done;
  } entry_t;

  // Write pointers carry a wrap bit. In age order head <= aw_issue <= commit <= tail and
  // head <= posted <= placed <= tail.
  typedef struct packed {
    write_ptr_t           head;           // oldest write, freed when its B is back
    write_ptr_t           aw_issue;       // next AW to send
    write_ptr_t           w_read;         // write whose beats are being read
    write_ptr_t           commit;         // first uncommitted write
    write_ptr_t           placed;         // first write still taking beats
    write_ptr_t           posted;         // next posted OKAY
    write_ptr_t           tail;           // next free slot
    beat_ptr_t            beat_alloc;
    beat_ptr_t            beat_place;
    beat_ptr_t            beat_read;
    logic [AXI_LEN_W-1:0] read_beat;      // beat number inside the write being read
    logic                 output_commit;
  } ring_t;

  // Steering of the router's W beats and the direct writes owed a B, in all and per ID
  typedef struct packed {
    logic [STEER_DEPTH-1:0]         held;
    logic [STEER_PTR_W-1:0]         read_ptr;
    logic [STEER_PTR_W-1:0]         write_ptr;
    logic [STEER_COUNT_W-1:0]       count;
    logic [OPEN_W-1:0]              direct_open;
    logic [AXI_IDS-1:0][OPEN_W-1:0] direct_open_id;
  } live_t;

  typedef struct packed {
    logic   valid;
    event_t rec;
  } event_slot_t;

  // Distances from the oldest write, which order the ring pointers
  write_ptr_t commit_age;
  write_ptr_t placed_age;
  write_ptr_t issued_age;
  write_ptr_t posted_age;
  write_ptr_t tail_age;

  ring_t ring_q;
  ring_t ring_d;
  live_t live_q;
  live_t live_d;
  entry_t [HOLD_WRITES-1:0] entry_q;
  entry_t [HOLD_WRITES-1:0] entry_d;
  logic [HOLD_WRITES-1:0] entry_en;
  event_slot_t event_q;
  event_slot_t event_d;

  logic ring_corrected;
  logic live_corrected;
  logic event_corrected;
  logic beats_corrected;
  logic [HOLD_WRITES-1:0] entry_corrected;

  axi_ax_t aw_in;
  axi_w_t w_in;
  logic [SPACE_W-1:0] aw_beats;
  logic [SPACE_W-1:0] beats_used;
  logic long_write;
  logic fits;
  logic empty;
  logic drained;
  logic hold_path;
  logic direct_ok;
  logic intake_open;
  logic hold_take;
  logic direct_valid;
  logic direct_take;
  logic early;
  write_ptr_t keep;

  logic steer_valid;
  logic steer_held;
  logic steer_full;
  logic steer_pop;
  logic w_place;
  logic direct_w_valid;

  logic drain_aw_valid;
  logic drain_aw_take;
  axi_ax_t issue_aw;

  logic [AXI_LEN_W-1:0] read_len;
  logic read_ok;
  logic read_issue;
  logic read_last;
  logic beats_ready;
  logic drain_w_valid;
  axi_w_t drain_w;
  logic unused_drain_error;

  logic held_b;
  logic held_b_found;
  logic held_b_error;
  logic [HOLD_WRITE_IDX_W-1:0] held_b_index;
  logic forward_b;
  logic direct_b_done;
  logic [AXI_ID_W-1:0] posted_id;
  logic posted_valid;
  logic posted_take;
  logic head_free;

  assign commit_age = ring_q.commit - ring_q.head;
  assign placed_age = ring_q.placed - ring_q.head;
  assign issued_age = ring_q.aw_issue - ring_q.head;
  assign posted_age = ring_q.posted - ring_q.head;
  assign tail_age   = ring_q.tail - ring_q.head;

  // VOTED PAYLOADS
  cv_vote3 #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_vote (
      .a_i(voted.aw_copy[0]),
      .b_i(voted.aw_copy[1]),
      .c_i(voted.aw_copy[2]),
      .y_o(aw_in)
  );

  cv_vote3 #(
      .WIDTH($bits(axi_w_t))
  ) u_w_vote (
      .a_i(voted.w_copy[0]),
      .b_i(voted.w_copy[1]),
      .c_i(voted.w_copy[2]),
      .y_o(w_in)
  );

  // SPACE AND MODE
  assign aw_beats = SPACE_W'(aw_in.len) + 1'b1;
  assign beats_used = SPACE_W'(BEAT_PTR_W'(ring_q.beat_alloc - ring_q.beat_read));
  assign long_write = (aw_beats > SPACE_W'(HOLD_BEATS));
  assign fits = !long_write && (tail_age != PTR_W'(HOLD_WRITES))
      && (beats_used + aw_beats <= SPACE_W'(HOLD_BEATS));
  assign empty = (ring_q.head == ring_q.tail);
  assign drained = (ring_q.head == ring_q.commit);

  // A write longer than the whole buffer cannot be held. It leaves directly once every older held
  // write has been released and answered, which keeps device writes in order.
  assign hold_path = lanetime.dmr && !long_write;
  assign direct_ok = lanetime.dmr ? empty : drained;
  assign intake_open = rst_ni && !steer_full && !ctl.discard;

  // WRITE ADDRESS
  assign hold_take = voted.aw_valid && intake_open && hold_path && fits;
  assign direct_valid = voted.aw_valid && intake_open && !hold_path && direct_ok;
  assign direct_take = direct_valid && !drain_aw_valid && device.aw_ready;

  assign early = voted.aw_valid && intake_open && lanetime.dmr && !fits && drained
      && (ring_q.commit != ring_q.tail) && (commit_age < placed_age);

  assign issue_aw = entry_q[ring_q.aw_issue[HOLD_WRITE_IDX_W-1:0]].aw;
  assign drain_aw_valid = (ring_q.aw_issue != ring_q.commit) && (issued_age < placed_age)
      && (live_q.direct_open == '0);
  assign drain_aw_take = drain_aw_valid && device.aw_ready;

  assign voted.aw_ready = intake_open
      && (hold_path ? fits : (direct_ok && !drain_aw_valid && device.aw_ready));

  assign device.aw_valid = drain_aw_valid || direct_valid;
  assign device.aw_held = drain_aw_valid;
  for (genvar copy = 0; copy < LANES; copy++) begin : g_aw_copy
    assign device.aw_copy[copy] = drain_aw_valid ? issue_aw : voted.aw_copy[copy];
  end

  // WRITE DATA STEERING
  assign steer_valid = (live_q.count != '0);
  assign steer_full = (live_q.count == STEER_COUNT_W'(STEER_DEPTH));
  assign steer_held = live_q.held[live_q.read_ptr];

  assign w_place = voted.w_valid && rst_ni && steer_valid && steer_held;
  assign direct_w_valid = voted.w_valid && steer_valid && !steer_held;
  assign voted.w_ready = rst_ni && steer_valid
      && (steer_held || (device.w_ready && !drain_w_valid));
  assign steer_pop = voted.w_valid && voted.w_ready && w_in.last;

  // Placed beats take the RAM port first, and the drain reads in the free cycles.
  assign read_len = entry_q[ring_q.w_read[HOLD_WRITE_IDX_W-1:0]].aw.len;
  assign read_last = (ring_q.read_beat == read_len);
  assign read_ok = (ring_q.w_read != ring_q.aw_issue) && beats_ready;
  assign read_issue = read_ok && !w_place;

  cv_hold_beats u_beats (
      .clk         (clk),
      .rst_por_ni  (rst_por_ni),
      .write_i     (w_place),
      .write_idx_i (ring_q.beat_place[HOLD_BEAT_IDX_W-1:0]),
      .write_beat_i(w_in),
      .read_i      (read_issue),
      .read_idx_i  (ring_q.beat_read[HOLD_BEAT_IDX_W-1:0]),
      .read_last_i (read_last),
      .read_ready_o(beats_ready),
      .out_valid_o (drain_w_valid),
      .out_ready_i (device.w_ready),
      .out_beat_o  (drain_w),
      .out_error_o (unused_drain_error),
      .corrected_o (beats_corrected)
  );

  assign device.w_valid = drain_w_valid || direct_w_valid;
  for (genvar copy = 0; copy < LANES; copy++) begin : g_w_copy
    assign device.w_copy[copy] = drain_w_valid ? drain_w : voted.w_copy[copy];
  end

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

  // WRITE RESPONSES
  // Same-ID B responses return in order, so a held B belongs to the oldest sent write of its ID.
  assign held_b = egress_rsp.b_valid && egress_rsp.b_held;

  always_comb begin
    logic [HOLD_WRITE_IDX_W-1:0] index;
    held_b_found = 1'b0;
    held_b_index = '0;
    for (int unsigned offset = 0; offset < HOLD_WRITES; offset++) begin
      index = ring_q.head[HOLD_WRITE_IDX_W-1:0] + HOLD_WRITE_IDX_W'(offset);
      if (!held_b_found && (PTR_W'(offset) < issued_age) && !entry_q[index].b_done
          && (entry_q[index].aw.id == egress_rsp.b.id)) begin
        held_b_found = 1'b1;
        held_b_index = index;
      end
    end
  end

  // A posted OKAY waits while an older direct write of its ID still owes its B, so the merge
  // never pairs the OKAY with that older write.
  assign forward_b = egress_rsp.b_valid && !egress_rsp.b_held;
  assign posted_id = entry_q[ring_q.posted[HOLD_WRITE_IDX_W-1:0]].aw.id;
  assign posted_valid = rst_ni && (ring_q.posted != ring_q.placed)
      && (live_q.direct_open_id[posted_id] == '0);
  assign posted_take = posted_valid && !forward_b && merge_rsp.b_ready;
  assign direct_b_done = forward_b && merge_rsp.b_ready;

  assign egress_rsp.b_ready = egress_rsp.b_held || merge_rsp.b_ready;
  assign merge_rsp.b_valid = forward_b || posted_valid;
  assign merge_rsp.b_held = 1'b0;
  assign merge_rsp.b.id = forward_b ? egress_rsp.b.id : posted_id;
  assign merge_rsp.b.resp = forward_b ? egress_rsp.b.resp : RESP_OKAY;

  assign head_free = (ring_q.head != ring_q.aw_issue) && (ring_q.head != ring_q.posted)
      && entry_q[ring_q.head[HOLD_WRITE_IDX_W-1:0]].b_done;

  // HELD WRITES
  always_comb begin
    for (int unsigned index = 0; index < HOLD_WRITES; index++) begin
      entry_d[index]  = entry_q[index];
      entry_en[index] = 1'b0;
      if (held_b && held_b_found && (held_b_index == HOLD_WRITE_IDX_W'(index))) begin
        entry_d[index].b_done = 1'b1;
        entry_en[index] = 1'b1;
      end
      if (hold_take && (ring_q.tail[HOLD_WRITE_IDX_W-1:0] == HOLD_WRITE_IDX_W'(index))) begin
        entry_d[index].aw = aw_in;
        entry_d[index].first_beat = ring_q.beat_alloc;
        entry_d[index].b_done = 1'b0;
        entry_en[index] = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < HOLD_WRITES; index++) begin : g_entry
    cv_tmr_reg #(
        .WIDTH($bits(entry_t))
    ) u_entry (
        .clk        (clk),
        .rst_ni     (rst_por_ni),
        .en_i       (entry_en[index]),
        .d_i        (entry_d[index]),
        .q_o        (entry_q[index]),
        .corrected_o(entry_corrected[index])
    );
  end

  // RING POINTERS
  // A supervisor reset keeps the committed writes that are wholly placed and drops the rest.
  assign keep = (commit_age <= placed_age) ? ring_q.commit : ring_q.placed;

  always_comb begin
    beat_ptr_t commit_beat;
    beat_ptr_t keep_beat;
    commit_beat = entry_q[ring_q.commit[HOLD_WRITE_IDX_W-1:0]].first_beat;
    keep_beat = entry_q[keep[HOLD_WRITE_IDX_W-1:0]].first_beat;

    ring_d = ring_q;
    ring_d.output_commit = direct_take || early;

    if (hold_take) begin
      ring_d.tail = ring_q.tail + 1'b1;
      ring_d.beat_alloc = ring_q.beat_alloc + BEAT_PTR_W'(aw_beats);
    end
    if (w_place) begin
      ring_d.beat_place = ring_q.beat_place + 1'b1;
      if (w_in.last) begin
        ring_d.placed = ring_q.placed + 1'b1;
      end
    end
    if (posted_take) begin
      ring_d.posted = ring_q.posted + 1'b1;
    end
    if (drain_aw_take) begin
      ring_d.aw_issue = ring_q.aw_issue + 1'b1;
    end
    if (read_issue) begin
      ring_d.beat_read = ring_q.beat_read + 1'b1;
      ring_d.read_beat = read_last ? '0 : ring_q.read_beat + 1'b1;
      if (read_last) begin
        ring_d.w_read = ring_q.w_read + 1'b1;
      end
    end
    if (head_free) begin
      ring_d.head = ring_q.head + 1'b1;
    end

    // COMMIT AND DISCARD
    if (ctl.commit) begin
      ring_d.commit = ring_q.tail;
    end else if (ctl.discard) begin
      ring_d.tail = ring_q.commit;
      if (ring_q.commit != ring_q.tail) begin
        ring_d.beat_alloc = commit_beat;
        ring_d.beat_place = commit_beat;
      end
      if (placed_age > commit_age) begin
        ring_d.placed = ring_q.commit;
      end
      if (posted_age > commit_age) begin
        ring_d.posted = ring_q.commit;
      end
    end else if (early) begin
      ring_d.commit = ring_q.commit + 1'b1;
    end

    // SUPERVISOR RESET
    // Posted OKAYs still owed are dropped with the lanes that were waiting for them.
    if (!rst_ni) begin
      ring_d.output_commit = 1'b0;
      ring_d.tail = keep;
      ring_d.commit = keep;
      ring_d.placed = keep;
      ring_d.posted = keep;
      if (keep != ring_q.tail) begin
        ring_d.beat_alloc = keep_beat;
        ring_d.beat_place = keep_beat;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(ring_t))
  ) u_ring (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (ring_d),
      .q_o        (ring_q),
      .corrected_o(ring_corrected)
  );

  // STEERING AND DIRECT WRITES
  always_comb begin
    live_d = live_q;
    if (hold_take || direct_take) begin
      live_d.held[live_q.write_ptr] = hold_take;
      live_d.write_ptr = live_q.write_ptr + 1'b1;
    end
    if (steer_pop) begin
      live_d.read_ptr = live_q.read_ptr + 1'b1;
    end
    live_d.count = live_q.count + STEER_COUNT_W'(hold_take || direct_take)
        - STEER_COUNT_W'(steer_pop);
    live_d.direct_open = live_q.direct_open + OPEN_W'(direct_take) - OPEN_W'(direct_b_done);
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      live_d.direct_open_id[id] = live_q.direct_open_id[id]
          + OPEN_W'(direct_take && (aw_in.id == AXI_ID_W'(id)))
          - OPEN_W'(direct_b_done && (egress_rsp.b.id == AXI_ID_W'(id)));
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(live_t))
  ) u_live (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (live_d),
      .q_o        (live_q),
      .corrected_o(live_corrected)
  );

  // EVENTS
  // An error taken during a supervisor reset waits for the register file to leave reset.
  assign held_b_error = held_b && held_b_found && (egress_rsp.b.resp != RESP_OKAY);

  always_comb begin
    event_d = event_q;
    event_d.valid = held_b_error || (event_q.valid && !rst_ni);
    if (held_b_error) begin
      event_d.rec.kind = EVT_HELD_B_ERROR;
      event_d.rec.lane = '0;
      event_d.rec.addr = entry_q[held_b_index].aw.addr;
      event_d.rec.syndrome = '0;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(event_slot_t))
  ) u_event (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (event_d),
      .q_o        (event_q),
      .corrected_o(event_corrected)
  );

  assign events.valid[0] = event_q.valid && rst_ni;
  assign events.event_rec[0] = event_q.rec;

  // CONTROL AND STATUS
  assign ctl.drained = drained;
  assign ctl.empty = empty;
  assign ctl.output_commit = ring_q.output_commit;
  assign status.held_writes = tail_age;

  assign tmr_corrected_o = ring_corrected || live_corrected || event_corrected || beats_corrected
      || (entry_corrected != '0);

endmodule
