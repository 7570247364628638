// Row pipeline stage 3: correct, merge and encode, and the new and old rows of stage 4.
module cv_sram_row_merge
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,

    // Stage 2 row
    input logic         load_i,     // stage 3 takes the stage-2 row
    input logic         chain_i,    // the stage-2 word write takes this stage's new row
    input row_payload_t payload_i,
    input sram_row_t    row_i,

    // Stage 3 control
    input logic [WORD_SEL_W-1:0] word_sel_i,
    input logic half_sel_i,
    input logic replay_i,
    input logic [ROW_WORDS-1:0] full_i,  // taken whole with the given check bits
    input logic [ROW_WORDS-1:0] encode_i,  // written in part, merged and re-encoded
    input logic [ROW_STRB_W-1:0] strobe_i,
    input logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_i,
    input logic [ROW_WORDS-1:0] pending_i,
    input logic [WORD_SEL_W-1:0] current_i,
    input logic encode_step_i,  // encode the current codeword
    input logic finish_i,  // last stage-3 cycle

    // Codeword flags of the stage-3 row from the control part
    input logic [ROW_WORDS-1:0] double_error_i,
    input logic [ROW_WORDS-1:0] kept_i,
    input logic [ROW_WORDS-1:0] fixes_i,

    // Data checks of the stage-3 row
    output logic [ROW_STRB_W-1:0] byte_bad_o,   // byte against its parity bit
    output logic [ ROW_WORDS-1:0] raw_parity_o, // overall parity of each codeword as read

    // Stage 4
    output sram_row_t                    new_row_o,
    output sram_row_t                    old_row_o,
    output logic      [STATE_DATA_W-1:0] rdata_o
);

  row_payload_t s3_data_q;
  sram_row_t s3_raw_q;
  logic [ROW_WORDS-1:0][ECC_CHECK_W-1:0] encoded_q;
  sram_row_t s4_new_q;
  sram_row_t s4_old_q;
  logic [STATE_DATA_W-1:0] s4_rdata_q;

  // CORRECT, MERGE AND ENCODE
  // A row with n partly written codewords stays here n cycles, one encode per cycle. The codeword
  // flags come from the control part, which decodes the same registered syndromes.
  row_words_t raw_words;
  row_words_t fixed_words;
  row_words_t new_words;
  row_words_t old_words;
  logic [ROW_WORDS-1:0] unused_single_error;
  logic [ROW_WORDS-1:0] unused_double_error;
  logic [ROW_WORDS-1:0][ECC_DATA_W-1:0] merged;
  logic [ECC_DATA_W-1:0] encode_data;
  ecc_check_t encode_check;

  assign raw_words = row_split(s3_raw_q);

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_correct
    cv_sram_correct u_correct (
        .word_i         (raw_words[word]),
        .syndrome_i     (syndrome_i[word]),
        .word_o         (fixed_words[word]),
        .corrected_o    (unused_single_error[word]),
        .uncorrectable_o(unused_double_error[word])
    );

    for (genvar lane_byte = 0; lane_byte < WORD_BYTES; lane_byte++) begin : g_byte
      assign merged[word][lane_byte*8+:8] = strobe_i[word*WORD_BYTES+lane_byte] ?
          s3_data_q.data[word][lane_byte*8+:8] : fixed_words[word].data[lane_byte*8+:8];
    end
  end

  assign encode_data = merged[current_i];

  cv_secded_enc u_encode (
      .data_i (encode_data),
      .check_o(encode_check)
  );

  always_ff @(posedge clk) begin
    if (encode_step_i) begin
      encoded_q[current_i] <= encode_check;
    end
  end

  // DATA CHECKS
  // Bytes to be re-encoded are checked against their parity, and every codeword of the old row
  // against the parity bit of the syndrome taken in stage 2, because a flop upset in stage 3 would
  // otherwise land under fresh check bits. This part gives the parity of its own registers, and
  // the control part compares it in the last stage-3 cycle. The stage flops hold still until
  // then, so an upset in an earlier cycle of the stage is still seen.
  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      byte_bad_o[word*WORD_BYTES+:WORD_BYTES] = byte_parity(s3_data_q.data[word]) ^
          s3_data_q.parity[word*WORD_BYTES+:WORD_BYTES];
      raw_parity_o[word] = ^raw_words[word];
    end
  end

  // NEW AND OLD ROW
  // A row that holds an uncorrectable codeword is logged as read, so its replay restores it bit
  // for bit and never lands a correction that may be false.
  logic row_bad;
  logic [ECC_DATA_W-1:0] read_data;

  assign row_bad = (double_error_i != '0);

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      old_words[word] = row_bad ? raw_words[word] : fixed_words[word];
      if (replay_i) begin
        new_words[word] = raw_words[word];
      end else if (full_i[word]) begin
        new_words[word] = '{check: s3_data_q.check[word], data: s3_data_q.data[word]};
      end else if (encode_i[word]) begin
        if (kept_i[word]) begin
          new_words[word] = raw_words[word];
        end else begin
          new_words[word] = '{
              check:
              (
              pending_i[word] && (current_i == WORD_SEL_W'(word))
              ) ?
              encode_check
              :
              encoded_q[word],
              data: merged[word]
          };
        end
      end else if (fixes_i[word]) begin
        new_words[word] = fixed_words[word];
      end else begin
        new_words[word] = raw_words[word];
      end
    end
  end

  assign read_data = double_error_i[word_sel_i] ? raw_words[word_sel_i].data :
      fixed_words[word_sel_i].data;

  // STAGE REGISTERS
  // A chained word write enters this stage as the write ahead of it leaves, and takes that
  // write's new row.
  always_ff @(posedge clk) begin
    if (load_i) begin
      s3_data_q <= payload_i;
      s3_raw_q  <= chain_i ? row_join(new_words) : row_i;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_i) begin
      s4_new_q   <= row_join(new_words);
      s4_old_q   <= row_join(old_words);
      s4_rdata_q <= half_sel_i ? read_data[ECC_DATA_W-1:HALF_W] : read_data[HALF_W-1:0];
    end
  end

  assign new_row_o = s4_new_q;
  assign old_row_o = s4_old_q;
  assign rdata_o   = s4_rdata_q;

endmodule
