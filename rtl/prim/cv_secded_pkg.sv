// Position table of the SECDED(137,128) code shared by its encoder and decoder.
package cv_secded_pkg;
  import cv_pkg::*;

  localparam int unsigned HAMMING_W = ECC_CHECK_W - 1;
  localparam int unsigned POSITION_W = HAMMING_W;

  typedef logic [ECC_DATA_W-1:0][POSITION_W-1:0] position_table_t;

  // Data bit j sits at the j-th Hamming position that is not a power of two, counting from 3.
  function automatic position_table_t data_positions();
    position_table_t table_out;
    int unsigned position;
    position = 1;
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      table_out[bit_index] = POSITION_W'(position);
    end
    return table_out;
  endfunction

  localparam position_table_t DATA_POSITION = data_positions();

endpackage
