// Whole raw rows with their row address and codeword marks: undo-log replay writes.
interface cv_sram_row_if;
  import cv_pkg::*;

  logic                            valid;
  logic                            ready;
  logic      [SRAM_ROW_ADDR_W-1:0] row_addr;
  sram_row_t                       row;
  word_mark_e [ROW_WORDS-1:0]      mark;

  modport source(output valid, input ready, output row_addr, output row, output mark);

  modport sink(input valid, output ready, input row_addr, input row, input mark);
endinterface
