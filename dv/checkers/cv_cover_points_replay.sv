// Test plan cover point of the undo-log replay read from the entries it reads.

module cv_cover_points_replay
  import cv_pkg::*;
  import cv_undo_pkg::*;
(
    input logic   clk,
    input logic   rst_ni,
    input logic   read,
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t entry  // the address and its check bits are not read
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ENTRY CODEWORDS
  // Bit b of codeword k is row bit 4b + k, and the entry arrives in the cycle after its read.
  logic read_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  ecc_word_t [ROW_WORDS-1:0] codeword;
  logic      [ROW_WORDS-1:0] corrected;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++)
      for (int unsigned code_bit = 0; code_bit < ECC_CODE_W; code_bit++)
        codeword[word][code_bit] = entry.row[code_bit*ROW_WORDS+word];
  end

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_word
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ECC_DATA_W-1:0] data;
    logic [ECC_SYND_W-1:0] syndrome;
    logic                  uncorrectable;
    /* verilator lint_on UNUSEDSIGNAL */

    cv_secded_dec u_dec (
        .word_i         (codeword[word]),
        .data_o         (data),
        .syndrome_o     (syndrome),
        .corrected_o    (corrected[word]),
        .uncorrectable_o(uncorrectable)
    );
  end

  logic clean_corrected;

  always_comb begin
    clean_corrected = 1'b0;
    for (int unsigned word = 0; word < ROW_WORDS; word++)
      clean_corrected |= corrected[word] && entry.mark[word] == MARK_NONE;
  end

  cp_replay_ce :
  cover property (@(posedge clk) disable iff (!rst_ni) read_q && clean_corrected);

endmodule

bind cv_undo_replay cv_cover_points_replay u_cover_points_replay (
    .clk   (clk),
    .rst_ni(rst_ni),
    .read  (read_o),
    .entry (entry_i)
);
