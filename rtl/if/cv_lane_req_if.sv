// Channel FIFO heads of one lane's ingress, as seen by the voter.
interface cv_lane_req_if;
  import cv_pkg::*;

  // GRANTS AT THE COMMON CYCLE
  logic    grant_aw;
  logic    grant_w;
  logic    grant_ar;

  // HANDSHAKES RE-ALIGNED TO COMMON TIME
  logic    arrive_aw;
  logic    arrive_w;
  logic    arrive_ar;

  // FIFO HEADS
  logic    aw_head_valid;
  axi_ax_t aw_head;
  logic    aw_pop;
  logic    w_head_valid;
  axi_w_t  w_head;
  logic    w_pop;
  logic    ar_head_valid;
  axi_ax_t ar_head;
  logic    ar_pop;

  modport ingress(
      input grant_aw,
      input grant_w,
      input grant_ar,
      output arrive_aw,
      output arrive_w,
      output arrive_ar,
      output aw_head_valid,
      output aw_head,
      input aw_pop,
      output w_head_valid,
      output w_head,
      input w_pop,
      output ar_head_valid,
      output ar_head,
      input ar_pop
  );

  modport voter(
      output grant_aw,
      output grant_w,
      output grant_ar,
      input arrive_aw,
      input arrive_w,
      input arrive_ar,
      input aw_head_valid,
      input aw_head,
      output aw_pop,
      input w_head_valid,
      input w_head,
      output w_pop,
      input ar_head_valid,
      input ar_head,
      output ar_pop
  );
endinterface
