// Check bits of an undo-log row address.
module cv_undo_addr_enc
  import cv_undo_pkg::*;
(
    input  row_index_t  row_addr_i,
    output addr_check_t check_o
);

  logic [ADDR_HAMMING_W-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned bit_index = 0; bit_index < ADDR_DATA_W; bit_index++) begin
      for (int unsigned check_index = 0; check_index < ADDR_HAMMING_W; check_index++) begin
        if (ADDR_POSITION[bit_index][check_index]) begin
          hamming[check_index] ^= row_addr_i[bit_index];
        end
      end
    end
  end

  assign check_o = {(^row_addr_i) ^ (^hamming), hamming};

endmodule
