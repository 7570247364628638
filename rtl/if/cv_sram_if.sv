// Lane traffic between the router and the SRAM controller, tagged with order-table entries.
interface cv_sram_if;
  import cv_pkg::*;

  // READ ADDRESS
  logic                      ar_valid;
  logic                      ar_ready;
  axi_ax_t                   ar;
  logic    [ORDER_IDX_W-1:0] ar_tag;
  logic                      ar_lost;  // one cycle: a parked read failed its check, never sent

  // WRITE ADDRESS AND DATA
  logic                      aw_valid;
  logic                      aw_ready;
  axi_ax_t                   aw;
  logic    [ORDER_IDX_W-1:0] aw_tag;
  logic                      w_valid;
  logic                      w_ready;
  axi_w_t                    w;

  // SRAM W QUEUE FILL
  logic [SRAM_W_COUNT_W-1:0] w_count;  // registered

  // READ DATA
  logic                      r_valid;
  logic                      r_ready;
  rsp_r_t                    r;
  logic    [ORDER_IDX_W-1:0] r_tag;

  // WRITE RESPONSE
  logic                      b_valid;
  logic                      b_ready;
  rsp_b_t                    b;
  logic    [ORDER_IDX_W-1:0] b_tag;

  modport router(
      output ar_valid,
      input ar_ready,
      output ar,
      output ar_tag,
      output ar_lost,
      output aw_valid,
      input aw_ready,
      output aw,
      output aw_tag,
      output w_valid,
      input w_ready,
      output w,
      input w_count
  );

  modport merge(
      input r_valid,
      output r_ready,
      input r,
      input r_tag,
      input b_valid,
      output b_ready,
      input b,
      input b_tag
  );

  modport ctrl(
      input ar_valid,
      output ar_ready,
      input ar,
      input ar_tag,
      input ar_lost,
      input aw_valid,
      output aw_ready,
      input aw,
      input aw_tag,
      input w_valid,
      output w_ready,
      input w,
      output w_count,
      output r_valid,
      input r_ready,
      output r,
      output r_tag,
      output b_valid,
      input b_ready,
      output b,
      output b_tag
  );
endinterface
