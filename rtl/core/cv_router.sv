// Destination decode, order-table allocation and W steering of voted request beats.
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

  logic ar_dest_ready;
  logic aw_dest_ready;
  logic ar_release;
  logic aw_release;

  logic steer_valid;
  logic steer_full;
  dest_e steer_head;
  logic w_to_sram;
  logic w_dest_ready;
  logic steer_corrected;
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
  // An SRAM read only needs an order entry, because the table has one slot per entry.
  assign ar_dest_ready = ar_to_sram || device.ar_ready;
  assign ar_release = voted.ar_valid && voted.ar_ready;

  assign voted.ar_ready = order.rd_alloc_ready && ar_dest_ready;
  assign order.rd_alloc_valid = voted.ar_valid && ar_dest_ready;
  assign order.rd_alloc_dest = dest_e'(ar_dest_voted);
  assign order.rd_alloc_id = ar_voted.id;

  assign device.ar_valid = voted.ar_valid && !ar_to_sram && order.rd_alloc_ready;
  assign device.ar_copy = voted.ar_copy;

  cv_router_ar_table u_ar_table (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_i        (ar_release && ar_to_sram),
      .write_idx_i    (order.rd_alloc_idx),
      .write_payload_i(ar_voted),
      .start_valid_i  (order.sram_rd_start_valid),
      .start_idx_i    (order.sram_rd_start_idx),
      .start_ack_o    (order.sram_rd_start_ack),
      .ar_valid_o     (sram.ar_valid),
      .ar_ready_i     (sram.ar_ready),
      .ar_o           (sram.ar),
      .ar_tag_o       (sram.ar_tag),
      .corrected_o    (table_corrected)
  );

  // WRITE ADDRESS
  assign aw_dest_ready = !steer_full && (aw_to_sram ? sram.aw_ready : device.aw_ready);
  assign aw_release = voted.aw_valid && voted.aw_ready;

  assign voted.aw_ready = order.wr_alloc_ready && aw_dest_ready;
  assign order.wr_alloc_valid = voted.aw_valid && aw_dest_ready;
  assign order.wr_alloc_dest = dest_e'(aw_dest_voted);
  assign order.wr_alloc_id = aw_voted.id;

  assign device.aw_valid = voted.aw_valid && !aw_to_sram && order.wr_alloc_ready && !steer_full;
  assign device.aw_copy = voted.aw_copy;
  assign device.aw_held = 1'b0;

  assign sram.aw_valid = voted.aw_valid && aw_to_sram && order.wr_alloc_ready && !steer_full;
  assign sram.aw = aw_voted;
  assign sram.aw_tag = order.wr_alloc_idx;

  // WRITE DATA STEERING
  cv_router_steer u_steer (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .push_i     (aw_release),
      .push_dest_i(dest_e'(aw_dest_voted)),
      .pop_i      (voted.w_valid && voted.w_ready && w_voted.last),
      .valid_o    (steer_valid),
      .head_o     (steer_head),
      .full_o     (steer_full),
      .corrected_o(steer_corrected)
  );

  assign w_to_sram = (steer_head == DEST_SRAM);
  assign w_dest_ready = steer_valid && (w_to_sram ? sram.w_ready : device.w_ready);

  assign voted.w_ready = w_dest_ready;

  assign device.w_valid = voted.w_valid && steer_valid && !w_to_sram;
  assign device.w_copy = voted.w_copy;

  assign sram.w_valid = voted.w_valid && steer_valid && w_to_sram;
  assign sram.w = w_voted;

  assign tmr_corrected_o = steer_corrected || table_corrected;

endmodule
