// SECDED(137,128) decoder with single-bit correction.
module cv_secded_dec
  import cv_pkg::*;
  import cv_secded_pkg::*;
(
    input  ecc_word_t                  word_i,
    output logic      [ECC_DATA_W-1:0] data_o,
    output logic      [ECC_SYND_W-1:0] syndrome_o,
    output logic                       corrected_o,
    output logic                       uncorrectable_o
);

  ecc_check_t expected;
  logic [HAMMING_W-1:0] position;
  logic parity_error;
  logic position_is_data;
  logic unused_expected_parity;

  cv_secded_enc u_enc (
      .data_i (word_i.data),
      .check_o(expected)
  );

  // SYNDROME
  assign unused_expected_parity = expected[HAMMING_W];
  assign position = expected[HAMMING_W-1:0] ^ word_i.check[HAMMING_W-1:0];
  assign parity_error = (^word_i.data) ^ (^word_i.check);
  assign syndrome_o = {parity_error, position};

  // CORRECTION
  always_comb begin
    data_o = word_i.data;
    position_is_data = 1'b0;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      if (parity_error && (position == DATA_POSITION[bit_index])) begin
        data_o[bit_index] = ~word_i.data[bit_index];
        position_is_data  = 1'b1;
      end
    end
  end

  // A position past the last codeword bit can only come from an even number of flips plus one.
  assign corrected_o = parity_error && (position_is_data || ((position & (position - 1'b1)) == '0));
  assign uncorrectable_o = (!parity_error && (position != '0)) || (parity_error && !corrected_o);

endmodule
