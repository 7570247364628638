// Row pipeline control: requester select, same-row order, triplicated stages and row results.
module cv_sram_row_control
  import cv_pkg::*;
  import cv_row_pkg::*;
#(
    parameter  int unsigned B_DEPTH   = 8,
    localparam int unsigned B_COUNT_W = $clog2(B_DEPTH + 1)
) (
    input logic clk,
    input logic rst_ni,
    input logic enable_i,

    // Requesters
    input  logic                        replay_empty_i,
    input  row_addr_t                   replay_row_addr_i,
    input  word_mark_e [ ROW_WORDS-1:0] replay_mark_i,
    input  logic                        fix_valid_i,
    input  row_addr_t                   fix_row_addr_i,
    input  logic       [WORD_SEL_W-1:0] fix_word_i,
    input  logic                        word_empty_i,
    input  logic                        word_write_i,
    input  offset_t                     word_addr_i,
    input  logic                        word_poisoned_i,
    input  logic                        rec_empty_i,
    input  offset_t                     rec_addr_i,
    input  logic                        lane_valid_i,
    input  op_ctrl_t                    lane_ctrl_i,
    input  logic       [ROW_STRB_W-1:0] lane_strb_i,
    input  logic                        scrub_valid_i,
    input  row_addr_t                   scrub_row_addr_i,
    input  logic                        scrub_overdue_i,
    output logic       [     CANDS-1:0] cand_take_o,

    // Bank read and write
    output logic      read_req_o,
    output row_addr_t read_row_addr_o,
    output logic      read_scrub_o,
    output logic      read_overdue_o,
    input  logic      read_grant_i,
    output logic      write_o,
    output row_addr_t write_row_addr_o,

    // Stages 1 and 2 in the fetch part
    output logic                                 issue_o,
    output logic                                 stall_o,
    output logic                                 held_o,
    output logic                                 s1_forward_o,
    output logic                                 s1_replay_o,
    input  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_i,
    input  logic [ROW_WORDS-1:0]                 reported_i,

    // Stage 3 in the merge part
    output logic                                  load_o,
    output logic                                  chain_o,
    output logic [WORD_SEL_W-1:0]                 word_sel_o,
    output logic                                  half_sel_o,
    output logic                                  replay_o,
    output logic [ ROW_WORDS-1:0]                 full_o,
    output logic [ ROW_WORDS-1:0]                 encode_o,
    output logic [ROW_STRB_W-1:0]                 strobe_o,
    output logic [ ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_o,
    output logic [ ROW_WORDS-1:0]                 pending_o,
    output logic [WORD_SEL_W-1:0]                 current_o,
    output logic                                  encode_step_o,
    output logic                                  finish_o,
    output logic [ ROW_WORDS-1:0]                 double_error_o,
    output logic [ ROW_WORDS-1:0]                 kept_o,
    output logic [ ROW_WORDS-1:0]                 fixes_o,
    input  logic [ROW_STRB_W-1:0]                 byte_bad_i,
    input  logic [ ROW_WORDS-1:0]                 raw_parity_i,

    // Undo-log hand-off
    input  logic                       handoff_ready_i,
    output logic                       handoff_valid_o,
    output row_addr_t                  handoff_row_addr_o,
    output word_mark_e [ROW_WORDS-1:0] handoff_mark_o,

    // Write response queue
    output logic                     b_push_o,
    output b_entry_t                 b_push_data_o,
    input  logic     [B_COUNT_W-1:0] b_count_i,
    input  logic                     b_empty_i,
    input  logic                     b_lost_i,
    output logic                     b_valid_o,
    input  logic                     b_ready_i,
    output logic                     b_pop_o,

    // A replay row that does not decode
    output logic replay_error_o,

    // A row operation dropped for upset data, and whether it was a lane write
    output logic data_error_o,
    output logic data_rollback_o,

    // Word port responses
    output logic rsp_valid_o,
    output logic rsp_error_o,

    // Record written to its bank
    output logic rec_written_o,

    // Events
    output logic   access_valid_o,
    output event_t access_event_o,
    output logic   patrol_valid_o,
    output event_t patrol_event_o,

    output logic idle_o,
    output logic tmr_corrected_o
);

  localparam int unsigned HOLD_W = 2;

  typedef struct packed {
    logic                   valid;
    row_op_e                kind;
    row_addr_t              row_addr;
    logic                   write;
    logic                   handoff;
    logic                   b_push;
    logic                   rsp;
    logic                   error;
    logic                   upset;     // dropped, so a row forwarded from here is tainted
    logic [AXI_ID_W-1:0]    id;
    logic [ORDER_IDX_W-1:0] tag;
  } done_t;

  typedef struct packed {
    logic [HOLD_W-1:0] hold;
    logic              burst_error;
  } misc_t;

  // The row bytes travel in plain flops in the fetch and merge parts, the strobes apart and
  // triplicated.
  typedef struct packed {
    logic [ROW_STRB_W-1:0] s1;
    logic [ROW_STRB_W-1:0] s2;
    logic [ROW_STRB_W-1:0] s3;
  } strobes_t;

  logic [5:0] corrected;

  row_stage_t s1_q;
  row_stage_t s2_q;
  row_stage_t s3_q;
  row_stage_t s1_d;
  row_stage_t s2_d;
  row_stage_t s3_d;
  logic [ROW_WORDS-1:0] pending_q;
  logic [ROW_WORDS-1:0] pending_d;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_q;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_next;
  logic [ROW_WORDS-1:0] reported_q;
  logic [ROW_WORDS-1:0] reported_next;
  done_t s4_q;
  done_t s4_d;
  misc_t misc_q;
  misc_t misc_d;

  strobes_t strobes_q;
  strobes_t strobes_d;
  word_mark_e [ROW_WORDS-1:0] s4_mark_q;

  logic s3_last;
  logic s3_advance;

  // HAND-OFF STALL
  // A logged row write waits in stage 4 until the undo log is ready, and every stage behind it
  // holds.
  logic stall;
  logic s4_done;

  assign stall   = s4_q.valid && s4_q.handoff && !handoff_ready_i;
  assign s4_done = s4_q.valid && !stall;

  // ROW REQUESTS
  logic [CANDS-1:0] cand_valid;
  op_ctrl_t [CANDS-1:0] cand_ctrl;
  logic [CANDS-1:0][ROW_STRB_W-1:0] cand_strb;
  logic [WORD_SEL_W-1:0] word_sel;
  logic [WORD_SEL_W-1:0] rec_sel;
  logic unused_rec_offset;

  assign word_sel = word_addr_i[BANK_SEL_LSB-1:WORD_SEL_LSB];
  assign rec_sel = rec_addr_i[BANK_SEL_LSB-1:WORD_SEL_LSB];
  assign unused_rec_offset = ^rec_addr_i[WORD_SEL_LSB-1:0];

  always_comb begin
    cand_valid[CAND_REPLAY] = !replay_empty_i;
    cand_ctrl[CAND_REPLAY] = '0;
    cand_ctrl[CAND_REPLAY].kind = OP_REPLAY;
    cand_ctrl[CAND_REPLAY].row_addr = replay_row_addr_i;
    cand_ctrl[CAND_REPLAY].touches_row = 1'b1;
    cand_ctrl[CAND_REPLAY].full = '1;
    cand_ctrl[CAND_REPLAY].mark = replay_mark_i;
    cand_strb[CAND_REPLAY] = '1;

    cand_valid[CAND_FIX] = fix_valid_i;
    cand_ctrl[CAND_FIX] = '0;
    cand_ctrl[CAND_FIX].kind = OP_FIX;
    cand_ctrl[CAND_FIX].row_addr = fix_row_addr_i;
    cand_ctrl[CAND_FIX].touches_row = 1'b1;
    cand_ctrl[CAND_FIX].needs_read = 1'b1;
    cand_ctrl[CAND_FIX].word_sel = fix_word_i;
    cand_strb[CAND_FIX] = '0;

    // A poisoned head touches no row and is answered with an error.
    cand_valid[CAND_WORD] = !word_empty_i;
    cand_ctrl[CAND_WORD] = '0;
    cand_ctrl[CAND_WORD].kind = word_write_i ? OP_WORD_WRITE : OP_WORD_READ;
    cand_ctrl[CAND_WORD].row_addr = word_addr_i[SRAM_OFFSET_W-1:BANK_SEL_LSB];
    cand_ctrl[CAND_WORD].touches_row = !word_poisoned_i;
    cand_ctrl[CAND_WORD].needs_read = !word_poisoned_i;
    cand_ctrl[CAND_WORD].refused = word_poisoned_i;
    cand_ctrl[CAND_WORD].word_sel = word_sel;
    cand_ctrl[CAND_WORD].half_sel = word_addr_i[$clog2(STATE_DATA_W/8)];
    cand_ctrl[CAND_WORD].encode = (word_write_i && !word_poisoned_i) ?
        ROW_WORDS'(1) << word_sel : '0;
    cand_strb[CAND_WORD] = (word_write_i && !word_poisoned_i) ?
        ROW_STRB_W'(8'hff) << (8 * {word_sel, cand_ctrl[CAND_WORD].half_sel}) : '0;

    cand_valid[CAND_REC] = !rec_empty_i;
    cand_ctrl[CAND_REC] = '0;
    cand_ctrl[CAND_REC].kind = OP_REC_WRITE;
    cand_ctrl[CAND_REC].row_addr = rec_addr_i[SRAM_OFFSET_W-1:BANK_SEL_LSB];
    cand_ctrl[CAND_REC].touches_row = 1'b1;
    cand_ctrl[CAND_REC].needs_read = 1'b1;
    cand_ctrl[CAND_REC].word_sel = rec_sel;
    cand_ctrl[CAND_REC].full = ROW_WORDS'(1) << rec_sel;
    cand_strb[CAND_REC] = ROW_STRB_W'({WORD_BYTES{1'b1}}) << (WORD_BYTES * rec_sel);

    cand_valid[CAND_LANE] = lane_valid_i;
    cand_ctrl[CAND_LANE] = lane_ctrl_i;
    cand_strb[CAND_LANE] = lane_strb_i;

    cand_valid[CAND_SCRUB] = scrub_valid_i;
    cand_ctrl[CAND_SCRUB] = '0;
    cand_ctrl[CAND_SCRUB].kind = OP_SCRUB;
    cand_ctrl[CAND_SCRUB].row_addr = scrub_row_addr_i;
    cand_ctrl[CAND_SCRUB].touches_row = 1'b1;
    cand_ctrl[CAND_SCRUB].needs_read = 1'b1;
    cand_ctrl[CAND_SCRUB].overdue = scrub_overdue_i;
    cand_strb[CAND_SCRUB] = '0;
  end

  // REQUESTER SELECT
  logic [PICK_W-1:0] pick;
  logic pick_valid;
  op_ctrl_t next_op;

  assign pick = row_pick(cand_valid, cand_ctrl[CAND_SCRUB].overdue);
  assign pick_valid = enable_i && (cand_valid != '0);
  assign next_op = cand_ctrl[pick];

  // SAME-ROW ORDER
  // A row in stage 1 or 2, or in stage 3 before its last cycle, holds a younger request back.
  // In its last stage-3 cycle the row is taken from stage 4 one cycle later instead of the macro.
  // A word write may follow a word write of its row straight from stage 1 (a chain). It reads
  // no bank and takes the row and syndromes of the write ahead when it enters stage 3. Only the
  // stage-1 operation is compared then, because it is the youngest of its row and has itself
  // waited or chained.
  logic hit1;
  logic hit2;
  logic hit3;
  logic chain;
  logic blocked;
  logic forward;

  assign hit1 = s1_q.valid && s1_q.ctrl.touches_row && (s1_q.ctrl.row_addr == next_op.row_addr);
  assign hit2 = s2_q.valid && s2_q.ctrl.touches_row && (s2_q.ctrl.row_addr == next_op.row_addr);
  assign hit3 = s3_q.valid && s3_q.ctrl.touches_row && (s3_q.ctrl.row_addr == next_op.row_addr);
  assign chain = next_op.touches_row && hit1 && (s1_q.ctrl.kind == OP_WORD_WRITE) &&
      (next_op.kind == OP_WORD_WRITE);
  assign blocked = next_op.touches_row && (hit1 ? !chain : (hit2 || (hit3 && !s3_last)));
  assign forward = next_op.touches_row && !hit1 && hit3 && s3_last;

  // ISSUE
  logic b_needed;
  logic b_credit;
  logic [2:0] b_inflight;
  logic issue_ok;
  logic needs_bank;
  logic issue;
  logic [2:0] encode_count;

  assign b_needed = (next_op.kind == OP_LANE_WRITE) && next_op.last;
  assign b_inflight = 3'(s1_q.valid && (s1_q.ctrl.kind == OP_LANE_WRITE) && s1_q.ctrl.last) +
      3'(s2_q.valid && (s2_q.ctrl.kind == OP_LANE_WRITE) && s2_q.ctrl.last) +
      3'(s3_q.valid && (s3_q.ctrl.kind == OP_LANE_WRITE) && s3_q.ctrl.last) +
      3'(s4_q.valid && s4_q.b_push);
  assign b_credit = !b_needed || (32'(b_count_i) + 32'(b_inflight) < B_DEPTH);

  // A logged operation starts only while the undo log is ready.
  assign issue_ok = pick_valid && !stall && (misc_q.hold == '0) && !blocked && b_credit &&
      (!next_op.logged || handoff_ready_i);
  assign needs_bank = next_op.needs_read && !forward && !chain;
  assign issue = issue_ok && (!needs_bank || read_grant_i);

  assign read_req_o = issue_ok && needs_bank;
  assign read_row_addr_o = next_op.row_addr;
  assign read_scrub_o = (pick == PICK_W'(CAND_SCRUB)) && !next_op.overdue;
  assign read_overdue_o = (pick == PICK_W'(CAND_SCRUB)) && next_op.overdue;

  always_comb begin
    cand_take_o = '0;
    cand_take_o[pick] = issue;
  end

  always_comb begin
    encode_count = '0;
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      encode_count = encode_count + 3'(next_op.encode[word]);
    end
  end

  // STAGE 1, MACRO READ IN FLIGHT
  logic held_q;
  logic held_d;

  assign s1_d = stall ? s1_q : '{
          valid: issue,
          forward: forward,
          chain: chain,
          tainted: 1'b0,
          ctrl: next_op
      };
  assign held_d = stall;

  assign issue_o = issue;
  assign stall_o = stall;
  assign held_o = held_q;
  assign s1_forward_o = s1_q.forward;
  assign s1_replay_o = (s1_q.ctrl.kind == OP_REPLAY);

  // STAGE 2
  // A row forwarded from a stage-4 write that was dropped is not what the RAM holds, so the
  // operation that took it is dropped too.
  always_comb begin
    s2_d = s2_q;
    if (!stall) begin
      s2_d = s1_q;
      s2_d.tainted = s1_q.forward && s4_q.upset;
    end
  end

  // STAGE 3 CODEWORD FLAGS
  // The flags come from the registered syndromes, so they are formed here beside the stage
  // registers and the merge part takes them as inputs.
  logic [ROW_WORDS-1:0] single_error;
  logic [ROW_WORDS-1:0] double_error;
  logic [ROW_WORDS-1:0] whole;
  logic [ROW_WORDS-1:0] kept;
  logic [ROW_WORDS-1:0] fixes;
  logic [ROW_WORDS-1:0] selected;
  logic [ROW_WORDS-1:0] new_bad;
  logic [ROW_WORDS-1:0] old_bad;
  logic [WORD_SEL_W-1:0] current;
  ecc_word_t [ROW_WORDS-1:0] unused_fixed_word;
  logic row_bad;

  always_comb begin
    current = '0;
    for (int word = ROW_WORDS - 1; word >= 0; word--) begin
      if (pending_q[word]) begin
        current = WORD_SEL_W'(word);
      end
    end
  end

  assign s3_last = ((pending_q & (pending_q - 1'b1)) == '0);
  assign s3_advance = !s3_q.valid || s3_last;

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_flags
    cv_sram_correct u_class (
        .word_i         ('0),
        .syndrome_i     (syndrome_q[word]),
        .word_o         (unused_fixed_word[word]),
        .corrected_o    (single_error[word]),
        .uncorrectable_o(double_error[word])
    );

    assign whole[word] = (strobes_q.s3[word*WORD_BYTES+:WORD_BYTES] == '1);
    assign selected[word] = (s3_q.ctrl.word_sel == WORD_SEL_W'(word));
  end

  assign row_bad = (double_error != '0);
  // A partly written codeword over an uncorrectable one keeps its old bits. A codeword whose
  // every byte is written does not depend on its old bits and is always replaced.
  assign kept = s3_q.ctrl.encode & ~whole & double_error;

  // CORRECTED CODEWORDS
  // A correction is written back only with an event. The patrol reports its row and a word read
  // its own codeword. A fix after a lane read carries the reported syndrome in the check bits of
  // its codeword and repairs only that error, so a newer error waits for its own report. Nothing
  // is corrected in a row that holds an uncorrectable codeword, because a SECDED correction next
  // to it may be false.
  always_comb begin
    unique case (s3_q.ctrl.kind)
      OP_SCRUB: fixes = single_error;
      OP_WORD_READ: fixes = single_error & selected;
      OP_FIX: fixes = single_error & selected & reported_q;
      default: fixes = '0;
    endcase
    if (row_bad) begin
      fixes = '0;
    end
  end

  // DATA CHECKS
  // An operation that read the row is dropped when stage 3 finds an upset byte or codeword, or
  // when its row came from a dropped write.
  logic reads_row;
  logic upset;
  logic [ROW_WORDS-1:0] syndrome_zero;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      new_bad[word] = s3_q.ctrl.encode[word] && ((byte_bad_i[word*WORD_BYTES+:WORD_BYTES] &
          strobes_q.s3[word*WORD_BYTES+:WORD_BYTES]) != '0);
      old_bad[word] = raw_parity_i[word] != syndrome_q[word][ECC_SYND_W-1];
      syndrome_zero[word] = (syndrome_q[word] == '0);
    end
  end

  // A dropped lane write costs a rollback, so a lane write is dropped only for an old codeword
  // that it re-encodes or that already had an error, or in a row that holds an uncorrectable
  // codeword. A clean codeword it leaves alone is written back and logged with the flip, as a
  // single-bit error that a later read corrects.
  logic [ROW_WORDS-1:0] old_used;

  assign old_used = ((s3_q.ctrl.kind != OP_LANE_WRITE) || row_bad) ? '1 :
      (s3_q.ctrl.encode | ~syndrome_zero);

  assign reads_row = s3_q.ctrl.touches_row && (s3_q.ctrl.kind != OP_REPLAY);
  assign upset = reads_row && ((new_bad != '0) || ((old_bad & old_used) != '0) || s3_q.tainted);

  // STAGE 3 IN THE MERGE PART
  assign load_o = !stall && s3_advance;
  assign chain_o = s2_q.chain;
  assign word_sel_o = s3_q.ctrl.word_sel;
  assign half_sel_o = s3_q.ctrl.half_sel;
  assign replay_o = (s3_q.ctrl.kind == OP_REPLAY);
  assign full_o = s3_q.ctrl.full;
  assign encode_o = s3_q.ctrl.encode;
  assign strobe_o = strobes_q.s3;
  assign syndrome_o = syndrome_q;
  assign pending_o = pending_q;
  assign current_o = current;
  assign encode_step_o = !stall && s3_q.valid && (pending_q != '0);
  assign finish_o = !stall && s3_q.valid && s3_last;
  assign double_error_o = double_error;
  assign kept_o = kept;
  assign fixes_o = fixes;

  // ROW RESULT
  logic [ROW_WORDS-1:0] written;
  logic row_write;
  logic op_error;

  assign written = s3_q.ctrl.full | (s3_q.ctrl.encode & ~kept);

  // OLD ROW MARKS FOR THE LOG
  // Each codeword of a row that holds an uncorrectable codeword is marked with its syndrome
  // class, which the replay checks in place of the correction.
  word_mark_e [ROW_WORDS-1:0] old_mark;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      if (double_error[word]) begin
        old_mark[word] = syndrome_q[word][ECC_SYND_W-1] ? MARK_UE_ODD : MARK_UE_EVEN;
      end else if (row_bad && single_error[word]) begin
        old_mark[word] = MARK_SINGLE;
      end else begin
        old_mark[word] = MARK_NONE;
      end
    end
  end

  assign row_write = s3_q.ctrl.touches_row && ((written | fixes) != '0) && !upset;

  always_comb begin
    unique case (s3_q.ctrl.kind)
      OP_LANE_WRITE: op_error = s3_q.ctrl.refused || (kept != '0) || upset;
      OP_WORD_WRITE: op_error = s3_q.ctrl.refused || kept[s3_q.ctrl.word_sel] || upset;
      OP_WORD_READ: op_error = s3_q.ctrl.refused || double_error[s3_q.ctrl.word_sel] || upset;
      default: op_error = 1'b0;
    endcase
  end

  // PIPELINE ADVANCE
  // A chained word write enters stage 3 as the write ahead of it leaves, and takes that write's
  // new row with its syndromes: zero for the codeword it re-encoded, its own for the others.
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] chain_syndrome;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      chain_syndrome[word] = (s3_q.ctrl.encode[word] && !kept[word]) ? '0 : syndrome_q[word];
    end
  end

  always_comb begin
    s3_d = s3_q;
    pending_d = pending_q;
    if (!stall && s3_advance) begin
      s3_d = s2_q;
      s3_d.tainted = s2_q.tainted || (s2_q.chain && upset);
      pending_d = s2_q.ctrl.encode;
    end else if (!stall) begin
      pending_d[current] = 1'b0;
    end
  end

  // An operation that leaves the row alone takes zero syndromes, because its raw row is a RAM
  // output without a read behind it. Only a correction write-back uses the reported flags, and
  // it never chains.
  always_comb begin
    syndrome_next = syndrome_q;
    reported_next = reported_q;
    if (!stall && s3_advance) begin
      syndrome_next = '0;
      reported_next = '0;
      if (s2_q.valid && s2_q.ctrl.touches_row) begin
        syndrome_next = s2_q.chain ? chain_syndrome : syndrome_i;
        reported_next = s2_q.chain ? '0 : reported_i;
      end
    end
  end

  // STAGE STROBES
  // A flipped strobe would merge the wrong bytes under fresh check bits, so the strobes move
  // with the stages in triplicated registers. Their vote runs beside the stage-3 correction.
  always_comb begin
    strobes_d = strobes_q;
    if (issue) begin
      strobes_d.s1 = cand_strb[pick];
    end
    if (!stall) begin
      strobes_d.s2 = strobes_q.s1;
    end
    if (!stall && s3_advance) begin
      strobes_d.s3 = strobes_q.s2;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(strobes_t))
  ) u_strobes (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (strobes_d),
      .q_o        (strobes_q),
      .corrected_o(corrected[2])
  );

  // Stage 4 loads only with an operation, because the row checks of an empty stage 3 read a RAM
  // output without a read behind it.
  always_comb begin
    s4_d = s4_q;
    if (!stall) begin
      s4_d = '0;
      if (s3_q.valid && s3_last) begin
        s4_d = '{
            valid: 1'b1,
            kind: s3_q.ctrl.kind,
            row_addr: s3_q.ctrl.row_addr,
            write: row_write,
            handoff: s3_q.ctrl.logged && row_write,
            b_push: (s3_q.ctrl.kind == OP_LANE_WRITE) && s3_q.ctrl.last,
            rsp: (s3_q.ctrl.kind == OP_WORD_WRITE) || (s3_q.ctrl.kind == OP_WORD_READ),
            error: op_error,
            upset: upset,
            id: s3_q.ctrl.id,
            tag: s3_q.ctrl.tag
        };
      end
    end
  end

  // A flipped mark would log a clean codeword as marked, where it loses its SECDED protection, so
  // the marks are triplicated.
  cv_tmr_reg #(
      .WIDTH($bits(word_mark_e) * ROW_WORDS)
  ) u_marks (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (!stall && s3_q.valid && s3_last),
      .d_i        (old_mark),
      .q_o        (s4_mark_q),
      .corrected_o(corrected[3])
  );

  // BURST ERROR AND ISSUE SPACING
  always_comb begin
    misc_d = misc_q;
    if (issue) begin
      misc_d.hold = (encode_count > 3'd1) ? HOLD_W'(encode_count - 3'd1) : '0;
    end else if (!stall && (misc_q.hold != '0)) begin
      misc_d.hold = misc_q.hold - 1'b1;
    end
    if (s4_done && (s4_q.kind == OP_LANE_WRITE)) begin
      misc_d.burst_error = s4_q.b_push ? 1'b0 : (misc_q.burst_error || s4_q.error);
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(row_stage_t) * 3 + ROW_WORDS * 2 + ROW_WORDS * ECC_SYND_W + 1)
  ) u_stages (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({s1_d, s2_d, s3_d, pending_d, syndrome_next, reported_next, held_d}),
      .q_o        ({s1_q, s2_q, s3_q, pending_q, syndrome_q, reported_q, held_q}),
      .corrected_o(corrected[0])
  );

  cv_tmr_reg #(
      .WIDTH($bits(done_t) + $bits(misc_t))
  ) u_done (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({s4_d, misc_d}),
      .q_o        ({s4_q, misc_q}),
      .corrected_o(corrected[1])
  );

  // STAGE 4, ROW WRITE AND HAND-OFF
  assign write_o = s4_done && s4_q.write;
  assign write_row_addr_o = s4_q.row_addr;

  assign handoff_valid_o = s4_q.valid && s4_q.handoff;
  assign handoff_row_addr_o = s4_q.row_addr;
  assign handoff_mark_o = s4_mark_q;

  assign rsp_valid_o = s4_done && s4_q.rsp;
  assign rsp_error_o = s4_q.error;

  assign rec_written_o = write_o && (s4_q.kind == OP_REC_WRITE);

  // WRITE RESPONSES
  assign b_push_o = s4_done && s4_q.b_push;
  assign b_push_data_o = '{
          b: '{id: s4_q.id, resp: (misc_q.burst_error || s4_q.error) ? RESP_SLVERR : RESP_OKAY},
          tag: s4_q.tag
      };
  assign b_valid_o = !b_empty_i && !b_lost_i;
  assign b_pop_o = b_valid_o && b_ready_i;

  // ACCESS EVENTS
  logic [WORD_SEL_W-1:0] access_word;
  logic access_active;

  assign access_word = (s3_q.ctrl.kind == OP_WORD_READ) ? s3_q.ctrl.word_sel : current;
  assign access_active = s3_q.valid && s3_q.ctrl.touches_row &&
      ((s3_q.ctrl.kind == OP_WORD_READ) || ((pending_q != '0) && !whole[current] &&
      ((s3_q.ctrl.kind == OP_LANE_WRITE) || (s3_q.ctrl.kind == OP_WORD_WRITE))));
  assign access_valid_o = !stall && access_active &&
      (single_error[access_word] || double_error[access_word]);
  assign access_event_o = '{
          kind: double_error[access_word] ? EVT_SRAM_UE : EVT_SRAM_CE,
          lane: '0,
          addr: AXI_ADDR_W'(codeword_offset(s3_q.ctrl.row_addr, access_word)),
          syndrome: syndrome_q[access_word]
      };

  // PATROL EVENTS
  logic [ROW_WORDS-1:0] patrol_errors;
  logic [WORD_SEL_W-1:0] patrol_word;
  logic patrol_multi;

  assign patrol_errors = single_error | double_error;
  assign patrol_multi  = ((patrol_errors & (patrol_errors - 1'b1)) != '0);

  always_comb begin
    patrol_word = '0;
    for (int word = ROW_WORDS - 1; word >= 0; word--) begin
      if (patrol_errors[word]) begin
        patrol_word = WORD_SEL_W'(word);
      end
    end
  end

  assign patrol_valid_o = !stall && s3_q.valid && (s3_q.ctrl.kind == OP_SCRUB) &&
      (patrol_errors != '0);
  assign patrol_event_o = '{
          kind:
          patrol_multi
          ?
          EVT_MBU
          : (
          double_error[patrol_word] ? EVT_PATROL_UE : EVT_PATROL_CE
          ),
          lane: '0,
          addr: AXI_ADDR_W'(codeword_offset(s3_q.ctrl.row_addr, patrol_word)),
          syndrome: syndrome_q[patrol_word]
      };

  // REPLAY ROW CHECK
  // The undo log sends an uncorrectable codeword only under a UE mark, after checking that its
  // syndrome still has the marked class. A codeword out of its class here was upset on its way.
  // Under mark 0 or 1 only an uncorrectable codeword counts, as a single flip is corrected later.
  logic [ROW_WORDS-1:0] class_lost;
  logic replay_bad;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      unique case (s3_q.ctrl.mark[word])
        MARK_UE_ODD:
        class_lost[word] = !(double_error[word] && syndrome_q[word][ECC_SYND_W-1]) &&
            (syndrome_q[word] != '0);
        MARK_UE_EVEN: class_lost[word] = !(double_error[word] && !syndrome_q[word][ECC_SYND_W-1]);
        default: class_lost[word] = double_error[word];
      endcase
      // A flip after the stage-2 syndrome on a codeword that already has an error may make it
      // uncorrectable or alias it to a false correction.
      if (old_bad[word] && (syndrome_q[word] != '0)) begin
        class_lost[word] = 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_replay_bad (
      .clk(clk),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(!stall && s3_q.valid && s3_last && (s3_q.ctrl.kind == OP_REPLAY) && (class_lost != '0)),
      .q_o(replay_bad),
      .corrected_o(corrected[4])
  );

  assign replay_error_o = replay_bad;

  // DROPPED OPERATIONS
  logic [1:0] dropped;

  cv_tmr_reg #(
      .WIDTH(2)
  ) u_dropped (
      .clk(clk),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({
        !stall && s3_q.valid && s3_last && upset && (s3_q.ctrl.kind == OP_LANE_WRITE),
        !stall && s3_q.valid && s3_last && upset
      }),
      .q_o(dropped),
      .corrected_o(corrected[5])
  );

  assign data_error_o = dropped[0];
  assign data_rollback_o = dropped[1];

  // IDLE
  // Patrol rows do not count. They keep same-row order with replay rows, so a patrol write-back
  // lands before a replay row of its row or carries the replayed contents.
  logic [3:0] busy;

  assign busy[0] = s1_q.valid && (s1_q.ctrl.kind != OP_SCRUB);
  assign busy[1] = s2_q.valid && (s2_q.ctrl.kind != OP_SCRUB);
  assign busy[2] = s3_q.valid && (s3_q.ctrl.kind != OP_SCRUB);
  assign busy[3] = s4_q.valid && (s4_q.kind != OP_SCRUB);
  assign idle_o = (busy == '0) && b_empty_i;

  assign tmr_corrected_o = |corrected;

endmodule
