// Decoder of an undo-log row address with single-bit correction.
module cv_undo_addr_dec
  import cv_undo_pkg::*;
(
    input  row_index_t                    row_addr_i,
    input  addr_check_t                   check_i,
    output row_index_t                    row_addr_o,
    output logic        [ADDR_SYND_W-1:0] syndrome_o,
    output logic                          corrected_o,
    output logic                          uncorrectable_o
);

  addr_check_t expected;
  logic [ADDR_HAMMING_W-1:0] position;
  logic parity_error;
  logic unused_expected_parity;

  cv_undo_addr_enc u_enc (
      .row_addr_i(row_addr_i),
      .check_o   (expected)
  );

  // SYNDROME
  assign unused_expected_parity = expected[ADDR_HAMMING_W];
  assign position = expected[ADDR_HAMMING_W-1:0] ^ check_i[ADDR_HAMMING_W-1:0];
  assign parity_error = (^row_addr_i) ^ (^check_i);
  assign syndrome_o = {parity_error, position};

  // CORRECTION
  always_comb begin
    row_addr_o = row_addr_i;
    for (int unsigned bit_index = 0; bit_index < ADDR_DATA_W; bit_index++) begin
      if (parity_error && (position == ADDR_POSITION[bit_index])) begin
        row_addr_o[bit_index] = ~row_addr_i[bit_index];
      end
    end
  end

  // Positions past the last code bit come only from three or more flips.
  assign corrected_o = parity_error && (32'(position) <= ADDR_LAST_POSITION);
  assign uncorrectable_o = (!parity_error && (position != '0)) || (parity_error && !corrected_o);

endmodule
