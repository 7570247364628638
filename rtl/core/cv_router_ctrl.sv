// Vote-cycle decisions of the router, and the pass of beats past empty device queues.
module cv_router_ctrl
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
           cv_cfg_if.unit                  cfg,
           cv_req_if.sink                  voted,
           cv_req_if.source                device,
    // ORDER ALLOCATION
    output logic                           rd_alloc_valid_o,
    input  logic                           rd_alloc_ready_i,
    output dest_e                          rd_alloc_dest_o,
    output logic            [AXI_ID_W-1:0] rd_alloc_id_o,
    output logic                           wr_alloc_valid_o,
    input  logic                           wr_alloc_ready_i,
    output dest_e                          wr_alloc_dest_o,
    output logic            [AXI_ID_W-1:0] wr_alloc_id_o,
    // SRAM SIDE
    output logic                           sram_aw_valid_o,
    input  logic                           sram_aw_ready_i,
    output axi_ax_t                        sram_aw_o,
    output logic                           sram_w_valid_o,
    input  logic                           sram_w_ready_i,
    output axi_w_t                         sram_w_o,
    output logic                           table_write_o,
    output axi_ax_t                        table_payload_o,
    // VOTER ROUTE
    output dest_e                          aw_dest_o,
    input  dest_e                          w_dest_i,
    // DEVICE QUEUES
    output logic                           ar_queue_valid_o,
    input  logic                           ar_queue_ready_i,
    input  logic                           ar_queue_empty_i,
    input  axi_ax_t         [   LANES-1:0] ar_queue_head_i,
    output logic                           aw_queue_valid_o,
    input  logic                           aw_queue_ready_i,
    input  logic                           aw_queue_empty_i,
    input  axi_ax_t         [   LANES-1:0] aw_queue_head_i,
    output logic                           w_queue_valid_o,
    input  logic                           w_queue_ready_i,
    input  logic                           w_queue_empty_i,
    input  axi_w_t          [   LANES-1:0] w_queue_head_i,
    // CORRECTED COPIES
    input  logic            [         2:0] queue_corrected_i,
    input  logic                           table_corrected_i,
    output logic                           tmr_corrected_o
);

  localparam int unsigned WINDOW_W = $clog2(SRAM_BYTES);
  localparam logic [SRAM_WINDOW_ALIGN_W-1:0] OFFSET_MASK = ~SRAM_WINDOW_ALIGN_W'(SRAM_BYTES - 1);

  if ((SRAM_BYTES != (1 << WINDOW_W)) || (SRAM_BYTES > (1 << SRAM_WINDOW_ALIGN_W))) begin : g_size_check
    $error("cv_router_ctrl needs a power-of-two SRAM_BYTES of at most 1 MiB");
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
  logic w_to_sram;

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
  assign voted.ar_ready = rd_alloc_ready_i && (ar_to_sram || ar_queue_ready_i);

  assign rd_alloc_valid_o = voted.ar_valid && (ar_to_sram || ar_queue_ready_i);
  assign rd_alloc_dest_o = dest_e'(ar_dest_voted);
  assign rd_alloc_id_o = ar_voted.id;

  assign ar_queue_valid_o = voted.ar_valid && !ar_to_sram && rd_alloc_ready_i;

  cv_router_pass #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_pass (
      .in_valid_i   (ar_queue_valid_o),
      .in_copy_i    (voted.ar_copy),
      .queue_empty_i(ar_queue_empty_i),
      .queue_head_i (ar_queue_head_i),
      .out_valid_o  (device.ar_valid),
      .out_copy_o   (device.ar_copy)
  );

  assign table_write_o = voted.ar_valid && rd_alloc_ready_i && ar_to_sram;
  assign table_payload_o = ar_voted;

  // WRITE ADDRESS
  assign voted.aw_ready = wr_alloc_ready_i && (aw_to_sram ? sram_aw_ready_i : aw_queue_ready_i);

  assign wr_alloc_valid_o = voted.aw_valid && (aw_to_sram ? sram_aw_ready_i : aw_queue_ready_i);
  assign wr_alloc_dest_o = dest_e'(aw_dest_voted);
  assign wr_alloc_id_o = aw_voted.id;

  assign sram_aw_valid_o = voted.aw_valid && aw_to_sram && wr_alloc_ready_i;
  assign sram_aw_o = aw_voted;

  assign aw_queue_valid_o = voted.aw_valid && !aw_to_sram && wr_alloc_ready_i;

  cv_router_pass #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_pass (
      .in_valid_i   (aw_queue_valid_o),
      .in_copy_i    (voted.aw_copy),
      .queue_empty_i(aw_queue_empty_i),
      .queue_head_i (aw_queue_head_i),
      .out_valid_o  (device.aw_valid),
      .out_copy_o   (device.aw_copy)
  );

  assign device.aw_held = 1'b0;

  assign aw_dest_o = dest_e'(aw_dest_voted);

  // WRITE DATA
  // The voter names the destination of its oldest open burst, which is the burst of every W beat
  // it offers, null beats in HOLD included.
  assign w_to_sram = (w_dest_i == DEST_SRAM);
  assign voted.w_ready = w_to_sram ? sram_w_ready_i : w_queue_ready_i;

  assign sram_w_valid_o = voted.w_valid && w_to_sram;
  assign sram_w_o = w_voted;

  assign w_queue_valid_o = voted.w_valid && !w_to_sram;

  cv_router_pass #(
      .WIDTH($bits(axi_w_t))
  ) u_w_pass (
      .in_valid_i   (w_queue_valid_o),
      .in_copy_i    (voted.w_copy),
      .queue_empty_i(w_queue_empty_i),
      .queue_head_i (w_queue_head_i),
      .out_valid_o  (device.w_valid),
      .out_copy_o   (device.w_copy)
  );

  assign tmr_corrected_o = (|queue_corrected_i) || table_corrected_i;

endmodule
