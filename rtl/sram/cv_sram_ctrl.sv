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

  typedef struct packed {
    logic                    write;
    offset_t                 addr;
    logic [STATE_DATA_W-1:0] wdata;
  } word_entry_t;

  // Addresses sit in the low bits, under the queue check bits. Data carries its own.
  typedef struct packed {
    ecc_word_t word;
    offset_t   addr;
  } rec_entry_t;

  // The marks sit in the checked field with the address, which the slot holds in three copies.
  typedef struct packed {
    sram_row_t                  row;
    word_mark_e [ROW_WORDS-1:0] mark;
    row_addr_t                  row_addr;
  } replay_entry_t;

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

  logic [11:0] corrected;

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
  logic [CANDS-1:0] cand_valid;
  op_ctrl_t [CANDS-1:0] cand_ctrl;
  op_data_t [CANDS-1:0] cand_data;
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
      .bank_data_i    (bank_data),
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
      .op_valid_o     (cand_valid[CAND_LANE]),
      .op_ctrl_o      (cand_ctrl[CAND_LANE]),
      .op_data_o      (cand_data[CAND_LANE]),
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
      .push_i         (word.req_valid && word.req_ready),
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
      .push_i         (rec.req_valid && rec.req_ready),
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
      .push_i         (replay.valid && replay.ready),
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

  // A replay row waits until no lane write is left in the write merge. Replay rows go first at
  // the row pipeline, so this keeps replay rows and lane writes in arrival order.
  assign word.req_ready = enable && !word_full;
  assign rec.req_ready  = enable && !rec_full;
  assign replay.ready   = enable && !replay_full && merge_idle;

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

  // ROW REQUESTS
  row_words_t replay_words;
  logic [WORD_SEL_W-1:0] word_sel;
  logic [WORD_SEL_W-1:0] rec_sel;

  // Word-port bytes get their parity from the voted head.
  logic [STATE_DATA_W/8-1:0] word_parity;

  always_comb begin
    for (int unsigned index = 0; index < STATE_DATA_W / 8; index++) begin
      word_parity[index] = ^word_head.wdata[index*8+:8];
    end
  end

  assign replay_words = row_split(replay_head.row);
  assign word_sel = word_head.addr[BANK_SEL_LSB-1:WORD_SEL_LSB];
  assign rec_sel = rec_head.addr[BANK_SEL_LSB-1:WORD_SEL_LSB];

  always_comb begin
    cand_valid[CAND_REPLAY] = !replay_empty;
    cand_ctrl[CAND_REPLAY] = '0;
    cand_ctrl[CAND_REPLAY].kind = OP_REPLAY;
    cand_ctrl[CAND_REPLAY].row_addr = replay_head.row_addr;
    cand_ctrl[CAND_REPLAY].touches_row = 1'b1;
    cand_ctrl[CAND_REPLAY].full = '1;
    cand_ctrl[CAND_REPLAY].mark = replay_head.mark;
    cand_data[CAND_REPLAY].strb = '1;
    cand_data[CAND_REPLAY].parity = '0;
    for (int unsigned index = 0; index < ROW_WORDS; index++) begin
      cand_data[CAND_REPLAY].check[index] = replay_words[index].check;
      cand_data[CAND_REPLAY].data[index]  = replay_words[index].data;
    end

    cand_valid[CAND_FIX] = fix_valid;
    cand_ctrl[CAND_FIX] = '0;
    cand_ctrl[CAND_FIX].kind = OP_FIX;
    cand_ctrl[CAND_FIX].row_addr = fix_row_addr;
    cand_ctrl[CAND_FIX].touches_row = 1'b1;
    cand_ctrl[CAND_FIX].needs_read = 1'b1;
    cand_ctrl[CAND_FIX].word_sel = fix_word;
    cand_data[CAND_FIX] = '0;
    cand_data[CAND_FIX].check[fix_word] = fix_syndrome;

    // A poisoned head touches no row and is answered with an error.
    cand_valid[CAND_WORD] = !word_empty;
    cand_ctrl[CAND_WORD] = '0;
    cand_ctrl[CAND_WORD].kind = word_head.write ? OP_WORD_WRITE : OP_WORD_READ;
    cand_ctrl[CAND_WORD].row_addr = word_head.addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];
    cand_ctrl[CAND_WORD].touches_row = !word_poisoned;
    cand_ctrl[CAND_WORD].needs_read = !word_poisoned;
    cand_ctrl[CAND_WORD].refused = word_poisoned;
    cand_ctrl[CAND_WORD].word_sel = word_sel;
    cand_ctrl[CAND_WORD].half_sel = word_head.addr[$clog2(STATE_DATA_W/8)];
    cand_ctrl[CAND_WORD].encode = (word_head.write && !word_poisoned) ?
        ROW_WORDS'(1) << word_sel : '0;
    cand_data[CAND_WORD].strb = (word_head.write && !word_poisoned) ?
        ROW_STRB_W'(8'hff) << (8 * {word_sel, cand_ctrl[CAND_WORD].half_sel}) : '0;
    cand_data[CAND_WORD].parity = {ROW_WORDS * HALVES{word_parity}};
    cand_data[CAND_WORD].check = '0;
    cand_data[CAND_WORD].data = {ROW_WORDS * HALVES{word_head.wdata}};

    cand_valid[CAND_REC] = !rec_empty;
    cand_ctrl[CAND_REC] = '0;
    cand_ctrl[CAND_REC].kind = OP_REC_WRITE;
    cand_ctrl[CAND_REC].row_addr = rec_head.addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];
    cand_ctrl[CAND_REC].touches_row = 1'b1;
    cand_ctrl[CAND_REC].needs_read = 1'b1;
    cand_ctrl[CAND_REC].word_sel = rec_sel;
    cand_ctrl[CAND_REC].full = ROW_WORDS'(1) << rec_sel;
    cand_data[CAND_REC].strb = ROW_STRB_W'({WORD_BYTES{1'b1}}) << (WORD_BYTES * rec_sel);
    cand_data[CAND_REC].parity = '0;
    cand_data[CAND_REC].check = {ROW_WORDS{rec_head.word.check}};
    cand_data[CAND_REC].data = {ROW_WORDS{rec_head.word.data}};

    cand_valid[CAND_SCRUB] = scrub_valid;
    cand_ctrl[CAND_SCRUB] = '0;
    cand_ctrl[CAND_SCRUB].kind = OP_SCRUB;
    cand_ctrl[CAND_SCRUB].row_addr = scrub_row_addr;
    cand_ctrl[CAND_SCRUB].touches_row = 1'b1;
    cand_ctrl[CAND_SCRUB].needs_read = 1'b1;
    cand_ctrl[CAND_SCRUB].overdue = scrub_overdue;
    cand_data[CAND_SCRUB] = '0;
  end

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
      .cand_valid_i      (cand_valid),
      .cand_ctrl_i       (cand_ctrl),
      .cand_data_i       (cand_data),
      .cand_take_o       (cand_take),
      .read_req_o        (row_req),
      .read_row_addr_o   (row_addr),
      .read_scrub_o      (row_scrub),
      .read_overdue_o    (row_overdue),
      .read_grant_i      (row_grant),
      .bank_data_i       (bank_data),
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
      .tmr_corrected_o   (corrected[7])
  );

  // IDLE FLAG
  assign idle.sram_idle = enable && word_empty && rec_empty && replay_empty && merge_idle &&
      read_idle && row_idle;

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
      .tmr_corrected_o(corrected[8])
  );

  // BANKS
  // An armed injection flips one or two stored bits of the next row write to the row that holds
  // its byte offset, after the row is encoded. Fill writes are not row writes.
  row_addr_t inject_row_addr;
  sram_row_t inject_flip;
  logic inject_hit;
  logic unused_inject_offset;

  assign inject_row_addr = inject.sram_addr[SRAM_OFFSET_W-1:BANK_SEL_LSB];
  assign unused_inject_offset = ^inject.sram_addr[BANK_SEL_LSB-1:0];
  assign inject_hit = inject.sram_arm && row_write && (row_write_addr == inject_row_addr);
  assign inject.sram_fired = inject_hit;

  always_comb begin
    inject_flip = '0;
    if (inject_hit) begin
      inject_flip[inject.flip_bit0] = 1'b1;
      if (inject.flip_two) begin
        inject_flip[inject.flip_bit1] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < SRAM_BANKS; bank++) begin : g_bank
    logic row_read;
    logic lane_read;
    logic bank_write;
    logic [ROW_W-1:0] read_row;

    assign row_read = row_grant && (row_addr[SRAM_BANK_W-1:0] == SRAM_BANK_W'(bank));
    assign lane_read = read_grant && (read_addr[SRAM_BANK_W-1:0] == SRAM_BANK_W'(bank));
    assign bank_write = row_write && (row_write_addr[SRAM_BANK_W-1:0] == SRAM_BANK_W'(bank));
    assign read_row = row_read ? ROW_W'(row_addr[SRAM_ROW_ADDR_W-1:SRAM_BANK_W]) :
        ROW_W'(read_addr[SRAM_ROW_ADDR_W-1:SRAM_BANK_W]);

    cv_sram_bank #(
        .ROWS(ROWS)
    ) u_bank (
        .clk         (clk),
        .fill_i      (fill),
        .fill_row_i  (fill_row),
        .write_i     (bank_write),
        .write_row_i (ROW_W'(row_write_addr[SRAM_ROW_ADDR_W-1:SRAM_BANK_W])),
        .write_data_i(row_write_data),
        .write_flip_i(inject_flip),
        .read_i      (row_read || lane_read),
        .read_row_i  (read_row),
        .read_data_o (bank_data[bank])
    );
  end

  // FULL-RESET AND ROLLBACK REQUESTS
  // A lost AR, R, AW or B entry carried the order tag that routes its response, so the lanes
  // would wait for it for ever. A read lost in the router's AR table took its burst length with
  // it. A replay row that does not decode leaves memory unlike its checkpoint image. The
  // full-reset request stands until a reset. A refused W beat, and a lane write dropped for
  // upset data, lost lane data that a rollback restores.
  logic fatal_q;

  assign queue_error[QUEUE_AR_TABLE] = lane.ar_lost;

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_fatal (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (fatal_q || read_lost || merge_lost || b_lost || queue_error[QUEUE_REPLAY] ||
                   queue_error[QUEUE_AR_TABLE]),
      .q_o        (fatal_q),
      .corrected_o(corrected[10])
  );

  assign idle.sram_fatal = fatal_q;
  assign idle.sram_rollback = queue_error[QUEUE_W] || row_rollback;

  // QUEUE ERROR REPORTS
  logic [QUEUES-1:0] queue_pending_q;
  logic [QUEUES-1:0] queue_pending_d;
  logic [QUEUES-1:0] queue_pick;
  logic [$clog2(QUEUES)-1:0] queue_number;
  logic queue_post;
  event_t queue_event;

  always_comb begin
    queue_pick   = '0;
    queue_number = '0;
    for (int queue = QUEUES - 1; queue >= 0; queue--) begin
      if (queue_pending_q[queue]) begin
        queue_pick   = QUEUES'(1) << queue;
        queue_number = $clog2(QUEUES)'(queue);
      end
    end
  end

  assign queue_post = (queue_pending_q != '0) && !access_valid;
  assign queue_pending_d = (queue_pending_q & ~(queue_post ? queue_pick : '0)) | queue_error;
  assign queue_event = '{
          kind: EVT_QUEUE_UE,
          lane: '0,
          addr: AXI_ADDR_W'(queue_number),
          syndrome: '0
      };

  cv_tmr_reg #(
      .WIDTH(QUEUES)
  ) u_queue_pending (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (queue_pending_d),
      .q_o        (queue_pending_q),
      .corrected_o(corrected[11])
  );

  // EVENTS
  // Row-pipeline access events go first, then queue error reports. Read-pipeline events wait in
  // their queue, which the read pipeline keeps from overflowing.
  logic   [1:0] event_valid_q;
  logic   [1:0] event_valid_d;
  event_t [1:0] event_rec_q;

  assign read_event_take = read_event_valid && !access_valid && !queue_post;
  assign event_valid_d   = {patrol_valid, access_valid || queue_post || read_event_valid};

  cv_tmr_reg #(
      .WIDTH(2)
  ) u_event_valid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (event_valid_d),
      .q_o        (event_valid_q),
      .corrected_o(corrected[9])
  );

  always_ff @(posedge clk) begin
    if (access_valid) begin
      event_rec_q[0] <= access_event;
    end else if (queue_post) begin
      event_rec_q[0] <= queue_event;
    end else begin
      event_rec_q[0] <= read_event;
    end
    event_rec_q[1] <= patrol_event;
  end

  assign events.valid = event_valid_q;
  assign events.event_rec = event_rec_q;

  assign tmr_corrected_o = |corrected;

endmodule
