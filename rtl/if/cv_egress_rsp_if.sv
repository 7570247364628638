// Responses taken from the egress port, R data already encoded.
interface cv_egress_rsp_if;
  import cv_pkg::*;

  logic   r_valid;
  logic   r_ready;
  rsp_r_t r;
  logic   b_valid;
  logic   b_ready;
  rsp_b_t b;

  modport egress(output r_valid, input r_ready, output r, output b_valid, input b_ready, output b);

  modport merge(input r_valid, output r_ready, input r, input b_valid, output b_ready, input b);
endinterface
