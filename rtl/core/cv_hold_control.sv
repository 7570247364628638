// Intake, W steering, drain, ring and slot table of the DMR hold buffer.
module cv_hold_control
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_por_ni,
    input  logic                             rst_ni,
    input  logic                             rst_gate_ni,
    input  logic                             dmr_i,
    input  logic                             commit_i,
    input  logic                             discard_i,
    input  logic                             aw_valid_i,
    input  axi_ax_t    [          LANES-1:0] aw_copy_i,
    output logic                             aw_ready_o,
    input  logic                             w_valid_i,
    input  logic       [          LANES-1:0] w_last_i,
    output logic                             w_ready_o,
    output logic                             device_aw_valid_o,
    input  logic                             device_aw_ready_i,
    output logic                             device_aw_held_o,
    output axi_ax_t    [          LANES-1:0] device_aw_copy_o,
    output logic                             device_w_valid_o,
    input  logic                             device_w_ready_i,
    output write_idx_t                       take_idx_o,
    input  payload_t                         issue_now_i,
    input  payload_t                         issue_next_i,
    output logic                             place_ready_o,
    output logic       [HOLD_BEAT_IDX_W-1:0] place_idx_o,
    output logic                             read_ok_o,
    output logic       [HOLD_BEAT_IDX_W-1:0] read_idx_o,
    output logic                             read_last_o,
    input  logic                             drain_w_valid_i,
    input  logic                             b_valid_i,
    input  logic                             b_held_i,
    input  rsp_b_t                           b_i,
    output logic                             b_ready_o,
    output logic                             merge_b_valid_o,
    output rsp_b_t                           merge_b_o,
    output logic                             merge_b_held_o,
    input  logic                             merge_b_ready_i,
    output logic                             error_o,
    output write_idx_t                       error_idx_o,
    output logic                             drained_o,
    output logic                             empty_o,
    output logic                             output_commit_o,
    output write_ptr_t                       held_writes_o,
    input  logic                             beats_corrected_i,
    input  logic                             payload_corrected_i,
    output logic                             corrected_o
);

  localparam int unsigned SPACE_W = AXI_LEN_W + 2;

  typedef struct packed {
    logic       valid;
    write_idx_t index;
  } held_error_t;

  // Distances from the oldest write, which order the ring pointers
  write_ptr_t commit_age;
  write_ptr_t placed_age;
  write_ptr_t issued_age;
  write_ptr_t tail_age;

  ring_t ring_q;
  live_t live_q;
  live_t live_d;
  out_credit_t credits_q;
  out_credit_t credits_d;
  payload_t issue_q;
  payload_t issue_d;
  held_error_t error_q;
  held_error_t error_d;

  logic ring_corrected;
  logic live_corrected;
  logic credits_corrected;
  logic issue_corrected;
  logic error_corrected;
  logic entries_corrected;
  logic corrected_q;

  axi_ax_t aw_in;
  payload_t take_payload;
  logic w_last;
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
  logic drain_w_pop;

  logic drain_aw_valid;
  logic drain_aw_take;
  write_idx_t issue_next_idx;
  axi_ax_t issue_aw;
  logic [AXI_ID_W-1:0] issue_id;
  logic [AXI_LEN_W-1:0] issue_len;

  logic [AXI_LEN_W-1:0] read_len;
  logic read_ok;
  logic read_issue;
  logic read_last;

  logic held_b;
  logic held_b_found;
  logic held_b_error;
  write_idx_t held_b_index;
  logic forward_b;
  logic direct_b_done;
  logic [AXI_ID_W-1:0] posted_id;
  logic posted_valid;
  logic posted_take;
  logic head_done;
  logic head_free;
  beat_ptr_t commit_beat;
  beat_ptr_t keep_beat;

  // VOTED AW AND W LAST
  cv_vote3 #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_vote (
      .a_i(aw_copy_i[0]),
      .b_i(aw_copy_i[1]),
      .c_i(aw_copy_i[2]),
      .y_o(aw_in)
  );

  cv_vote3 u_last_vote (
      .a_i(w_last_i[0]),
      .b_i(w_last_i[1]),
      .c_i(w_last_i[2]),
      .y_o(w_last)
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
  assign hold_path = dmr_i && !long_write;
  assign direct_ok = dmr_i ? empty : drained;
  assign intake_open = rst_gate_ni && !steer_full && !discard_i;

  // WRITE ADDRESS
  assign hold_take = aw_valid_i && intake_open && hold_path && fits;
  assign direct_valid = aw_valid_i && intake_open && !hold_path && direct_ok;
  assign direct_take = direct_valid && !drain_aw_valid && device_aw_ready_i;

  assign early = aw_valid_i && intake_open && dmr_i && !fits && drained
      && (ring_q.commit != ring_q.tail) && (commit_age < placed_age);

  assign drain_aw_valid = (ring_q.aw_issue != ring_q.commit) && (issued_age < placed_age)
      && (live_q.direct_open == '0);
  assign drain_aw_take = drain_aw_valid && device_aw_ready_i;

  assign aw_ready_o = intake_open
      && (hold_path ? fits : (direct_ok && !drain_aw_valid && device_aw_ready_i));

  assign device_aw_valid_o = drain_aw_valid || direct_valid;
  assign device_aw_held_o = drain_aw_valid;
  for (genvar copy = 0; copy < LANES; copy++) begin : g_aw_copy
    assign device_aw_copy_o[copy] = drain_aw_valid ? issue_aw : aw_copy_i[copy];
  end

  assign take_idx_o = ring_q.tail[HOLD_WRITE_IDX_W-1:0];

  // ISSUE STAGE
  // The payload of the next AW to send is copied from the payload table a cycle ahead, so the
  // drain AW leaves from a register of this part. A write taken into that slot in the same cycle
  // is copied straight from the intake.
  assign take_payload.addr = aw_in.addr;
  assign take_payload.size = aw_in.size;
  assign take_payload.burst = aw_in.burst;
  assign take_payload.lock = aw_in.lock;
  assign take_payload.cache = aw_in.cache;
  assign take_payload.prot = aw_in.prot;
  assign take_payload.qos = aw_in.qos;

  assign issue_next_idx = ring_q.aw_issue[HOLD_WRITE_IDX_W-1:0] + HOLD_WRITE_IDX_W'(drain_aw_take);

  always_comb begin
    issue_d = drain_aw_take ? issue_next_i : issue_now_i;
    if (hold_take && (take_idx_o == issue_next_idx)) begin
      issue_d = take_payload;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(payload_t))
  ) u_issue (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (issue_d),
      .q_o        (issue_q),
      .corrected_o(issue_corrected)
  );

  assign issue_aw.id = issue_id;
  assign issue_aw.addr = issue_q.addr;
  assign issue_aw.len = issue_len;
  assign issue_aw.size = issue_q.size;
  assign issue_aw.burst = issue_q.burst;
  assign issue_aw.lock = issue_q.lock;
  assign issue_aw.cache = issue_q.cache;
  assign issue_aw.prot = issue_q.prot;
  assign issue_aw.qos = issue_q.qos;

  // WRITE DATA STEERING
  assign steer_valid = (live_q.count != '0);
  assign steer_full = (live_q.count == STEER_COUNT_W'(STEER_DEPTH));
  assign steer_held = live_q.held[live_q.read_ptr];

  assign w_place = w_valid_i && rst_gate_ni && steer_valid && steer_held;
  assign direct_w_valid = w_valid_i && steer_valid && !steer_held;
  assign w_ready_o = rst_gate_ni && steer_valid
      && (steer_held || (device_w_ready_i && !drain_w_valid_i));
  assign steer_pop = w_valid_i && w_ready_o && w_last;

  assign device_w_valid_o = drain_w_valid_i || direct_w_valid;
  assign place_ready_o = steer_valid && steer_held;
  assign place_idx_o = ring_q.beat_place[HOLD_BEAT_IDX_W-1:0];

  // BEAT READS
  // The beat store has a free output slot for every credit. Placed beats take the RAM port
  // first, and the drain reads in the free cycles.
  assign read_last = (ring_q.read_beat == read_len);
  assign read_ok = (ring_q.w_read != ring_q.aw_issue) && (credits_q != OUT_CREDIT_W'(OUT_SLOTS));
  assign read_issue = read_ok && !w_place;
  assign drain_w_pop = drain_w_valid_i && device_w_ready_i;

  assign read_ok_o = read_ok;
  assign read_idx_o = ring_q.beat_read[HOLD_BEAT_IDX_W-1:0];
  assign read_last_o = read_last;

  assign credits_d = credits_q + OUT_CREDIT_W'(read_issue) - OUT_CREDIT_W'(drain_w_pop);

  cv_tmr_reg #(
      .WIDTH($bits(out_credit_t))
  ) u_credits (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (credits_d),
      .q_o        (credits_q),
      .corrected_o(credits_corrected)
  );

  // WRITE RESPONSES
  assign held_b = b_valid_i && b_held_i;

  // A posted OKAY waits while an older direct write of its ID still owes its B, so the merge
  // never pairs the OKAY with that older write.
  assign forward_b = b_valid_i && !b_held_i;
  assign posted_valid = rst_gate_ni && (ring_q.posted != ring_q.placed)
      && (live_q.direct_open_id[posted_id] == '0);
  assign posted_take = posted_valid && !forward_b && merge_b_ready_i;
  assign direct_b_done = forward_b && merge_b_ready_i;

  assign b_ready_o = b_held_i || merge_b_ready_i;
  assign merge_b_valid_o = forward_b || posted_valid;
  assign merge_b_held_o = 1'b0;
  assign merge_b_o.id = forward_b ? b_i.id : posted_id;
  assign merge_b_o.resp = forward_b ? b_i.resp : RESP_OKAY;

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
      .held_b_id_i      (b_i.id),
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

  // RING POINTERS
  cv_hold_ring u_ring (
      .clk          (clk),
      .rst_por_ni   (rst_por_ni),
      .rst_ni       (rst_ni),
      .commit_i     (commit_i),
      .discard_i    (discard_i),
      .take_i       (hold_take),
      .take_beats_i (BEAT_PTR_W'(aw_beats)),
      .place_i      (w_place),
      .place_last_i (w_last),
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
          - OPEN_W'(direct_b_done && (b_i.id == AXI_ID_W'(id)));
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

  // HELD B ERRORS
  // The failed write's address is read from the payload table in the next cycle, and the event
  // slot there posts it.
  assign held_b_error  = held_b && held_b_found && (b_i.resp != RESP_OKAY);
  assign error_d.valid = held_b_error;
  assign error_d.index = held_b_index;

  cv_tmr_reg #(
      .WIDTH($bits(held_error_t))
  ) u_error (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (error_d),
      .q_o        (error_q),
      .corrected_o(error_corrected)
  );

  assign error_o = error_q.valid;
  assign error_idx_o = error_q.index;

  // CONTROL AND STATUS
  assign drained_o = drained;
  assign empty_o = empty;
  assign output_commit_o = ring_q.output_commit;
  assign held_writes_o = tail_age;

  // The flags of every part are gathered in a register, which keeps the compare trees of the
  // parts off the register file's path.
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      corrected_q <= 1'b0;
    end else begin
      corrected_q <= ring_corrected || live_corrected || credits_corrected || issue_corrected
          || error_corrected || entries_corrected || beats_corrected_i || payload_corrected_i;
    end
  end

  assign corrected_o = corrected_q;

endmodule
