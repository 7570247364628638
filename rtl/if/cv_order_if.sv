// Order-table allocation and SRAM read start between the router and the response merge.
interface cv_order_if;
  import cv_pkg::*;

  // READ ORDER TABLE
  logic                    rd_alloc_valid;
  logic                    rd_alloc_ready;
  dest_e                   rd_alloc_dest;
  logic  [   AXI_ID_W-1:0] rd_alloc_id;
  logic  [ORDER_IDX_W-1:0] rd_alloc_idx;

  // WRITE ORDER TABLE
  logic                    wr_alloc_valid;
  logic                    wr_alloc_ready;
  dest_e                   wr_alloc_dest;
  logic  [   AXI_ID_W-1:0] wr_alloc_id;
  logic  [ORDER_IDX_W-1:0] wr_alloc_idx;

  // SRAM READ START
  logic                    sram_rd_start_valid;
  logic  [ORDER_IDX_W-1:0] sram_rd_start_idx;
  logic                    sram_rd_start_ack;

  modport router(
      output rd_alloc_valid,
      input rd_alloc_ready,
      output rd_alloc_dest,
      output rd_alloc_id,
      input rd_alloc_idx,
      output wr_alloc_valid,
      input wr_alloc_ready,
      output wr_alloc_dest,
      output wr_alloc_id,
      input wr_alloc_idx,
      input sram_rd_start_valid,
      input sram_rd_start_idx,
      output sram_rd_start_ack
  );

  modport merge(
      input rd_alloc_valid,
      output rd_alloc_ready,
      input rd_alloc_dest,
      input rd_alloc_id,
      output rd_alloc_idx,
      input wr_alloc_valid,
      output wr_alloc_ready,
      input wr_alloc_dest,
      input wr_alloc_id,
      output wr_alloc_idx,
      output sram_rd_start_valid,
      output sram_rd_start_idx,
      input sram_rd_start_ack
  );
endinterface
