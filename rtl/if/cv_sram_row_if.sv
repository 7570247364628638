// Whole raw rows with their row address: undo-log replay writes.
interface cv_sram_row_if;
  import cv_pkg::*;

  logic                            valid;
  logic                            ready;
  logic      [SRAM_ROW_ADDR_W-1:0] row_addr;
  sram_row_t                       row;

  modport source(output valid, input ready, output row_addr, output row);

  modport sink(input valid, output ready, input row_addr, input row);
endinterface
