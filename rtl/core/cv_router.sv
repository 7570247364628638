// Destination decode, order-table allocation, W steering and device queues of voted request beats.
module cv_router
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input  logic              clk,
    input  logic              rst_ni,
           cv_cfg_if.unit     cfg,
           cv_req_if.sink     voted,
           cv_req_if.source   device,
           cv_sram_if.router  sram,
           cv_order_if.router order,
           cv_route_if.router route,
    output logic              tmr_corrected_o
);

  logic ar_queue_valid;
  logic ar_queue_ready;
  logic ar_queue_empty;
  axi_ax_t [LANES-1:0] ar_queue_head;
  logic aw_queue_valid;
  logic aw_queue_ready;
  logic aw_queue_empty;
  axi_ax_t [LANES-1:0] aw_queue_head;
  logic w_queue_valid;
  logic w_queue_ready;
  logic w_queue_empty;
  axi_w_t [LANES-1:0] w_queue_head;
  logic unused_ar_take;
  logic unused_w_take;
  logic table_write;
  axi_ax_t table_payload;
  logic [2:0] queue_corrected;
  logic table_corrected;

  // VOTE-CYCLE DECISIONS
  cv_router_ctrl #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_ctrl (
      .cfg              (cfg),
      .voted            (voted),
      .device           (device),
      .rd_alloc_valid_o (order.rd_alloc_valid),
      .rd_alloc_ready_i (order.rd_alloc_ready),
      .rd_alloc_dest_o  (order.rd_alloc_dest),
      .rd_alloc_id_o    (order.rd_alloc_id),
      .wr_alloc_valid_o (order.wr_alloc_valid),
      .wr_alloc_ready_i (order.wr_alloc_ready),
      .wr_alloc_dest_o  (order.wr_alloc_dest),
      .wr_alloc_id_o    (order.wr_alloc_id),
      .sram_aw_valid_o  (sram.aw_valid),
      .sram_aw_ready_i  (sram.aw_ready),
      .sram_aw_o        (sram.aw),
      .sram_w_valid_o   (sram.w_valid),
      .sram_w_ready_i   (sram.w_ready),
      .sram_w_o         (sram.w),
      .table_write_o    (table_write),
      .table_payload_o  (table_payload),
      .aw_dest_o        (route.aw_dest),
      .w_dest_i         (route.w_dest),
      .ar_queue_valid_o (ar_queue_valid),
      .ar_queue_ready_i (ar_queue_ready),
      .ar_queue_empty_i (ar_queue_empty),
      .ar_queue_head_i  (ar_queue_head),
      .aw_queue_valid_o (aw_queue_valid),
      .aw_queue_ready_i (aw_queue_ready),
      .aw_queue_empty_i (aw_queue_empty),
      .aw_queue_head_i  (aw_queue_head),
      .w_queue_valid_o  (w_queue_valid),
      .w_queue_ready_i  (w_queue_ready),
      .w_queue_empty_i  (w_queue_empty),
      .w_queue_head_i   (w_queue_head),
      .queue_corrected_i(queue_corrected),
      .table_corrected_i(table_corrected),
      .tmr_corrected_o  (tmr_corrected_o)
  );

  // DEVICE QUEUES
  // The voter adds a device burst to its owed W beats only once the AW has left here, so no W
  // beat of the burst can reach the device side ahead of its AW. The take flag comes from the AW
  // queue rather than the control part, because the hold buffer's AW READY depends on the AW's
  // length, which the control part drives.
  cv_router_queue #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_queue_valid),
      .in_ready_o (ar_queue_ready),
      .in_copy_i  (voted.ar_copy),
      .out_ready_i(device.ar_ready),
      .out_take_o (unused_ar_take),
      .empty_o    (ar_queue_empty),
      .head_copy_o(ar_queue_head),
      .count_o    (route.ar_queued),
      .corrected_o(queue_corrected[0])
  );

  cv_router_queue #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_queue_valid),
      .in_ready_o (aw_queue_ready),
      .in_copy_i  (voted.aw_copy),
      .out_ready_i(device.aw_ready),
      .out_take_o (route.aw_passed),
      .empty_o    (aw_queue_empty),
      .head_copy_o(aw_queue_head),
      .count_o    (route.aw_queued),
      .corrected_o(queue_corrected[1])
  );

  cv_router_queue #(
      .WIDTH($bits(axi_w_t))
  ) u_w_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (w_queue_valid),
      .in_ready_o (w_queue_ready),
      .in_copy_i  (voted.w_copy),
      .out_ready_i(device.w_ready),
      .out_take_o (unused_w_take),
      .empty_o    (w_queue_empty),
      .head_copy_o(w_queue_head),
      .count_o    (route.w_queued),
      .corrected_o(queue_corrected[2])
  );

  // SRAM READ TABLE
  cv_router_ar_table u_ar_table (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_i        (table_write),
      .write_idx_i    (order.rd_alloc_idx),
      .write_payload_i(table_payload),
      .start_valid_i  (order.sram_rd_start_valid),
      .start_idx_i    (order.sram_rd_start_idx),
      .start_ack_o    (order.sram_rd_start_ack),
      .ar_valid_o     (sram.ar_valid),
      .ar_ready_i     (sram.ar_ready),
      .ar_o           (sram.ar),
      .ar_tag_o       (sram.ar_tag),
      .lost_o         (sram.ar_lost),
      .corrected_o    (table_corrected)
  );

  // SRAM AW TAG AND W FILL
  assign sram.aw_tag = order.wr_alloc_idx;
  assign route.sram_w_queued = sram.w_count;

endmodule
