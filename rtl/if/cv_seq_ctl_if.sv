// Halt, lane reset, state-port requests and interrupt record control issued by the sequencer.
interface cv_seq_ctl_if;
  import cv_pkg::*;

  logic                          halt;
  logic      [        LANES-1:0] lane_reset;
  logic                          state_req_valid;
  logic      [        LANES-1:0] state_req_lanes;  // lanes that take this request
  state_op_e                     state_req_op;
  logic      [STATE_INDEX_W-1:0] state_req_index;
  logic      [ STATE_DATA_W-1:0] state_req_wdata;
  logic                          irq_commit;       // forget the interrupts delivered so far
  logic                          irq_replay;       // deliver the recorded interrupts again

  modport sequencer(
      output halt,
      output lane_reset,
      output state_req_valid,
      output state_req_lanes,
      output state_req_op,
      output state_req_index,
      output state_req_wdata,
      output irq_commit,
      output irq_replay
  );

  modport replicator(
      input halt,
      input lane_reset,
      input state_req_valid,
      input state_req_lanes,
      input state_req_op,
      input state_req_index,
      input state_req_wdata,
      input irq_commit,
      input irq_replay
  );
endinterface
