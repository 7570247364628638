// Shared row pipeline: every row read-modify-write, write-back, patrol row and replay row.
module cv_sram_row_pipe
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic enable_i,

    // Requesters
    input  logic                           replay_empty_i,
    input  replay_entry_t                  replay_head_i,
    input  logic                           fix_valid_i,
    input  row_addr_t                      fix_row_addr_i,
    input  logic          [WORD_SEL_W-1:0] fix_word_i,
    input  logic          [ECC_SYND_W-1:0] fix_syndrome_i,
    input  logic                           word_empty_i,
    input  word_entry_t                    word_head_i,
    input  logic                           word_poisoned_i,
    input  logic                           rec_empty_i,
    input  rec_entry_t                     rec_head_i,
    input  logic                           lane_valid_i,
    input  op_ctrl_t                       lane_ctrl_i,
    input  op_data_t                       lane_data_i,
    input  logic                           scrub_valid_i,
    input  row_addr_t                      scrub_row_addr_i,
    input  logic                           scrub_overdue_i,
    output logic          [     CANDS-1:0] cand_take_o,

    // Bank read and write
    output logic      read_req_o,
    output row_addr_t read_row_addr_o,
    output logic      read_scrub_o,
    output logic      read_overdue_o,
    input  logic      read_grant_i,
    input  sram_row_t bank_row_i,        // row of the bank read in the cycle before
    output logic      write_o,
    output row_addr_t write_row_addr_o,
    output sram_row_t write_data_o,

    // Undo-log hand-off
    input  logic                       handoff_ready_i,
    output logic                       handoff_valid_o,
    output row_addr_t                  handoff_row_addr_o,
    output sram_row_t                  handoff_row_o,
    output word_mark_e [ROW_WORDS-1:0] handoff_mark_o,

    // Lane write responses
    output logic                     b_valid_o,
    input  logic                     b_ready_i,
    output rsp_b_t                   b_o,
    output logic   [ORDER_IDX_W-1:0] b_tag_o,
    output logic                     b_lost_o,   // the B head failed its queue check
    output logic                     b_error_o,  // first cycle of such a head

    // A replay row that does not decode
    output logic replay_error_o,

    // A row operation dropped for upset data, and whether it was a lane write
    output logic data_error_o,
    output logic data_rollback_o,

    // Word port responses
    output logic                    rsp_valid_o,
    output logic [STATE_DATA_W-1:0] rsp_rdata_o,
    output logic                    rsp_error_o,

    // Record written to its bank
    output logic rec_written_o,

    // Events
    output logic   access_valid_o,
    output event_t access_event_o,
    output logic   patrol_valid_o,
    output event_t patrol_event_o,

    output logic idle_o,
    output logic tmr_corrected_o,
    output logic b_tmr_corrected_o
);

  localparam int unsigned B_DEPTH = 8;
  localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1);

  // STAGE LINKS
  logic issue;
  logic stall;
  logic held;
  logic s1_forward;
  logic s1_replay;
  row_payload_t s2_data;
  sram_row_t s2_raw;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s2_syndrome;
  logic [ROW_WORDS-1:0] s2_reported;
  logic s3_load;
  logic s3_chain;
  logic [WORD_SEL_W-1:0] s3_word_sel;
  logic s3_half_sel;
  logic s3_replay;
  logic [ROW_WORDS-1:0] s3_full;
  logic [ROW_WORDS-1:0] s3_encode;
  logic [ROW_STRB_W-1:0] s3_strobe;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s3_syndrome;
  logic [ROW_WORDS-1:0] s3_pending;
  logic [WORD_SEL_W-1:0] s3_current;
  logic s3_encode_step;
  logic s3_finish;
  logic [ROW_WORDS-1:0] s3_double_error;
  logic [ROW_WORDS-1:0] s3_kept;
  logic [ROW_WORDS-1:0] s3_fixes;
  logic [ROW_STRB_W-1:0] s3_byte_bad;
  logic [ROW_WORDS-1:0] s3_raw_parity;
  sram_row_t s4_new;

  // WRITE RESPONSE LINKS
  logic b_push;
  b_entry_t b_push_data;
  logic b_pop;
  b_entry_t b_head;
  logic b_empty;
  logic [B_COUNT_W-1:0] b_count;
  logic unused_b_queue_full;

  // CONTROL
  cv_sram_row_control #(
      .B_DEPTH(B_DEPTH)
  ) u_control (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .replay_empty_i    (replay_empty_i),
      .replay_row_addr_i (replay_head_i.row_addr),
      .replay_mark_i     (replay_head_i.mark),
      .fix_valid_i       (fix_valid_i),
      .fix_row_addr_i    (fix_row_addr_i),
      .fix_word_i        (fix_word_i),
      .word_empty_i      (word_empty_i),
      .word_write_i      (word_head_i.write),
      .word_addr_i       (word_head_i.addr),
      .word_poisoned_i   (word_poisoned_i),
      .rec_empty_i       (rec_empty_i),
      .rec_addr_i        (rec_head_i.addr),
      .lane_valid_i      (lane_valid_i),
      .lane_ctrl_i       (lane_ctrl_i),
      .lane_strb_i       (lane_data_i.strb),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_row_addr_i  (scrub_row_addr_i),
      .scrub_overdue_i   (scrub_overdue_i),
      .cand_take_o       (cand_take_o),
      .read_req_o        (read_req_o),
      .read_row_addr_o   (read_row_addr_o),
      .read_scrub_o      (read_scrub_o),
      .read_overdue_o    (read_overdue_o),
      .read_grant_i      (read_grant_i),
      .write_o           (write_o),
      .write_row_addr_o  (write_row_addr_o),
      .issue_o           (issue),
      .stall_o           (stall),
      .held_o            (held),
      .s1_forward_o      (s1_forward),
      .s1_replay_o       (s1_replay),
      .syndrome_i        (s2_syndrome),
      .reported_i        (s2_reported),
      .load_o            (s3_load),
      .chain_o           (s3_chain),
      .word_sel_o        (s3_word_sel),
      .half_sel_o        (s3_half_sel),
      .replay_o          (s3_replay),
      .full_o            (s3_full),
      .encode_o          (s3_encode),
      .strobe_o          (s3_strobe),
      .syndrome_o        (s3_syndrome),
      .pending_o         (s3_pending),
      .current_o         (s3_current),
      .encode_step_o     (s3_encode_step),
      .finish_o          (s3_finish),
      .double_error_o    (s3_double_error),
      .kept_o            (s3_kept),
      .fixes_o           (s3_fixes),
      .byte_bad_i        (s3_byte_bad),
      .raw_parity_i      (s3_raw_parity),
      .handoff_ready_i   (handoff_ready_i),
      .handoff_valid_o   (handoff_valid_o),
      .handoff_row_addr_o(handoff_row_addr_o),
      .handoff_mark_o    (handoff_mark_o),
      .b_push_o          (b_push),
      .b_push_data_o     (b_push_data),
      .b_count_i         (b_count),
      .b_empty_i         (b_empty),
      .b_lost_i          (b_lost_o),
      .b_valid_o         (b_valid_o),
      .b_ready_i         (b_ready_i),
      .b_pop_o           (b_pop),
      .replay_error_o    (replay_error_o),
      .data_error_o      (data_error_o),
      .data_rollback_o   (data_rollback_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_error_o       (rsp_error_o),
      .rec_written_o     (rec_written_o),
      .access_valid_o    (access_valid_o),
      .access_event_o    (access_event_o),
      .patrol_valid_o    (patrol_valid_o),
      .patrol_event_o    (patrol_event_o),
      .idle_o            (idle_o),
      .tmr_corrected_o   (tmr_corrected_o)
  );

  // STAGES 1 AND 2
  cv_sram_row_fetch u_fetch (
      .clk            (clk),
      .replay_empty_i (replay_empty_i),
      .replay_row_i   (replay_head_i.row),
      .fix_valid_i    (fix_valid_i),
      .fix_word_i     (fix_word_i),
      .fix_syndrome_i (fix_syndrome_i),
      .word_empty_i   (word_empty_i),
      .word_wdata_i   (word_head_i.wdata),
      .rec_empty_i    (rec_empty_i),
      .rec_word_i     (rec_head_i.word),
      .lane_valid_i   (lane_valid_i),
      .lane_data_i    (lane_data_i),
      .scrub_valid_i  (scrub_valid_i),
      .scrub_overdue_i(scrub_overdue_i),
      .issue_i        (issue),
      .stall_i        (stall),
      .held_i         (held),
      .forward_i      (s1_forward),
      .replay_i       (s1_replay),
      .bank_row_i     (bank_row_i),
      .forward_row_i  (s4_new),
      .payload_o      (s2_data),
      .row_o          (s2_raw),
      .syndrome_o     (s2_syndrome),
      .reported_o     (s2_reported)
  );

  // STAGE 3 AND STAGE 4 ROWS
  cv_sram_row_merge u_merge (
      .clk           (clk),
      .load_i        (s3_load),
      .chain_i       (s3_chain),
      .payload_i     (s2_data),
      .row_i         (s2_raw),
      .word_sel_i    (s3_word_sel),
      .half_sel_i    (s3_half_sel),
      .replay_i      (s3_replay),
      .full_i        (s3_full),
      .encode_i      (s3_encode),
      .strobe_i      (s3_strobe),
      .syndrome_i    (s3_syndrome),
      .pending_i     (s3_pending),
      .current_i     (s3_current),
      .encode_step_i (s3_encode_step),
      .finish_i      (s3_finish),
      .double_error_i(s3_double_error),
      .kept_i        (s3_kept),
      .fixes_i       (s3_fixes),
      .byte_bad_o    (s3_byte_bad),
      .raw_parity_o  (s3_raw_parity),
      .new_row_o     (s4_new),
      .old_row_o     (handoff_row_o),
      .rdata_o       (rsp_rdata_o)
  );

  assign write_data_o = s4_new;

  // WRITE RESPONSES
  cv_sram_queue #(
      .WIDTH    ($bits(b_entry_t)),
      .DEPTH    (B_DEPTH),
      .CHECKED_W($bits(b_entry_t))
  ) u_b_queue (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .push_i             (b_push),
      .push_data_i        (b_push_data),
      .pop_i              (b_pop),
      .head_o             (b_head),
      .empty_o            (b_empty),
      .full_o             (unused_b_queue_full),
      .count_o            (b_count),
      .uncorrectable_o    (b_lost_o),
      .uncorrectable_new_o(b_error_o),
      .tmr_corrected_o    (b_tmr_corrected_o)
  );

  assign b_o = b_head.b;
  assign b_tag_o = b_head.tag;

endmodule
