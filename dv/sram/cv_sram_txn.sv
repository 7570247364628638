// Lane transactions of the SRAM testbench with their expected outcome.
package cv_sram_txn_pkg;
  import cv_pkg::*;

  class sram_write;
    axi_ax_t                  ax;
    logic    [ORDER_IDX_W-1:0] tag;
    axi_w_t                   beats[$];
    axi_resp_e                resp;
    int                       rows[$];  // global rows touched, for the pending counts
    logic    [7:0]            bytes[longint];  // final value of every strobed byte
    bit                       accepted;
    longint                   done_cycle = -1;
  endclass

  class sram_read;
    axi_ax_t                   ax;
    logic    [ ORDER_IDX_W-1:0] tag;
    longint                    beat_addr[$];
    logic    [  AXI_DATA_W-1:0] data[$];  // codeword data at issue
    logic    [  AXI_STRB_W-1:0] known[$];
    axi_resp_e                 resp[$];
    sram_write                 later[$];  // overlapping writes issued after this read
    int                        beat;
  endclass

endpackage
