// Responses taken from the egress port, R data already encoded.
interface cv_egress_rsp_if;
  import cv_pkg::*;

  logic   r_valid;
  logic   r_ready;
  rsp_r_t r;
  logic   r_next_valid;
  logic   r_next_ready;
  rsp_r_t r_next;
  logic   b_valid;
  logic   b_ready;
  rsp_b_t b;
  logic   b_held;  // egress ID bit 4: the B of a write released from the hold buffer

  modport egress(
      output r_valid,
      input r_ready,
      output r,
      output r_next_valid,
      input r_next_ready,
      output r_next,
      output b_valid,
      input b_ready,
      output b,
      output b_held
  );

  modport merge(
      input r_valid,
      output r_ready,
      input r,
      input r_next_valid,
      output r_next_ready,
      input r_next,
      input b_valid,
      output b_ready,
      input b,
      input b_held
  );
endinterface
