// Lane-side status of one lane, re-aligned to common time by its ingress.
interface cv_lane_mon_if;
  import cv_pkg::*;

  logic                    rready;
  logic                    bready;
  logic [ HEARTBEAT_W-1:0] heartbeat;
  logic                    halted;
  logic                    state_rsp_valid;
  logic [STATE_DATA_W-1:0] state_rsp_rdata;

  modport ingress(
      output rready,
      output bready,
      output heartbeat,
      output halted,
      output state_rsp_valid,
      output state_rsp_rdata
  );

  modport monitor(
      input rready,
      input bready,
      input heartbeat,
      input halted,
      input state_rsp_valid,
      input state_rsp_rdata
  );
endinterface
