// Ring pointers of the DMR hold buffer, moved by intake, placement, drain, commit and discard.
module cv_hold_ring
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic       clk,
    input  logic       rst_por_ni,
    input  logic       rst_ni,
    input  logic       commit_i,
    input  logic       discard_i,
    input  logic       take_i,
    input  beat_ptr_t  take_beats_i,
    input  logic       place_i,
    input  logic       place_last_i,
    input  logic       posted_i,
    input  logic       issue_i,
    input  logic       read_i,
    input  logic       read_last_i,
    input  logic       free_i,
    input  logic       early_i,
    input  logic       direct_i,
    input  beat_ptr_t  commit_beat_i,
    input  beat_ptr_t  keep_beat_i,
    output ring_t      ring_o,
    output write_idx_t keep_idx_o,
    output write_ptr_t commit_age_o,
    output write_ptr_t placed_age_o,
    output write_ptr_t issued_age_o,
    output write_ptr_t tail_age_o,
    output logic       corrected_o
);

  ring_t ring_q;
  ring_t ring_d;
  write_ptr_t keep;

  // Distances from the oldest write, which order the ring pointers
  write_ptr_t commit_age;
  write_ptr_t placed_age;
  write_ptr_t issued_age;
  write_ptr_t posted_age;
  write_ptr_t tail_age;

  assign commit_age = ring_q.commit - ring_q.head;
  assign placed_age = ring_q.placed - ring_q.head;
  assign issued_age = ring_q.aw_issue - ring_q.head;
  assign posted_age = ring_q.posted - ring_q.head;
  assign tail_age = ring_q.tail - ring_q.head;

  // A supervisor reset keeps the committed writes that are wholly placed and drops the rest.
  assign keep = (commit_age <= placed_age) ? ring_q.commit : ring_q.placed;

  // NEXT POINTERS
  always_comb begin
    ring_d = ring_q;
    ring_d.output_commit = direct_i || early_i;

    if (take_i) begin
      ring_d.tail = ring_q.tail + 1'b1;
      ring_d.beat_alloc = ring_q.beat_alloc + take_beats_i;
    end
    if (place_i) begin
      ring_d.beat_place = ring_q.beat_place + 1'b1;
      if (place_last_i) begin
        ring_d.placed = ring_q.placed + 1'b1;
      end
    end
    if (posted_i) begin
      ring_d.posted = ring_q.posted + 1'b1;
    end
    if (issue_i) begin
      ring_d.aw_issue = ring_q.aw_issue + 1'b1;
    end
    if (read_i) begin
      ring_d.beat_read = ring_q.beat_read + 1'b1;
      ring_d.read_beat = read_last_i ? '0 : ring_q.read_beat + 1'b1;
      if (read_last_i) begin
        ring_d.w_read = ring_q.w_read + 1'b1;
      end
    end
    if (free_i) begin
      ring_d.head = ring_q.head + 1'b1;
    end

    // COMMIT AND DISCARD
    if (commit_i) begin
      ring_d.commit = ring_q.tail;
    end else if (discard_i) begin
      ring_d.tail = ring_q.commit;
      if (ring_q.commit != ring_q.tail) begin
        ring_d.beat_alloc = commit_beat_i;
        ring_d.beat_place = commit_beat_i;
      end
      if (placed_age > commit_age) begin
        ring_d.placed = ring_q.commit;
      end
      if (posted_age > commit_age) begin
        ring_d.posted = ring_q.commit;
      end
    end else if (early_i) begin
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
        ring_d.beat_alloc = keep_beat_i;
        ring_d.beat_place = keep_beat_i;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(ring_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (ring_d),
      .q_o        (ring_q),
      .corrected_o(corrected_o)
  );

  assign ring_o = ring_q;
  assign keep_idx_o = keep[HOLD_WRITE_IDX_W-1:0];
  assign commit_age_o = commit_age;
  assign placed_age_o = placed_age;
  assign issued_age_o = issued_age;
  assign tail_age_o = tail_age;

endmodule
