// 64-bit checkpoint-slot accesses from the sequencer into the system area.
interface cv_sram_word_if;
  import cv_pkg::*;

  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic [SRAM_OFFSET_W-1:0] req_addr;
  logic [ STATE_DATA_W-1:0] req_wdata;
  logic                     rsp_valid;
  logic [ STATE_DATA_W-1:0] rsp_rdata;
  logic                     rsp_error;

  modport host(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_wdata,
      input rsp_valid,
      input rsp_rdata,
      input rsp_error
  );

  modport ctrl(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      output rsp_valid,
      output rsp_rdata,
      output rsp_error
  );
endinterface
