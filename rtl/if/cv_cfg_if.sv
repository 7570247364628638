// Voted configuration and software requests from the register file.
interface cv_cfg_if;
  import cv_pkg::*;

  logic [LANES-1:0] lane_enable;
  logic [LANES-1:0][OFFSET_W-1:0] lane_offset;
  logic [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W] sram_base;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic [CKPT_INTERVAL_W-1:0] ckpt_interval;
  logic [UNDO_COUNT_W-1:0] log_high_water;
  logic [WDT_TIMEOUT_W-1:0] wdt_timeout;  // 0 turns it off
  logic [RECOVERY_WINDOW_W-1:0] recovery_window;
  logic [LANE_RESET_LEN_W-1:0] lane_reset_len;  // at least LANE_RESET_LEN_MIN
  logic sw_checkpoint;  // one-cycle request
  logic sw_rollback;  // one-cycle request

  modport regfile(
      output lane_enable,
      output lane_offset,
      output sram_base,
      output scrub_interval,
      output ckpt_interval,
      output log_high_water,
      output wdt_timeout,
      output recovery_window,
      output lane_reset_len,
      output sw_checkpoint,
      output sw_rollback
  );

  modport unit(
      input lane_enable,
      input lane_offset,
      input sram_base,
      input scrub_interval,
      input ckpt_interval,
      input log_high_water,
      input wdt_timeout,
      input recovery_window,
      input lane_reset_len,
      input sw_checkpoint,
      input sw_rollback
  );
endinterface
