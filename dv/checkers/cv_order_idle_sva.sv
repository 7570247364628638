// With the order tables idle, every device write allocated since reset has its B from the buffer.
module cv_order_idle_sva
  import cv_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(ORDER_ENTRIES + 1) + 1
) (
    input logic                   clk,
    input logic                   rst_ni,
    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input dest_e                  alloc_dest,
    input logic    [AXI_ID_W-1:0] alloc_id,
    input logic                   aw_valid,     // device write taken by the hold buffer
    input logic                   aw_ready,
    input axi_ax_t [   LANES-1:0] aw_copy,
    input logic                   b_valid,      // B from the hold buffer to the merge
    input logic                   b_ready,
    input logic    [AXI_ID_W-1:0] b_id,
    input logic                   resp_idle
);

  logic [AXI_IDS-1:0][COUNT_W-1:0] open_q;  // device writes allocated without a B, per ID
  logic [AXI_IDS-1:0][COUNT_W-1:0] queued_q;  // device writes allocated, not yet at the buffer
  logic alloc_take;
  logic aw_take;
  logic b_take;
  logic all_answered;
  logic [AXI_ID_W-1:0] aw_id;

  assign alloc_take = alloc_valid && alloc_ready && (alloc_dest == DEST_DEVICE);
  assign aw_take = aw_valid && aw_ready;
  assign aw_id = (aw_copy[0].id & aw_copy[1].id) | (aw_copy[0].id & aw_copy[2].id)
      | (aw_copy[1].id & aw_copy[2].id);
  assign b_take = b_valid && b_ready;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      open_q   <= '0;
      queued_q <= '0;
    end else begin
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        open_q[id] <= open_q[id] + COUNT_W'(alloc_take && alloc_id == AXI_ID_W'(id))
            - COUNT_W'(b_take && b_id == AXI_ID_W'(id));
        queued_q[id] <= queued_q[id] + COUNT_W'(alloc_take && alloc_id == AXI_ID_W'(id))
            - COUNT_W'(aw_take && aw_id == AXI_ID_W'(id));
      end
    end
  end

  always_comb begin
    all_answered = 1'b1;
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      all_answered &= (open_q[id] == '0);
    end
  end

  idle_means_answered :
  assert property (@(posedge clk) disable iff (!rst_ni) !resp_idle || all_answered);

  // RULES OF THE NEIGHBOURS
  // The router allocates before the hold buffer takes the write, and the buffer answers only what
  // it took. The merge harness assumes both, and the top-level bench checks them.
`ifndef FORMAL
  intake_allocated :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !aw_take || queued_q[aw_id] != '0 || (alloc_take && alloc_id == aw_id));

  answer_allocated :
  assert property (@(posedge clk) disable iff (!rst_ni) !b_take || open_q[b_id] != '0);
`endif

endmodule

`ifndef FORMAL
bind cv_top cv_order_idle_sva u_cv_order_idle_sva (
    .clk        (clk),
    .rst_ni     (rst_sys_n),
    .alloc_valid(order.wr_alloc_valid),
    .alloc_ready(order.wr_alloc_ready),
    .alloc_dest (order.wr_alloc_dest),
    .alloc_id   (order.wr_alloc_id),
    .aw_valid   (device_voted.aw_valid),
    .aw_ready   (device_voted.aw_ready),
    .aw_copy    (device_voted.aw_copy),
    .b_valid    (held_rsp.b_valid),
    .b_ready    (held_rsp.b_ready),
    .b_id       (held_rsp.b.id),
    .resp_idle  (drain.resp_idle)
);
`endif
