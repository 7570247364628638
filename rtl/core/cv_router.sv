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

  localparam int unsigned WINDOW_W = $clog2(SRAM_BYTES);
  localparam logic [SRAM_WINDOW_ALIGN_W-1:0] OFFSET_MASK = ~SRAM_WINDOW_ALIGN_W'(SRAM_BYTES - 1);

  if ((SRAM_BYTES != (1 << WINDOW_W)) || (SRAM_BYTES > (1 << SRAM_WINDOW_ALIGN_W))) begin : g_size_check
    $error("cv_router needs a power-of-two SRAM_BYTES of at most 1 MiB");
  end

  function automatic dest_e decode(input logic [AXI_ADDR_W-1:0] addr,
                                   input logic [AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W] base);
    logic in_window;
    in_window = (addr[AXI_ADDR_W-1:SRAM_WINDOW_ALIGN_W] == base)
        && ((addr[SRAM_WINDOW_ALIGN_W-1:0] & OFFSET_MASK) == '0);
    return in_window ? DEST_SRAM : DEST_DEVICE;
  endfunction

  logic [LANES-1:0] ar_dest_copy;
  logic [LANES-1:0] aw_dest_copy;
  logic ar_dest_voted;
  logic aw_dest_voted;
  logic ar_to_sram;
  logic aw_to_sram;
  axi_ax_t ar_voted;
  axi_ax_t aw_voted;
  axi_w_t w_voted;

  logic ar_take;
  logic ar_queue_ready;
  logic aw_queue_ready;
  logic w_queue_ready;
  logic w_to_sram;
  logic [2:0] queue_corrected;
  logic table_corrected;

  // DESTINATION DECODE
  // Each copy is decoded on its own and the three decodes are voted, so one bad voter copy
  // cannot send a beat to the wrong destination.
  for (genvar copy = 0; copy < LANES; copy++) begin : g_decode
    assign ar_dest_copy[copy] = decode(voted.ar_copy[copy].addr, cfg.sram_base);
    assign aw_dest_copy[copy] = decode(voted.aw_copy[copy].addr, cfg.sram_base);
  end

  cv_vote3 u_ar_dest_vote (
      .a_i(ar_dest_copy[0]),
      .b_i(ar_dest_copy[1]),
      .c_i(ar_dest_copy[2]),
      .y_o(ar_dest_voted)
  );

  cv_vote3 u_aw_dest_vote (
      .a_i(aw_dest_copy[0]),
      .b_i(aw_dest_copy[1]),
      .c_i(aw_dest_copy[2]),
      .y_o(aw_dest_voted)
  );

  assign ar_to_sram = (ar_dest_voted == DEST_SRAM);
  assign aw_to_sram = (aw_dest_voted == DEST_SRAM);

  // SINGLE PAYLOADS FOR THE SRAM SIDE
  cv_vote3 #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_vote (
      .a_i(voted.ar_copy[0]),
      .b_i(voted.ar_copy[1]),
      .c_i(voted.ar_copy[2]),
      .y_o(ar_voted)
  );

  cv_vote3 #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_vote (
      .a_i(voted.aw_copy[0]),
      .b_i(voted.aw_copy[1]),
      .c_i(voted.aw_copy[2]),
      .y_o(aw_voted)
  );

  cv_vote3 #(
      .WIDTH($bits(axi_w_t))
  ) u_w_vote (
      .a_i(voted.w_copy[0]),
      .b_i(voted.w_copy[1]),
      .c_i(voted.w_copy[2]),
      .y_o(w_voted)
  );

  // READ ADDRESS
  // Every accept condition is registered state, so no READY of the egress or the SRAM reaches the
  // vote. An SRAM read only needs an order entry, because the table has one slot per entry.
  assign voted.ar_ready = order.rd_alloc_ready && (ar_to_sram || ar_queue_ready);
  assign ar_take = voted.ar_valid && voted.ar_ready;

  assign order.rd_alloc_valid = voted.ar_valid && (ar_to_sram || ar_queue_ready);
  assign order.rd_alloc_dest = dest_e'(ar_dest_voted);
  assign order.rd_alloc_id = ar_voted.id;

  cv_router_queue #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (voted.ar_valid && !ar_to_sram && order.rd_alloc_ready),
      .in_ready_o (ar_queue_ready),
      .in_copy_i  (voted.ar_copy),
      .out_valid_o(device.ar_valid),
      .out_ready_i(device.ar_ready),
      .out_copy_o (device.ar_copy),
      .count_o    (route.ar_queued),
      .corrected_o(queue_corrected[0])
  );

  cv_router_ar_table u_ar_table (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_i        (ar_take && ar_to_sram),
      .write_idx_i    (order.rd_alloc_idx),
      .write_payload_i(ar_voted),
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

  // WRITE ADDRESS
  assign voted.aw_ready = order.wr_alloc_ready && (aw_to_sram ? sram.aw_ready : aw_queue_ready);

  assign order.wr_alloc_valid = voted.aw_valid && (aw_to_sram ? sram.aw_ready : aw_queue_ready);
  assign order.wr_alloc_dest = dest_e'(aw_dest_voted);
  assign order.wr_alloc_id = aw_voted.id;

  assign sram.aw_valid = voted.aw_valid && aw_to_sram && order.wr_alloc_ready;
  assign sram.aw = aw_voted;
  assign sram.aw_tag = order.wr_alloc_idx;

  cv_router_queue #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (voted.aw_valid && !aw_to_sram && order.wr_alloc_ready),
      .in_ready_o (aw_queue_ready),
      .in_copy_i  (voted.aw_copy),
      .out_valid_o(device.aw_valid),
      .out_ready_i(device.aw_ready),
      .out_copy_o (device.aw_copy),
      .count_o    (route.aw_queued),
      .corrected_o(queue_corrected[1])
  );

  assign device.aw_held = 1'b0;

  // The voter adds a device burst to its owed W beats only once the AW has left here, so no W
  // beat of the burst can reach the device side ahead of its AW.
  assign route.aw_dest = dest_e'(aw_dest_voted);
  assign route.aw_passed = device.aw_valid && device.aw_ready;

  // WRITE DATA
  // The voter names the destination of its oldest open burst, which is the burst of every W beat
  // it offers, null beats in HOLD included.
  assign w_to_sram = (route.w_dest == DEST_SRAM);
  assign voted.w_ready = w_to_sram ? sram.w_ready : w_queue_ready;

  assign sram.w_valid = voted.w_valid && w_to_sram;
  assign sram.w = w_voted;
  assign route.sram_w_queued = sram.w_count;

  cv_router_queue #(
      .WIDTH($bits(axi_w_t))
  ) u_w_queue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (voted.w_valid && !w_to_sram),
      .in_ready_o (w_queue_ready),
      .in_copy_i  (voted.w_copy),
      .out_valid_o(device.w_valid),
      .out_ready_i(device.w_ready),
      .out_copy_o (device.w_copy),
      .count_o    (route.w_queued),
      .corrected_o(queue_corrected[2])
  );

  assign tmr_corrected_o = (|queue_corrected) || table_corrected;

endmodule
