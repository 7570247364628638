// Voted request beats in three copies, one per voter, with one handshake per channel.
interface cv_req_if;
  import cv_pkg::*;

  logic                aw_valid;
  logic                aw_ready;
  axi_ax_t [LANES-1:0] aw_copy;
  logic                aw_held;  // released from the DMR hold buffer, egress ID bit 4
  logic                w_valid;
  logic                w_ready;
  axi_w_t  [LANES-1:0] w_copy;
  logic                ar_valid;
  logic                ar_ready;
  axi_ax_t [LANES-1:0] ar_copy;

  modport source(
      output aw_valid,
      input aw_ready,
      output aw_copy,
      output aw_held,
      output w_valid,
      input w_ready,
      output w_copy,
      output ar_valid,
      input ar_ready,
      output ar_copy
  );

  modport sink(
      input aw_valid,
      output aw_ready,
      input aw_copy,
      input aw_held,
      input w_valid,
      output w_ready,
      input w_copy,
      input ar_valid,
      output ar_ready,
      input ar_copy
  );
endinterface
