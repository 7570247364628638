// Row pipeline stages 1 and 2: requester bytes, the old row and its syndromes.
module cv_sram_row_fetch
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,

    // Requesters
    input logic                         replay_empty_i,
    input sram_row_t                    replay_row_i,
    input logic                         fix_valid_i,
    input logic      [  WORD_SEL_W-1:0] fix_word_i,
    input logic      [  ECC_SYND_W-1:0] fix_syndrome_i,
    input logic                         word_empty_i,
    input logic      [STATE_DATA_W-1:0] word_wdata_i,
    input logic                         rec_empty_i,
    input ecc_word_t                    rec_word_i,
    input logic                         lane_valid_i,
    input op_data_t                     lane_data_i,
    input logic                         scrub_valid_i,
    input logic                         scrub_overdue_i,

    // Stage 1
    input logic      issue_i,
    input logic      stall_i,
    input logic      held_i,        // stage 1 leaves from its copy
    input logic      forward_i,
    input logic      replay_i,
    input sram_row_t bank_row_i,
    input sram_row_t forward_row_i,

    // Stage 2
    output row_payload_t payload_o,
    output sram_row_t row_o,
    output logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_o,
    output logic [ROW_WORDS-1:0] reported_o  // syndrome equals the check bits
);

  row_payload_t s1_data_q;
  row_payload_t s2_data_q;
  sram_row_t s1_held_q;
  sram_row_t s2_raw_q;

  // REQUESTER BYTES
  // The select repeats the control part's requester pick, so the bytes of every requester stay
  // out of that part.
  logic [CANDS-1:0] cand_valid;
  logic [PICK_W-1:0] pick;
  row_words_t replay_words;
  logic [STATE_DATA_W/8-1:0] word_parity;
  row_payload_t payload;
  logic unused_lane_strb;

  assign cand_valid[CAND_REPLAY] = !replay_empty_i;
  assign cand_valid[CAND_FIX] = fix_valid_i;
  assign cand_valid[CAND_WORD] = !word_empty_i;
  assign cand_valid[CAND_REC] = !rec_empty_i;
  assign cand_valid[CAND_LANE] = lane_valid_i;
  assign cand_valid[CAND_SCRUB] = scrub_valid_i;
  assign pick = row_pick(cand_valid, scrub_overdue_i);

  assign replay_words = row_split(replay_row_i);
  assign unused_lane_strb = ^lane_data_i.strb;

  // Word-port bytes get their parity from the voted head.
  always_comb begin
    for (int unsigned index = 0; index < STATE_DATA_W / 8; index++) begin
      word_parity[index] = ^word_wdata_i[index*8+:8];
    end
  end

  always_comb begin
    payload = '0;
    unique case (pick)
      PICK_W'(CAND_REPLAY): begin
        for (int unsigned index = 0; index < ROW_WORDS; index++) begin
          payload.check[index] = replay_words[index].check;
          payload.data[index]  = replay_words[index].data;
        end
      end
      PICK_W'(CAND_FIX): payload.check[fix_word_i] = fix_syndrome_i;
      PICK_W'(CAND_WORD): begin
        payload.parity = {ROW_WORDS * HALVES{word_parity}};
        payload.data   = {ROW_WORDS * HALVES{word_wdata_i}};
      end
      PICK_W'(CAND_REC): begin
        payload.check = {ROW_WORDS{rec_word_i.check}};
        payload.data  = {ROW_WORDS{rec_word_i.data}};
      end
      PICK_W'(CAND_LANE): begin
        payload.parity = lane_data_i.parity;
        payload.check  = lane_data_i.check;
        payload.data   = lane_data_i.data;
      end
      default: payload = '0;
    endcase
  end

  // STAGE 1, MACRO READ IN FLIGHT
  // The macro output is defined only in the cycle after the read, so the first stall cycle
  // copies the row into a register and the stage leaves from that copy.
  sram_row_t s1_row;

  assign s1_row = held_i ? s1_held_q : forward_i ? forward_row_i : bank_row_i;

  always_ff @(posedge clk) begin
    if (issue_i) begin
      s1_data_q <= payload;
    end
    if (stall_i && !held_i) begin
      s1_held_q <= s1_row;
    end
  end

  // STAGE 2, SYNDROMES
  // A replay row reads no bank, so stage 2 takes the row itself. Its syndromes then check the
  // copy that stage 3 writes.
  row_words_t s1_replay_words;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      s1_replay_words[word] = '{check: s1_data_q.check[word], data: s1_data_q.data[word]};
    end
  end

  always_ff @(posedge clk) begin
    if (!stall_i) begin
      s2_data_q <= s1_data_q;
      s2_raw_q  <= replay_i ? row_join(s1_replay_words) : s1_row;
    end
  end

  row_words_t s2_words;

  assign s2_words = row_split(s2_raw_q);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_syndrome
    cv_sram_syndrome u_syndrome (
        .word_i    (s2_words[word]),
        .syndrome_o(syndrome_o[word])
    );

    // A correction write-back carries the reported syndrome in the check bits of its codeword.
    assign reported_o[word] = (syndrome_o[word] == s2_data_q.check[word]);
  end

  assign payload_o = s2_data_q;
  assign row_o = s2_raw_q;

endmodule
