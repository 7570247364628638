// Voted configuration from the register file.
interface cv_cfg_if;
  import cv_pkg::*;

  logic [                       LANES-1:0]               lane_enable;
  logic [                       LANES-1:0][OFFSET_W-1:0] lane_offset;
  logic [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W]               sram_base;
  logic [            SCRUB_INTERVAL_W-1:0]               scrub_interval;

  modport regfile(output lane_enable, output lane_offset, output sram_base, output scrub_interval);

  modport unit(input lane_enable, input lane_offset, input sram_base, input scrub_interval);
endinterface
