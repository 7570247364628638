// Second decode stage of SECDED(137,128): flips the bit named by a registered syndrome.
module cv_sram_correct
  import cv_pkg::*;
  import cv_secded_pkg::*;
(
    input  ecc_word_t                  word_i,
    input  logic      [ECC_SYND_W-1:0] syndrome_i,
    output ecc_word_t                  word_o,
    output logic                       corrected_o,
    output logic                       uncorrectable_o
);

  logic [HAMMING_W-1:0] position;
  logic parity_error;
  logic position_is_data;
  logic position_is_check;

  assign position = syndrome_i[HAMMING_W-1:0];
  assign parity_error = syndrome_i[HAMMING_W];
  assign position_is_check = ((position & (position - 1'b1)) == '0);

  // DATA BITS
  always_comb begin
    word_o = word_i;
    position_is_data = 1'b0;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      if (parity_error && (position == DATA_POSITION[bit_index])) begin
        word_o.data[bit_index] = ~word_i.data[bit_index];
        position_is_data = 1'b1;
      end
    end

    // Position zero with odd parity is the overall parity bit c8.
    for (int unsigned check_index = 0; check_index < HAMMING_W; check_index++) begin
      if (parity_error && (position == HAMMING_W'(1 << check_index))) begin
        word_o.check[check_index] = ~word_i.check[check_index];
      end
    end
    if (parity_error && (position == '0)) begin
      word_o.check[HAMMING_W] = ~word_i.check[HAMMING_W];
    end
  end

  // A position past the last codeword bit can only come from an odd number of flips above one.
  assign corrected_o = parity_error && (position_is_data || position_is_check);
  assign uncorrectable_o = (!parity_error && (position != '0)) || (parity_error && !corrected_o);

endmodule
