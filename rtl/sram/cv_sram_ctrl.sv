// Shared SRAM controller: eight SECDED-protected banks, lane and internal ports, patrol.
module cv_sram_ctrl
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input  logic                     clk,
    input  logic                     rst_por_ni,
    input  logic                     rst_ni,
           cv_cfg_if.unit            cfg,
           cv_sram_if.ctrl           lane,
           cv_sram_word_if.ctrl      word,
           cv_sram_rec_if.ctrl       rec,
           cv_sram_row_if.sink       replay,
           cv_undo_handoff_if.source handoff,
           cv_event_if.source        events,
           cv_status_if.sram         status,
           cv_drain_if.sram          idle,
           cv_inject_if.sram         inject,
    output logic                     tmr_corrected_o
);

  localparam int unsigned ROWS = SRAM_BYTES / ROW_BYTES / SRAM_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam offset_t OFFSET_MASK = offset_t'(SRAM_BYTES - 1);
  localparam row_addr_t ROW_ADDR_MASK = row_addr_t'(ROWS * SRAM_BANKS - 1);

  if ((SRAM_BYTES & (SRAM_BYTES - 1)) != 0 || SRAM_BYTES > SRAM_BYTES_FULL ||
      SRAM_BYTES < 2 * SYS_AREA_BYTES) begin : g_bad_size
    $error("cv_sram_ctrl: SRAM_BYTES must be a power of two from 32 KiB to 1 MiB");
  end

  // Queue numbers of the QUEUE_UE event
  localparam int unsigned QUEUE_AR = 0;
  localparam int unsigned QUEUE_R = 1;
  localparam int unsigned QUEUE_FIX = 2;
  localparam int unsigned QUEUE_AW = 3;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned QUEUE_B = 5;
  localparam int unsigned QUEUE_REPLAY = 6;
  localparam int unsigned QUEUE_ROW_DATA = 7;
  localparam int unsigned QUEUE_WORD = 8;
  localparam int unsigned QUEUE_AR_TABLE = 9;  // reported by the router
  localparam int unsigned QUEUES = 10;

  localparam int unsigned UNITS = 11;

  logic [UNITS-1:0] corrected;

  // LOST QUEUE ENTRIES
  logic read_lost;
  logic merge_lost;
  logic b_lost;
  logic [QUEUES-1:0] queue_error;

  // POWER-ON FILL
  logic enable;
  logic fill;
  logic [ROW_W-1:0] fill_row;

  cv_sram_fill #(
      .ROWS(ROWS)
  ) u_fill (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .fill_o         (fill),
      .fill_row_o     (fill_row),
      .ready_o        (enable),
      .tmr_corrected_o(corrected[0])
  );

  assign status.sram_ready = enable;

  // BANK TRAFFIC
  sram_row_t [SRAM_BANKS-1:0] bank_data;
  sram_row_t row_data;
  sram_row_t read_data;
  logic read_req;
  row_addr_t read_addr;
  logic read_grant;
  logic row_req;
  row_addr_t row_addr;
  logic row_scrub;
  logic row_overdue;
  logic row_grant;
  logic row_write;
  row_addr_t row_write_addr;
  sram_row_t row_write_data;

  // LANE READS
  logic read_event_valid;
  event_t read_event;
  logic read_event_take;
  logic read_idle;
  logic fix_valid;
  row_addr_t fix_row_addr;
  logic [WORD_SEL_W-1:0] fix_word;
  logic [ECC_SYND_W-1:0] fix_syndrome;
  logic lane_valid;
  op_ctrl_t lane_ctrl;
  op_data_t lane_data;
  logic [CANDS-1:0] cand_take;

  cv_sram_read_pipe #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_read_pipe (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .ar_valid_i     (lane.ar_valid),
      .ar_ready_o     (lane.ar_ready),
      .ar_i           (lane.ar),
      .ar_tag_i       (lane.ar_tag),
      .read_req_o     (read_req),
      .read_row_addr_o(read_addr),
      .read_grant_i   (read_grant),
      .bank_row_i     (read_data),
      .r_valid_o      (lane.r_valid),
      .r_ready_i      (lane.r_ready),
      .r_o            (lane.r),
      .r_tag_o        (lane.r_tag),
      .fix_valid_o    (fix_valid),
      .fix_row_addr_o (fix_row_addr),
      .fix_word_o     (fix_word),
      .fix_syndrome_o (fix_syndrome),
      .fix_take_i     (cand_take[CAND_FIX]),
      .event_valid_o  (read_event_valid),
      .event_o        (read_event),
      .event_take_i   (read_event_take),
      .lost_o         (read_lost),
      .queue_error_o  ({queue_error[QUEUE_FIX], queue_error[QUEUE_R], queue_error[QUEUE_AR]}),
      .idle_o         (read_idle),
      .tmr_corrected_o(corrected[1])
  );

  // LANE WRITES
  logic merge_idle;

  cv_sram_write_merge #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_write_merge (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .aw_valid_i     (lane.aw_valid),
      .aw_ready_o     (lane.aw_ready),
      .aw_i           (lane.aw),
      .aw_tag_i       (lane.aw_tag),
      .w_valid_i      (lane.w_valid),
      .w_ready_o      (lane.w_ready),
      .w_i            (lane.w),
      .w_count_o      (lane.w_count),
      .op_valid_o     (lane_valid),
      .op_ctrl_o      (lane_ctrl),
      .op_data_o      (lane_data),
      .op_take_i      (cand_take[CAND_LANE]),
      .lost_o         (merge_lost),
      .queue_error_o  ({queue_error[QUEUE_W], queue_error[QUEUE_AW]}),
      .idle_o         (merge_idle),
      .tmr_corrected_o(corrected[2])
  );

  // INTERNAL PORTS
  word_entry_t word_head;
  rec_entry_t rec_head;
  replay_entry_t replay_head;
  logic word_empty;
  logic word_full;
  logic rec_empty;
  logic rec_full;
  logic replay_empty;
  logic replay_full;
  logic word_push;
  logic rec_push;
  logic replay_push;

  // Two entries, so a request is taken in every cycle while the head issues. The head is held in
  // three copies and the entry behind it under check bits.
  logic [1:0] unused_word_slot_count;
  logic word_poisoned;

  cv_sram_queue #(
      .WIDTH    ($bits(word_entry_t)),
      .DEPTH    (2),
      .CHECKED_W($bits(word_entry_t))
  ) u_word_slot (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (word_push),
      .push_data_i    ({word.req_write, word.req_addr & OFFSET_MASK, word.req_wdata}),
      .pop_i          (cand_take[CAND_WORD]),
      .head_o         (word_head),
      .empty_o        (word_empty),
      .full_o         (word_full),
      .count_o        (unused_word_slot_count),
      .uncorrectable_o    (word_poisoned),
      .uncorrectable_new_o(queue_error[QUEUE_WORD]),
      .tmr_corrected_o(corrected[3])
  );

  logic unused_rec_slot_count;
  logic [1:0] unused_rec_slot_check;

  cv_sram_queue #(
      .WIDTH    ($bits(rec_entry_t)),
      .DEPTH    (1),
      .CHECKED_W(SRAM_OFFSET_W)
  ) u_rec_slot (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (rec_push),
      .push_data_i    ({rec.req_word, rec.req_addr & OFFSET_MASK}),
      .pop_i          (cand_take[CAND_REC]),
      .head_o         (rec_head),
      .empty_o        (rec_empty),
      .full_o         (rec_full),
      .count_o        (unused_rec_slot_count),
      .uncorrectable_o    (unused_rec_slot_check[0]),
      .uncorrectable_new_o(unused_rec_slot_check[1]),
      .tmr_corrected_o(corrected[4])
  );

  logic unused_replay_slot_count;
  logic [1:0] unused_replay_slot_check;

  cv_sram_queue #(
      .WIDTH    ($bits(replay_entry_t)),
      .DEPTH    (1),
      .CHECKED_W($bits(replay_entry_t) - ROW_BITS)
  ) u_replay_slot (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (replay_push),
      .push_data_i    ({replay.row, replay.mark, replay.row_addr & ROW_ADDR_MASK}),
      .pop_i          (cand_take[CAND_REPLAY]),
      .head_o         (replay_head),
      .empty_o        (replay_empty),
      .full_o         (replay_full),
      .count_o        (unused_replay_slot_count),
      .uncorrectable_o    (unused_replay_slot_check[0]),
      .uncorrectable_new_o(unused_replay_slot_check[1]),
      .tmr_corrected_o(corrected[5])
  );

  // PATROL
  logic scrub_valid;
  row_addr_t scrub_row_addr;
  logic scrub_overdue;
  logic unused_due;

  cv_scrubber #(
      .ROWS(ROWS)
  ) u_scrubber (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .interval_i     (cfg.scrub_interval),
      .req_valid_o    (scrub_valid),
      .req_row_addr_o (scrub_row_addr),
      .req_overdue_o  (scrub_overdue),
      .req_take_i     (cand_take[CAND_SCRUB]),
      .due_o          (unused_due),
      .tmr_corrected_o(corrected[6])
  );

  // ROW PIPELINE
  logic   row_idle;
  logic   row_rollback;
  logic   access_valid;
  event_t access_event;
  logic   patrol_valid;
  event_t patrol_event;

  cv_sram_row_pipe u_row_pipe (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .enable_i          (enable),
      .replay_empty_i    (replay_empty),
      .replay_head_i     (replay_head),
      .fix_valid_i       (fix_valid),
      .fix_row_addr_i    (fix_row_addr),
      .fix_word_i        (fix_word),
      .fix_syndrome_i    (fix_syndrome),
      .word_empty_i      (word_empty),
      .word_head_i       (word_head),
      .word_poisoned_i   (word_poisoned),
      .rec_empty_i       (rec_empty),
      .rec_head_i        (rec_head),
      .lane_valid_i      (lane_valid),
      .lane_ctrl_i       (lane_ctrl),
      .lane_data_i       (lane_data),
      .scrub_valid_i     (scrub_valid),
      .scrub_row_addr_i  (scrub_row_addr),
      .scrub_overdue_i   (scrub_overdue),
      .cand_take_o       (cand_take),
      .read_req_o        (row_req),
      .read_row_addr_o   (row_addr),
      .read_scrub_o      (row_scrub),
      .read_overdue_o    (row_overdue),
      .read_grant_i      (row_grant),
      .bank_row_i        (row_data),
      .write_o           (row_write),
      .write_row_addr_o  (row_write_addr),
      .write_data_o      (row_write_data),
      .handoff_ready_i   (handoff.ready),
      .handoff_valid_o   (handoff.valid),
      .handoff_row_addr_o(handoff.row_addr),
      .handoff_row_o     (handoff.row),
      .handoff_mark_o    (handoff.mark),
      .b_valid_o         (lane.b_valid),
      .b_ready_i         (lane.b_ready),
      .b_o               (lane.b),
      .b_tag_o           (lane.b_tag),
      .b_lost_o          (b_lost),
      .b_error_o         (queue_error[QUEUE_B]),
      .replay_error_o    (queue_error[QUEUE_REPLAY]),
      .data_error_o      (queue_error[QUEUE_ROW_DATA]),
      .data_rollback_o   (row_rollback),
      .rsp_valid_o       (word.rsp_valid),
      .rsp_rdata_o       (word.rsp_rdata),
      .rsp_error_o       (word.rsp_error),
      .rec_written_o     (rec.req_done),
      .access_valid_o    (access_valid),
      .access_event_o    (access_event),
      .patrol_valid_o    (patrol_valid),
      .patrol_event_o    (patrol_event),
      .idle_o            (row_idle),
      .tmr_corrected_o   (corrected[7]),
      .b_tmr_corrected_o (corrected[8])
  );

  // BANK ARBITRATION
  cv_sram_arb u_arb (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .row_req_i      (row_req),
      .row_bank_i     (row_addr[SRAM_BANK_W-1:0]),
      .row_scrub_i    (row_scrub),
      .row_overdue_i  (row_overdue),
      .row_grant_o    (row_grant),
      .read_req_i     (read_req),
      .read_bank_i    (read_addr[SRAM_BANK_W-1:0]),
      .read_grant_o   (read_grant),
      .write_i        (row_write),
      .write_bank_i   (row_write_addr[SRAM_BANK_W-1:0]),
      .tmr_corrected_o(corrected[9])
  );

  // BANK ROWS AND INJECTION
  sram_row_t inject_flip;

  cv_sram_bank_mux u_bank_mux (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .row_grant_i     (row_grant),
      .row_bank_i      (row_addr[SRAM_BANK_W-1:0]),
      .read_grant_i    (read_grant),
      .read_bank_i     (read_addr[SRAM_BANK_W-1:0]),
      .bank_data_i     (bank_data),
      .row_data_o      (row_data),
      .read_data_o     (read_data),
      .write_i         (row_write),
      .write_row_addr_i(row_write_addr),
      .inject_arm_i    (inject.sram_arm),
      .inject_addr_i   (inject.sram_addr),
      .inject_bit0_i   (inject.flip_bit0),
      .inject_bit1_i   (inject.flip_bit1),
      .inject_two_i    (inject.flip_two),
      .write_flip_o    (inject_flip),
      .inject_fired_o  (inject.sram_fired),
      .tmr_corrected_o (corrected[10])
  );

  // BANKS
  for (genvar bank = 0; bank < SRAM_BANKS; bank++) begin : g_bank
    cv_sram_bank #(
        .ROWS(ROWS),
        .BANK(bank)
    ) u_bank (
        .clk         (clk),
        .fill_i      (fill),
        .fill_row_i  (fill_row),
        .row_grant_i (row_grant),
        .row_addr_i  (row_addr),
        .read_grant_i(read_grant),
        .read_addr_i (read_addr),
        .write_i     (row_write),
        .write_addr_i(row_write_addr),
        .write_data_i(row_write_data),
        .write_flip_i(inject_flip),
        .read_data_o (bank_data[bank])
    );
  end

  // REPORTS
  assign queue_error[QUEUE_AR_TABLE] = lane.ar_lost;

  cv_sram_report #(
      .QUEUES(QUEUES),
      .UNITS (UNITS)
  ) u_report (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .enable_i          (enable),
      .word_valid_i      (word.req_valid),
      .rec_valid_i       (rec.req_valid),
      .replay_valid_i    (replay.valid),
      .word_full_i       (word_full),
      .rec_full_i        (rec_full),
      .replay_full_i     (replay_full),
      .word_ready_o      (word.req_ready),
      .rec_ready_o       (rec.req_ready),
      .replay_ready_o    (replay.ready),
      .word_push_o       (word_push),
      .rec_push_o        (rec_push),
      .replay_push_o     (replay_push),
      .word_empty_i      (word_empty),
      .rec_empty_i       (rec_empty),
      .replay_empty_i    (replay_empty),
      .merge_idle_i      (merge_idle),
      .read_idle_i       (read_idle),
      .row_idle_i        (row_idle),
      .sram_idle_o       (idle.sram_idle),
      .read_lost_i       (read_lost),
      .merge_lost_i      (merge_lost),
      .b_lost_i          (b_lost),
      .replay_error_i    (queue_error[QUEUE_REPLAY]),
      .table_lost_i      (queue_error[QUEUE_AR_TABLE]),
      .w_refused_i       (queue_error[QUEUE_W]),
      .row_rollback_i    (row_rollback),
      .queue_error_i     (queue_error),
      .sram_fatal_o      (idle.sram_fatal),
      .sram_rollback_o   (idle.sram_rollback),
      .access_valid_i    (access_valid),
      .access_event_i    (access_event),
      .patrol_valid_i    (patrol_valid),
      .patrol_event_i    (patrol_event),
      .read_event_valid_i(read_event_valid),
      .read_event_i      (read_event),
      .read_event_take_o (read_event_take),
      .event_valid_o     (events.valid),
      .event_rec_o       (events.event_rec),
      .unit_corrected_i  (corrected),
      .tmr_corrected_o   (tmr_corrected_o)
  );

endmodule
