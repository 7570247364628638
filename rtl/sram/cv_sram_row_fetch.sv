// Row pipeline stages 1 and 2: requester bytes, the old row and its syndromes.
module cv_sram_row_fetch
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,

    // Stage 1
    input logic                           issue_i,
    input row_payload_t                   payload_i,
    input logic                           stall_i,
    input logic                           held_i,        // stage 1 leaves from its copy
    input logic                           forward_i,
    input logic                           replay_i,
    input logic         [SRAM_BANK_W-1:0] bank_i,
    input sram_row_t    [ SRAM_BANKS-1:0] bank_data_i,
    input sram_row_t                      forward_row_i,

    // Stage 2
    output row_payload_t                                 payload_o,
    output sram_row_t                                    row_o,
    output logic         [ROW_WORDS-1:0][ECC_SYND_W-1:0] syndrome_o
);

  row_payload_t s1_data_q;
  row_payload_t s2_data_q;
  sram_row_t s1_held_q;
  sram_row_t s2_raw_q;

  // STAGE 1, MACRO READ IN FLIGHT
  // The macro output is defined only in the cycle after the read, so the first stall cycle
  // copies the row into a register and the stage leaves from that copy.
  sram_row_t s1_row;

  assign s1_row = held_i ? s1_held_q : forward_i ? forward_row_i : bank_data_i[bank_i];

  always_ff @(posedge clk) begin
    if (issue_i) begin
      s1_data_q <= payload_i;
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
  end

  assign payload_o = s2_data_q;
  assign row_o = s2_raw_q;

endmodule
