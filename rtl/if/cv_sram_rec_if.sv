// 128-bit event records, already encoded, written into the event ring.
interface cv_sram_rec_if;
  import cv_pkg::*;

  logic                          req_valid;
  logic                          req_ready;
  logic      [SRAM_OFFSET_W-1:0] req_addr;
  ecc_word_t                     req_word;
  logic                          req_done;  // one cycle, a record's row written to its bank

  modport host(output req_valid, input req_ready, output req_addr, output req_word, input req_done);

  modport ctrl(input req_valid, output req_ready, input req_addr, input req_word, output req_done);
endinterface
