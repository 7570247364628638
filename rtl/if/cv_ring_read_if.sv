// Register-file reads of one event-ring record through the event log.
interface cv_ring_read_if;
  import cv_pkg::*;

  logic                  req_valid;  // one cycle
  logic [RING_IDX_W-1:0] req_index;
  logic                  busy;
  logic                  rsp_valid;  // one cycle, with the corrected record
  logic [  RECORD_W-1:0] rsp_record;
  logic                  rsp_error;  // uncorrectable codeword

  modport regfile(
      output req_valid,
      output req_index,
      input busy,
      input rsp_valid,
      input rsp_record,
      input rsp_error
  );

  modport event_log(
      input req_valid,
      input req_index,
      output busy,
      output rsp_valid,
      output rsp_record,
      output rsp_error
  );
endinterface
