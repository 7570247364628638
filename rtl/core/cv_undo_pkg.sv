// Undo-log entry layout and the check code of its row address.
package cv_undo_pkg;
  import cv_pkg::*;

  // ROW ADDRESS CODE
  // Extended Hamming code built like SECDED(137,128): five Hamming bits and overall parity.
  localparam int unsigned ADDR_DATA_W = SRAM_ROW_ADDR_W;
  localparam int unsigned ADDR_HAMMING_W = 5;
  localparam int unsigned ADDR_CHECK_W = ADDR_HAMMING_W + 1;
  localparam int unsigned ADDR_SYND_W = ADDR_CHECK_W;
  localparam int unsigned ADDR_LAST_POSITION = ADDR_DATA_W + ADDR_HAMMING_W;

  typedef logic [ADDR_DATA_W-1:0] row_index_t;
  typedef logic [ADDR_CHECK_W-1:0] addr_check_t;
  typedef logic [ADDR_DATA_W-1:0][ADDR_HAMMING_W-1:0] addr_position_table_t;

  // Data bit j sits at the j-th Hamming position that is not a power of two, counting from 3.
  function automatic addr_position_table_t addr_positions();
    addr_position_table_t table_out;
    int unsigned position;
    position = 1;
    for (int unsigned bit_index = 0; bit_index < ADDR_DATA_W; bit_index++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      table_out[bit_index] = ADDR_HAMMING_W'(position);
    end
    return table_out;
  endfunction

  localparam addr_position_table_t ADDR_POSITION = addr_positions();

  // ENTRY
  typedef struct packed {
    word_mark_e [ROW_WORDS-1:0] mark;
    addr_check_t                addr_check;
    row_index_t                 row_addr;
    sram_row_t                  row;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned HEAD_W = 512;  // two 256x256 macros
  localparam int unsigned TAIL_W = ENTRY_W - HEAD_W;  // one 256x64 macro

endpackage
