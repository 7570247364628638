// Destinations and queue fill exchanged between the router and the voter for grants and W adds.
interface cv_route_if;
  import cv_pkg::*;

  dest_e                      aw_dest;  // destination of the AW offered this cycle
  logic                       aw_passed;  // a device AW left the router
  dest_e                      w_dest;  // destination of the oldest open burst
  logic  [DEVICE_COUNT_W-1:0] ar_queued;
  logic  [DEVICE_COUNT_W-1:0] aw_queued;
  logic  [DEVICE_COUNT_W-1:0] w_queued;
  logic  [SRAM_W_COUNT_W-1:0] sram_w_queued;

  modport router(
      output aw_dest,
      output aw_passed,
      input w_dest,
      output ar_queued,
      output aw_queued,
      output w_queued,
      output sram_w_queued
  );

  modport voter(
      input aw_dest,
      input aw_passed,
      output w_dest,
      input ar_queued,
      input aw_queued,
      input w_queued,
      input sram_w_queued
  );
endinterface
