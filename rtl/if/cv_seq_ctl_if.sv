// Halt, lane reset and state-port requests issued by the sequencer at the common cycle.
interface cv_seq_ctl_if;
  import cv_pkg::*;

  logic                          halt;
  logic      [        LANES-1:0] lane_reset;
  logic                          state_req_valid;
  state_op_e                     state_req_op;
  logic      [STATE_INDEX_W-1:0] state_req_index;
  logic      [ STATE_DATA_W-1:0] state_req_wdata;

  modport sequencer(
      output halt,
      output lane_reset,
      output state_req_valid,
      output state_req_op,
      output state_req_index,
      output state_req_wdata
  );

  modport replicator(
      input halt,
      input lane_reset,
      input state_req_valid,
      input state_req_op,
      input state_req_index,
      input state_req_wdata
  );
endinterface
