// First decode stage of SECDED(137,128): position syndrome and overall parity.
module cv_sram_syndrome
  import cv_pkg::*;
  import cv_secded_pkg::*;
(
    input  ecc_word_t                  word_i,
    output logic      [ECC_SYND_W-1:0] syndrome_o
);

  ecc_check_t expected;
  logic unused_expected_parity;

  cv_secded_enc u_enc (
      .data_i (word_i.data),
      .check_o(expected)
  );

  assign unused_expected_parity = expected[HAMMING_W];
  assign syndrome_o = {
    (^word_i.data) ^ (^word_i.check), expected[HAMMING_W-1:0] ^ word_i.check[HAMMING_W-1:0]
  };

endmodule
