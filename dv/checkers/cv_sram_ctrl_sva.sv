// Assertions on the SRAM controller's queues, row pipeline order, hand-off and fill.
module cv_sram_ctrl_sva
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,
    input logic rst_por_ni,
    input logic rst_ni,
    input logic sram_ready,
    input logic fill,

    // Lane port
    input logic                     ar_ready,
    input logic                     aw_valid,
    input logic                     aw_ready,
    input logic                     aw_full,
    input logic                     w_valid,
    input logic                     w_ready,
    input logic                     w_full,
    input logic                     r_valid,
    input logic                     r_ready,
    input rsp_r_t                   r,
    input logic   [ORDER_IDX_W-1:0] r_tag,
    input logic                     b_valid,
    input logic                     b_ready,
    input rsp_b_t                   b,
    input logic   [ORDER_IDX_W-1:0] b_tag,

    // Internal ports
    input logic word_ready,
    input logic rec_ready,
    input logic replay_ready,
    input logic word_rsp_valid,

    // Idle flag
    input logic sram_idle,
    input logic merge_idle,

    // Queue pushes against full queues
    input logic r_push,
    input logic r_full,
    input logic fix_push,
    input logic fix_full,
    input logic event_push,
    input logic event_full,
    input logic b_push,
    input logic b_full,

    // Row pipeline
    input logic                       issue,
    input logic                       issue_logged,
    input logic                       handoff_ready,
    input logic                       handoff_valid,
    input row_addr_t                  handoff_row_addr,
    input sram_row_t                  handoff_row,
    input word_mark_e [ROW_WORDS-1:0] handoff_mark,
    input row_stage_t                 s1,
    input row_stage_t                 s2,
    input row_stage_t                 s3,
    input logic                       s3_last,
    input logic                       stall,
    input logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] s3_syndrome,
    input logic [ROW_WORDS-1:0]       s3_recheck,
    input sram_row_t                  s3_raw,
    input logic [ROW_STRB_W-1:0]      s3_strobe,
    input logic                       s3_load,
    input sram_row_t                  s3_row_in,
    input sram_row_t                  s4_new,
    input logic                       s4_valid,
    input logic                       s4_write,
    input row_addr_t                  s4_row_addr,
    input logic                       row_write,
    input row_addr_t                  row_write_addr,

    // Bank arbitration
    input logic                   row_grant,
    input logic [SRAM_BANK_W-1:0] row_bank,
    input logic                   row_scrub,
    input logic                   row_overdue,
    input logic                   read_req,
    input logic                   read_grant,
    input logic [SRAM_BANK_W-1:0] read_bank,

    // Entries that failed their queue check
    input logic ar_lost,
    input logic ar_burst_active,
    input logic ar_pop,
    input logic r_lost,
    input logic fix_lost,
    input logic fix_valid,
    input logic fix_pop,
    input logic aw_lost,
    input logic aw_burst_active,
    input logic aw_pop,
    input logic w_lost,
    input logic beat_take,
    input logic beat_refused,
    input logic b_lost,
    input logic replay_error,
    input logic table_lost,
    input logic fatal,
    input logic queue_post,
    input logic event_valid,
    input event_t event_rec
);

  default clocking cb @(posedge clk);
  endclocking

  // FILL BEFORE READY
  assert property (disable iff (!rst_por_ni) sram_ready |-> !fill);
  assert property (disable iff (!rst_por_ni)
      !sram_ready |-> !(ar_ready || aw_ready || w_ready || word_ready || rec_ready ||
      replay_ready));
  assert property (disable iff (!rst_por_ni) !rst_ni |=> !sram_ready);

  // INPUT QUEUE HANDSHAKES
  assert property (disable iff (!rst_ni) sram_ready && !aw_ready |-> aw_full);
  assert property (disable iff (!rst_ni) sram_ready && !w_ready |-> w_full);
  assert property (disable iff (!rst_ni) aw_valid && aw_full |-> !aw_ready);
  assert property (disable iff (!rst_ni) w_valid && w_full |-> !w_ready);

  // RESPONSES HELD UNTIL TAKEN
  assert property (disable iff (!rst_ni) r_valid && !r_ready |=> r_valid && $stable(
      r
  ) && $stable(
      r_tag
  ));
  assert property (disable iff (!rst_ni) b_valid && !b_ready |=> b_valid && $stable(
      b
  ) && $stable(
      b_tag
  ));

  // NO PUSH INTO A FULL QUEUE
  assert property (disable iff (!rst_ni) r_push |-> !r_full);
  assert property (disable iff (!rst_ni) fix_push |-> !fix_full);
  assert property (disable iff (!rst_ni) event_push |-> !event_full);
  assert property (disable iff (!rst_ni) b_push |-> !b_full);

  // ONE LOGGED RMW START PER CYCLE, HAND-OFF WITH ITS ROW WRITE
  assert property (disable iff (!rst_ni) issue && issue_logged |-> handoff_ready);
  assert property (disable iff (!rst_ni)
      handoff_valid && handoff_ready |-> row_write && (handoff_row_addr == row_write_addr));
  assert property (disable iff (!rst_ni) handoff_valid && !handoff_ready |-> !row_write);
  assert property (disable iff (!rst_ni)
      handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff_row_addr
  ) && $stable(
      handoff_row
  ));

  // STAGE-3 OLD ROW CHECK
  // The checker redoes the old-row check from the stage-3 row and the stage-2 syndromes. A lane
  // write is held to it on a codeword it re-encodes, on one that had an error and across a row
  // with an uncorrectable codeword, and every other operation that reads the row on all of them.
  // A codeword that a lane write takes whole keeps none of its old bits, so it is not re-encoded.
  localparam int unsigned LAST_POSITION = ECC_CODE_W - 1;

  row_words_t s3_words;
  logic [ROW_WORDS-1:0] s3_flipped;
  logic [ROW_WORDS-1:0] s3_clean;
  logic [ROW_WORDS-1:0] s3_uncorrectable;
  logic [ROW_WORDS-1:0] s3_reencoded;
  logic [ROW_WORDS-1:0] s3_covered;
  logic [ROW_WORDS-1:0] s3_may_keep;
  logic s3_lane_write;
  logic s3_reads_row;
  logic s3_finish;

  assign s3_words = row_split(s3_raw);
  assign s3_lane_write = (s3.ctrl.kind == OP_LANE_WRITE);
  assign s3_reads_row = s3.ctrl.touches_row && (s3.ctrl.kind != OP_REPLAY);
  assign s3_finish = s3.valid && s3_last && !stall;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      automatic logic odd = s3_syndrome[word][ECC_SYND_W-1];
      automatic logic [ECC_SYND_W-2:0] position = s3_syndrome[word][ECC_SYND_W-2:0];
      s3_flipped[word] = (^s3_words[word]) != odd;
      s3_clean[word] = (s3_syndrome[word] == '0);
      s3_uncorrectable[word] = !s3_clean[word] && !(odd && (32'(position) <= LAST_POSITION));
      s3_reencoded[word] = (s3_strobe[word*WORD_BYTES+:WORD_BYTES] != '0) && !s3.ctrl.full[word];
    end
    s3_covered = '1;
    if (s3_lane_write && (s3_uncorrectable == '0)) s3_covered = s3_reencoded | ~s3_clean;
    s3_may_keep = (s3_lane_write && s3_reads_row) ? (s3_flipped & ~s3_covered) : '0;
  end

  assert property (disable iff (!rst_ni)
      s3_finish && s3_reads_row && ((s3_flipped & s3_covered) != '0) |=>
      s4_valid && !s4_write && !handoff_valid);

  // The row as stage 3 loaded it, before any upset of the stage flops.
  row_words_t s3_loaded;

  always_ff @(posedge clk) begin
    if (s3_load) s3_loaded <= row_split(s3_row_in);
  end

  // HAND-OFF MARKS
  // Every old codeword leaves clean or with the syndrome class its mark names, and codewords
  // with a single error leave as read only beside an uncorrectable one. The one exception is an
  // unmarked codeword that a lane write may keep with a stage-3 flip: it leaves exactly as the
  // stage-3 row held it, one bit away from the row stage 3 loaded.
  logic [ROW_WORDS-1:0] s4_may_keep;
  row_words_t s4_raw;
  row_words_t s4_loaded;

  always_ff @(posedge clk) begin
    if (s3_finish) begin
      s4_may_keep <= s3_may_keep;
      s4_raw <= s3_words;
      s4_loaded <= s3_loaded;
    end
  end

  row_words_t handoff_words;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] handoff_syndrome;
  logic [ROW_WORDS-1:0] handoff_class_ok;
  logic [ROW_WORDS-1:0] handoff_single;
  logic [ROW_WORDS-1:0] handoff_ue;

  assign handoff_words = row_split(handoff_row);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_handoff_syndrome
    cv_sram_syndrome u_syndrome (
        .word_i    (handoff_words[word]),
        .syndrome_o(handoff_syndrome[word])
    );
  end

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      automatic logic odd = handoff_syndrome[word][ECC_SYND_W-1];
      automatic logic [ECC_SYND_W-2:0] position = handoff_syndrome[word][ECC_SYND_W-2:0];
      unique case (handoff_mark[word])
        MARK_SINGLE: handoff_class_ok[word] = odd && (32'(position) <= LAST_POSITION);
        MARK_UE_ODD: handoff_class_ok[word] = odd && (32'(position) > LAST_POSITION);
        MARK_UE_EVEN: handoff_class_ok[word] = !odd && (position != '0);
        default:
        handoff_class_ok[word] = (handoff_syndrome[word] == '0) ||
            (s4_may_keep[word] && (handoff_words[word] == s4_raw[word]) &&
             ($countones(handoff_words[word] ^ s4_loaded[word]) == 1));
      endcase
      handoff_single[word] = (handoff_mark[word] == MARK_SINGLE);
      handoff_ue[word] = (handoff_mark[word] == MARK_UE_ODD) ||
          (handoff_mark[word] == MARK_UE_EVEN);
    end
  end

  assert property (disable iff (!rst_ni) handoff_valid |-> handoff_class_ok == '1);
  assert property (disable iff (!rst_ni) handoff_valid && (handoff_single != '0) |->
      handoff_ue != '0);
  assert property (disable iff (!rst_ni) handoff_valid && !handoff_ready |=> $stable(handoff_mark));

  // SAME-ROW ORDER
  // A row being written is never held by a younger operation that read it before the write,
  // so no write-back lands over a newer write of the same row.
  // A chained word write holds the row of the write ahead of it and is exempt.
  assert property (disable iff (!rst_ni)
      s4_valid && s4_write && s3.valid && s3.ctrl.touches_row && !s3.chain |->
      s3.ctrl.row_addr != s4_row_addr);
  assert property (disable iff (!rst_ni)
      s4_valid && s4_write && s2.valid && s2.ctrl.touches_row && !s2.chain |->
      s2.ctrl.row_addr != s4_row_addr);
  // A row in stage 4 that writes nothing (a lane write of null strobes) leaves the macro row
  // current, so the younger operation reads it there.
  assert property (disable iff (!rst_ni)
      s4_valid && s4_write && s1.valid && s1.ctrl.touches_row && (s1.ctrl.row_addr == s4_row_addr)
      |-> s1.forward || s1.chain);
  assert property (disable iff (!rst_ni) s1.valid && s1.forward |-> s4_valid);

  // CHAINED WORD WRITES
  // A chain links two word writes of one row in adjacent stages, and the follower enters stage 3
  // with the row the leader leaves for stage 4.
  assert property (disable iff (!rst_ni)
      s1.valid && s1.chain |-> s2.valid && (s2.ctrl.row_addr == s1.ctrl.row_addr) &&
      (s1.ctrl.kind == OP_WORD_WRITE) && (s2.ctrl.kind == OP_WORD_WRITE));
  assert property (disable iff (!rst_ni)
      s2.valid && s2.chain && !stall |-> s3.valid && s3_last &&
      (s3.ctrl.row_addr == s2.ctrl.row_addr) && (s3.ctrl.kind == OP_WORD_WRITE));
  assert property (disable iff (!rst_ni)
      s2.valid && s2.chain && !stall |=> s3.chain && s4_valid && (s3_raw == s4_new));
  assert property (disable iff (!rst_ni) s1.valid && s1.chain |-> !s1.forward);

  // LOST QUEUE ENTRIES
  // A head that failed its check is never served, and only a W beat or a write-back leaves.
  assert property (disable iff (!rst_ni) ar_lost && !ar_burst_active |-> !ar_pop);
  assert property (disable iff (!rst_ni) aw_lost && !aw_burst_active |-> !aw_pop);
  assert property (disable iff (!rst_ni) r_lost |-> !r_valid);
  assert property (disable iff (!rst_ni) b_lost |-> !b_valid);
  assert property (disable iff (!rst_ni) fix_lost |-> !fix_valid && fix_pop);
  assert property (disable iff (!rst_ni) w_lost && beat_take |-> beat_refused);

  // The full-reset request rises only on a lost entry and stands until a reset.
  assert property (disable iff (!rst_ni) fatal |=> fatal);
  assert property (disable iff (!rst_ni)
      !fatal && !(ar_lost || r_lost || aw_lost || b_lost || replay_error || table_lost) |=> !fatal);
  assert property (disable iff (!rst_ni)
      ar_lost || r_lost || aw_lost || b_lost || table_lost |=> fatal);

  // A QUEUE_UE record leaves only from a pending report.
  assert property (disable iff (!rst_ni)
      event_valid && (event_rec.kind == EVT_QUEUE_UE) |-> $past(
      queue_post
  ));

  // REPLAY ROW CHECK
  // A replay row fails when a codeword has left the class of its mark. An unmarked codeword may
  // carry one flip.
  logic [ROW_WORDS-1:0] replay_class_ok;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      automatic logic zero = (s3_syndrome[word] == '0);
      automatic logic odd = s3_syndrome[word][ECC_SYND_W-1];
      automatic logic [ECC_SYND_W-2:0] position = s3_syndrome[word][ECC_SYND_W-2:0];
      unique case (s3.ctrl.mark[word])
        MARK_UE_ODD: replay_class_ok[word] = zero || (odd && (32'(position) > LAST_POSITION));
        MARK_UE_EVEN: replay_class_ok[word] = !odd && (position != '0);
        default: replay_class_ok[word] = zero || (odd && (32'(position) <= LAST_POSITION));
      endcase
      if (s3_recheck[word] && !zero) replay_class_ok[word] = 1'b0;
    end
  end

  assert property (disable iff (!rst_ni)
      s3.valid && s3_last && !stall && (s3.ctrl.kind == OP_REPLAY) |=>
      replay_error == $past(
      replay_class_ok != '1
  ));
  assert property (disable iff (!rst_ni)
      !(s3.valid && s3_last && !stall && (s3.ctrl.kind == OP_REPLAY)) |=> !replay_error);
  assert property (disable iff (!rst_ni) s1.valid && (s1.ctrl.kind != OP_REPLAY) |->
      s1.ctrl.mark == '0);

  // STAGE 3 IS FREE WHEN STAGE 2 MOVES ON
  assert property (disable iff (!rst_ni) s2.valid && s3.valid |-> s3_last);

  // IDLE FLAG
  assert property (disable iff (!rst_ni)
      sram_idle |-> !b_valid && !r_valid && !word_rsp_valid && !handoff_valid);
  assert property (disable iff (!rst_ni) sram_idle |-> sram_ready && merge_idle);

  // REPLAY ROWS BEHIND LANE WRITES
  assert property (disable iff (!rst_ni) replay_ready |-> merge_idle);

  // BANK PORTS
  assert property (disable iff (!rst_ni) row_grant && read_grant |-> row_bank != read_bank);
  assert property (disable iff (!rst_ni)
      row_write && row_grant |-> row_write_addr[SRAM_BANK_W-1:0] != row_bank);
  assert property (disable iff (!rst_ni)
      row_write && read_grant |-> row_write_addr[SRAM_BANK_W-1:0] != read_bank);

  // A patrol read takes only a free bank cycle until overdue.
  assert property (disable iff (!rst_ni)
      row_grant && row_scrub && !row_overdue && read_req |-> read_bank != row_bank);

endmodule

bind cv_sram_ctrl cv_sram_ctrl_sva u_sram_ctrl_sva (
    .clk             (clk),
    .rst_por_ni      (rst_por_ni),
    .rst_ni          (rst_ni),
    .sram_ready      (status.sram_ready),
    .fill            (fill),
    .ar_ready        (lane.ar_ready),
    .aw_valid        (lane.aw_valid),
    .aw_ready        (lane.aw_ready),
    .aw_full         (u_write_merge.aw_full),
    .w_valid         (lane.w_valid),
    .w_ready         (lane.w_ready),
    .w_full          (u_write_merge.w_full),
    .r_valid         (lane.r_valid),
    .r_ready         (lane.r_ready),
    .r               (lane.r),
    .r_tag           (lane.r_tag),
    .b_valid         (lane.b_valid),
    .b_ready         (lane.b_ready),
    .b               (lane.b),
    .b_tag           (lane.b_tag),
    .word_ready      (word.req_ready),
    .rec_ready       (rec.req_ready),
    .replay_ready    (replay.ready),
    .word_rsp_valid  (word.rsp_valid),
    .sram_idle       (idle.sram_idle),
    .merge_idle      (merge_idle),
    .r_push          (u_read_pipe.u_r_queue.push_i),
    .r_full          (u_read_pipe.u_r_queue.full_o),
    .fix_push        (u_read_pipe.u_fix_queue.push_i),
    .fix_full        (u_read_pipe.u_fix_queue.full_o),
    .event_push      (u_read_pipe.u_event_queue.push_i),
    .event_full      (u_read_pipe.u_event_queue.full_o),
    .b_push          (u_row_pipe.u_b_queue.push_i),
    .b_full          (u_row_pipe.u_b_queue.full_o),
    .issue           (u_row_pipe.u_control.issue),
    .issue_logged    (u_row_pipe.u_control.next_op.logged),
    .handoff_ready   (handoff.ready),
    .handoff_valid   (handoff.valid),
    .handoff_row_addr(handoff.row_addr),
    .handoff_row     (handoff.row),
    .handoff_mark    (handoff.mark),
    .s1              (u_row_pipe.u_control.s1_q),
    .s2              (u_row_pipe.u_control.s2_q),
    .s3              (u_row_pipe.u_control.s3_q),
    .s3_last         (u_row_pipe.u_control.s3_last),
    .stall           (u_row_pipe.u_control.stall),
    .s3_syndrome     (u_row_pipe.u_control.syndrome_q),
    .s3_recheck      (u_row_pipe.u_control.old_bad),
    .s3_raw          (u_row_pipe.u_merge.s3_raw_q),
    .s3_strobe       (u_row_pipe.u_control.strobes_q.s3),
    .s3_load         (u_row_pipe.u_merge.load_i && !u_row_pipe.u_merge.chain_i),
    .s3_row_in       (u_row_pipe.u_merge.row_i),
    .s4_new          (u_row_pipe.u_merge.s4_new_q),
    .s4_valid        (u_row_pipe.u_control.s4_q.valid),
    .s4_write        (u_row_pipe.u_control.s4_q.write),
    .s4_row_addr     (u_row_pipe.u_control.s4_q.row_addr),
    .row_write       (row_write),
    .row_write_addr  (row_write_addr),
    .row_grant       (row_grant),
    .row_bank        (row_addr[SRAM_BANK_W-1:0]),
    .row_scrub       (row_scrub),
    .row_overdue     (row_overdue),
    .read_req        (read_req),
    .read_grant      (read_grant),
    .read_bank       (read_addr[SRAM_BANK_W-1:0]),
    .ar_lost         (u_read_pipe.ar_lost),
    .ar_burst_active (u_read_pipe.burst_q.active),
    .ar_pop          (u_read_pipe.ar_pop),
    .r_lost          (u_read_pipe.r_lost),
    .fix_lost        (u_read_pipe.fix_lost),
    .fix_valid       (u_read_pipe.fix_valid_o),
    .fix_pop         (u_read_pipe.u_fix_queue.pop_i),
    .aw_lost         (u_write_merge.aw_lost),
    .aw_burst_active (u_write_merge.burst_q.active),
    .aw_pop          (u_write_merge.aw_pop),
    .w_lost          (u_write_merge.w_lost),
    .beat_take       (u_write_merge.beat_take),
    .beat_refused    (u_write_merge.beat_refused),
    .b_lost          (b_lost),
    .replay_error    (queue_error[QUEUE_REPLAY]),
    .table_lost      (lane.ar_lost),
    .fatal           (u_report.fatal_q),
    .queue_post      (u_report.queue_post),
    .event_valid     (events.valid[0]),
    .event_rec       (events.event_rec[0])
);
