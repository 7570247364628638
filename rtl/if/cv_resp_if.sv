// One R beat and one B per cycle from the response merge to the replicator.
interface cv_resp_if;
  import cv_pkg::*;

  logic   r_valid;
  rsp_r_t r;
  logic   b_valid;
  rsp_b_t b;

  modport merge(output r_valid, output r, output b_valid, output b);

  modport replicator(input r_valid, input r, input b_valid, input b);
endinterface
