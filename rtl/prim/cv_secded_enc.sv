// SECDED(137,128) check-bit encoder.
module cv_secded_enc
  import cv_pkg::*;
  import cv_secded_pkg::*;
(
    input  logic       [ECC_DATA_W-1:0] data_i,
    output ecc_check_t                  check_o
);

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      for (int unsigned check_index = 0; check_index < HAMMING_W; check_index++) begin
        if (DATA_POSITION[bit_index][check_index]) begin
          hamming[check_index] ^= data_i[bit_index];
        end
      end
    end
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
