// Held-write slots of the DMR hold buffer, with the search that matches a held B to its write.
module cv_hold_entries
  import cv_pkg::*;
  import cv_hold_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_por_ni,
    input  logic                       take_i,
    input  write_idx_t                 take_idx_i,
    input  logic       [ AXI_ID_W-1:0] take_id_i,
    input  logic       [AXI_LEN_W-1:0] take_len_i,
    input  beat_ptr_t                  take_first_beat_i,
    input  logic                       held_b_i,
    input  logic       [ AXI_ID_W-1:0] held_b_id_i,
    input  write_idx_t                 head_idx_i,
    input  write_ptr_t                 issued_age_i,
    output logic                       held_b_found_o,
    output write_idx_t                 held_b_idx_o,
    output logic                       head_done_o,
    input  write_idx_t                 issue_idx_i,
    output logic       [ AXI_ID_W-1:0] issue_id_o,
    output logic       [AXI_LEN_W-1:0] issue_len_o,
    input  write_idx_t                 read_idx_i,
    output logic       [AXI_LEN_W-1:0] read_len_o,
    input  write_idx_t                 posted_idx_i,
    output logic       [ AXI_ID_W-1:0] posted_id_o,
    input  write_idx_t                 commit_idx_i,
    output beat_ptr_t                  commit_beat_o,
    input  write_idx_t                 keep_idx_i,
    output beat_ptr_t                  keep_beat_o,
    output logic                       corrected_o
);

  entry_t [HOLD_WRITES-1:0] entry_q;
  entry_t [HOLD_WRITES-1:0] entry_d;
  logic [HOLD_WRITES-1:0] entry_en;
  logic [HOLD_WRITES-1:0] entry_corrected;

  logic held_b_found;
  write_idx_t held_b_index;

  // HELD B SEARCH
  // Same-ID B responses return in order, so a held B belongs to the oldest sent write of its ID.
  always_comb begin
    write_idx_t index;
    held_b_found = 1'b0;
    held_b_index = '0;
    for (int unsigned offset = 0; offset < HOLD_WRITES; offset++) begin
      index = head_idx_i + HOLD_WRITE_IDX_W'(offset);
      if (!held_b_found && (PTR_W'(offset) < issued_age_i) && !entry_q[index].b_done
          && (entry_q[index].id == held_b_id_i)) begin
        held_b_found = 1'b1;
        held_b_index = index;
      end
    end
  end

  assign held_b_found_o = held_b_found;
  assign held_b_idx_o = held_b_index;

  // READ PORTS
  assign head_done_o = entry_q[head_idx_i].b_done;
  assign issue_id_o = entry_q[issue_idx_i].id;
  assign issue_len_o = entry_q[issue_idx_i].len;
  assign read_len_o = entry_q[read_idx_i].len;
  assign posted_id_o = entry_q[posted_idx_i].id;
  assign commit_beat_o = entry_q[commit_idx_i].first_beat;
  assign keep_beat_o = entry_q[keep_idx_i].first_beat;

  // SLOTS
  always_comb begin
    for (int unsigned index = 0; index < HOLD_WRITES; index++) begin
      entry_d[index]  = entry_q[index];
      entry_en[index] = 1'b0;
      if (held_b_i && held_b_found && (held_b_index == HOLD_WRITE_IDX_W'(index))) begin
        entry_d[index].b_done = 1'b1;
        entry_en[index] = 1'b1;
      end
      if (take_i && (take_idx_i == HOLD_WRITE_IDX_W'(index))) begin
        entry_d[index].id = take_id_i;
        entry_d[index].len = take_len_i;
        entry_d[index].first_beat = take_first_beat_i;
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

  assign corrected_o = (entry_corrected != '0);

endmodule
