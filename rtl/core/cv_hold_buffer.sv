// DMR hold buffer for device writes, between the router and the egress port.
module cv_hold_buffer
  import cv_pkg::*;
  import cv_hold_pkg::*;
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

  localparam int unsigned SPACE_W = AXI_LEN_W + 2;

  typedef struct packed {
    logic   valid;
    event_t rec;
  } event_slot_t;

  // Distances from the oldest write, which order the ring pointers
  write_ptr_t commit_age;
  write_ptr_t placed_age;
  write_ptr_t issued_age;
  write_ptr_t tail_age;

  ring_t ring_q;
  live_t live_q;
  live_t live_d;
  event_slot_t event_q;
  event_slot_t event_d;

  logic ring_corrected;
  logic live_corrected;
  logic event_corrected;
  logic beats_corrected;
  logic entries_corrected;
  logic payload_corrected;

  axi_ax_t aw_in;
  payload_t take_payload;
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
  write_idx_t keep_idx;

  logic steer_valid;
  logic steer_held;
  logic steer_full;
  logic steer_pop;
  logic w_place;
  logic direct_w_valid;

  logic drain_aw_valid;
  logic drain_aw_take;
  axi_ax_t issue_aw;
  logic [AXI_ID_W-1:0] issue_id;
  logic [AXI_LEN_W-1:0] issue_len;
  payload_t issue_payload;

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
  write_idx_t held_b_index;
  logic [AXI_ADDR_W-1:0] held_b_addr;
  logic forward_b;
  logic direct_b_done;
  logic [AXI_ID_W-1:0] posted_id;
  logic posted_valid;
  logic posted_take;
  logic head_done;
  logic head_free;
  beat_ptr_t commit_beat;
  beat_ptr_t keep_beat;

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
  assign held_b = egress_rsp.b_valid && egress_rsp.b_held;

  // A posted OKAY waits while an older direct write of its ID still owes its B, so the merge
  // never pairs the OKAY with that older write.
  assign forward_b = egress_rsp.b_valid && !egress_rsp.b_held;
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
      && head_done;

  // HELD WRITES
  cv_hold_entries u_entries (
      .clk              (clk),
      .rst_por_ni       (rst_por_ni),
      .take_i           (hold_take),
      .take_idx_i       (ring_q.tail[HOLD_WRITE_IDX_W-1:0]),
      .take_id_i        (aw_in.id),
      .take_len_i       (aw_in.len),
      .take_first_beat_i(ring_q.beat_alloc),
      .held_b_i         (held_b),
      .held_b_id_i      (egress_rsp.b.id),
      .head_idx_i       (ring_q.head[HOLD_WRITE_IDX_W-1:0]),
      .issued_age_i     (issued_age),
      .held_b_found_o   (held_b_found),
      .held_b_idx_o     (held_b_index),
      .head_done_o      (head_done),
      .issue_idx_i      (ring_q.aw_issue[HOLD_WRITE_IDX_W-1:0]),
      .issue_id_o       (issue_id),
      .issue_len_o      (issue_len),
      .read_idx_i       (ring_q.w_read[HOLD_WRITE_IDX_W-1:0]),
      .read_len_o       (read_len),
      .posted_idx_i     (ring_q.posted[HOLD_WRITE_IDX_W-1:0]),
      .posted_id_o      (posted_id),
      .commit_idx_i     (ring_q.commit[HOLD_WRITE_IDX_W-1:0]),
      .commit_beat_o    (commit_beat),
      .keep_idx_i       (keep_idx),
      .keep_beat_o      (keep_beat),
      .corrected_o      (entries_corrected)
  );

  assign take_payload.addr  = aw_in.addr;
  assign take_payload.size  = aw_in.size;
  assign take_payload.burst = aw_in.burst;
  assign take_payload.lock  = aw_in.lock;
  assign take_payload.cache = aw_in.cache;
  assign take_payload.prot  = aw_in.prot;
  assign take_payload.qos   = aw_in.qos;

  cv_hold_payload u_payload (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .take_i         (hold_take),
      .take_idx_i     (ring_q.tail[HOLD_WRITE_IDX_W-1:0]),
      .take_payload_i (take_payload),
      .issue_idx_i    (ring_q.aw_issue[HOLD_WRITE_IDX_W-1:0]),
      .issue_payload_o(issue_payload),
      .held_b_idx_i   (held_b_index),
      .held_b_addr_o  (held_b_addr),
      .corrected_o    (payload_corrected)
  );

  assign issue_aw.id = issue_id;
  assign issue_aw.addr = issue_payload.addr;
  assign issue_aw.len = issue_len;
  assign issue_aw.size = issue_payload.size;
  assign issue_aw.burst = issue_payload.burst;
  assign issue_aw.lock = issue_payload.lock;
  assign issue_aw.cache = issue_payload.cache;
  assign issue_aw.prot = issue_payload.prot;
  assign issue_aw.qos = issue_payload.qos;

  // RING POINTERS
  cv_hold_ring u_ring (
      .clk          (clk),
      .rst_por_ni   (rst_por_ni),
      .rst_ni       (rst_ni),
      .commit_i     (ctl.commit),
      .discard_i    (ctl.discard),
      .take_i       (hold_take),
      .take_beats_i (BEAT_PTR_W'(aw_beats)),
      .place_i      (w_place),
      .place_last_i (w_in.last),
      .posted_i     (posted_take),
      .issue_i      (drain_aw_take),
      .read_i       (read_issue),
      .read_last_i  (read_last),
      .free_i       (head_free),
      .early_i      (early),
      .direct_i     (direct_take),
      .commit_beat_i(commit_beat),
      .keep_beat_i  (keep_beat),
      .ring_o       (ring_q),
      .keep_idx_o   (keep_idx),
      .commit_age_o (commit_age),
      .placed_age_o (placed_age),
      .issued_age_o (issued_age),
      .tail_age_o   (tail_age),
      .corrected_o  (ring_corrected)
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
      event_d.rec.addr = held_b_addr;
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
      || entries_corrected || payload_corrected;

endmodule
