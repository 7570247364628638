// Lane-side capture, channel queues and re-alignment of one lane.
module cv_lane_ingress
  import cv_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  logic                                     rst_gate_ni,
           cv_lanetime_if.unit                       lanetime,
           cv_lane_req_if.ingress                    req,
           cv_lane_mon_if.ingress                    mon,
           cv_inject_if.lane                         inject,
    output logic                                     beat_fired_o,
    input  logic                                     awvalid_i,
    output logic                                     awready_o,
    input  logic                  [    AXI_ID_W-1:0] awid_i,
    input  logic                  [  AXI_ADDR_W-1:0] awaddr_i,
    input  logic                  [   AXI_LEN_W-1:0] awlen_i,
    input  logic                  [  AXI_SIZE_W-1:0] awsize_i,
    input  logic                  [ AXI_BURST_W-1:0] awburst_i,
    input  logic                                     awlock_i,
    input  logic                  [ AXI_CACHE_W-1:0] awcache_i,
    input  logic                  [  AXI_PROT_W-1:0] awprot_i,
    input  logic                  [   AXI_QOS_W-1:0] awqos_i,
    input  logic                                     wvalid_i,
    output logic                                     wready_o,
    input  logic                  [  AXI_DATA_W-1:0] wdata_i,
    input  logic                  [  AXI_STRB_W-1:0] wstrb_i,
    input  logic                                     wlast_i,
    input  logic                                     arvalid_i,
    output logic                                     arready_o,
    input  logic                  [    AXI_ID_W-1:0] arid_i,
    input  logic                  [  AXI_ADDR_W-1:0] araddr_i,
    input  logic                  [   AXI_LEN_W-1:0] arlen_i,
    input  logic                  [  AXI_SIZE_W-1:0] arsize_i,
    input  logic                  [ AXI_BURST_W-1:0] arburst_i,
    input  logic                                     arlock_i,
    input  logic                  [ AXI_CACHE_W-1:0] arcache_i,
    input  logic                  [  AXI_PROT_W-1:0] arprot_i,
    input  logic                  [   AXI_QOS_W-1:0] arqos_i,
    input  logic                                     rready_i,
    input  logic                                     bready_i,
    input  logic                  [ HEARTBEAT_W-1:0] heartbeat_i,
    input  logic                                     halted_i,
    input  logic                                     state_rsp_valid_i,
    input  logic                  [STATE_DATA_W-1:0] state_rsp_rdata_i
);

  localparam int unsigned CHANNELS = 3;
  localparam int unsigned AX_W = $bits(axi_ax_t);
  localparam int unsigned W_W = $bits(axi_w_t);
  localparam int unsigned MON_W = 4 + HEARTBEAT_W + STATE_DATA_W;

  logic [OFFSET_W-1:0] own_offset;
  logic [OFFSET_W-1:0] align_delay;  // skew minus own offset
  logic [CHANNELS-1:0] ready_delayed;  // AR, W, AW

  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;
  logic [CHANNELS-1:0] handshake_q;

  axi_ax_t aw_port;
  axi_ax_t ar_port;
  axi_ax_t aw_beat;
  axi_w_t w_beat;
  axi_ax_t ar_beat;
  ecc_check_t w_check;
  logic [AXI_DATA_W-1:0] w_data;

  logic aw_empty;
  logic w_empty;
  logic ar_empty;

  // LANE TIME
  // A retired lane can be left with an offset above the skew. Its arrivals are never voted, so
  // its alignment is clamped to zero instead of wrapping.
  assign own_offset  = lanetime.offset[LANE];
  assign align_delay = (lanetime.skew >= own_offset) ? lanetime.skew - own_offset : '0;

  // READY FROM THE COMMON GRANTS
  cv_lane_delay #(
      .WIDTH(CHANNELS)
  ) u_ready_delay (
      .clk    (clk),
      .rst_ni (rst_ni),
      .delay_i(own_offset),
      .d_i    ({req.grant_ar, req.grant_w, req.grant_aw}),
      .q_o    (ready_delayed)
  );

  // The delay taps and the voter grants keep their old values in the first cycle of a reset, so
  // READY is gated with the reset itself to refuse every beat in that cycle.
  assign {arready_o, wready_o, awready_o} = rst_gate_ni ? ready_delayed : '0;

  assign aw_handshake = awvalid_i && awready_o;
  assign w_handshake = wvalid_i && wready_o;
  assign ar_handshake = arvalid_i && arready_o;

  // INJECTED FLIPS
  // The flip masks are zero unless this lane's channel is armed, so an idle injection leaves the
  // captured beats unchanged. W data is flipped before its check bits are computed, so the voter
  // sees a lane that differs and not a broken codeword.
  localparam int unsigned LEN_FIELD_W = AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;

  logic beat_armed;
  axi_ax_t ax_flip;
  axi_ax_t aw_flip;
  axi_ax_t ar_flip;
  logic [AXI_DATA_W-1:0] w_flip;

  assign beat_armed = inject.beat_arm && (inject.beat_lane == LANE_W'(LANE));

  always_comb begin
    ax_flip = '0;
    case (inject.beat_word)
      2'd0: ax_flip.addr[INJECT_MASK_W-1:0] = inject.beat_mask;
      2'd1:
      ax_flip.addr[AXI_ADDR_W-1:INJECT_MASK_W] = inject.beat_mask[AXI_ADDR_W-INJECT_MASK_W-1:0];
      2'd2: {ax_flip.len, ax_flip.size, ax_flip.burst} = inject.beat_mask[LEN_FIELD_W-1:0];
      default: ax_flip.id = inject.beat_mask[AXI_ID_W-1:0];
    endcase
  end

  assign aw_flip = (beat_armed && (inject.beat_channel == CHAN_AW)) ? ax_flip : '0;
  assign ar_flip = (beat_armed && (inject.beat_channel == CHAN_AR)) ? ax_flip : '0;
  assign w_flip = (beat_armed && (inject.beat_channel == CHAN_W)) ?
      AXI_DATA_W'(inject.beat_mask) << (INJECT_MASK_W * inject.beat_word) : '0;

  assign beat_fired_o = beat_armed && (
      (inject.beat_channel == CHAN_AW && aw_handshake) ||
      (inject.beat_channel == CHAN_W && w_handshake) ||
      (inject.beat_channel == CHAN_AR && ar_handshake));

  // BEAT CAPTURE
  assign aw_port = '{
          id: awid_i,
          addr: awaddr_i,
          len: awlen_i,
          size: awsize_i,
          burst: axi_burst_e'(awburst_i),
          lock: awlock_i,
          cache: awcache_i,
          prot: awprot_i,
          qos: awqos_i
      };

  assign ar_port = '{
          id: arid_i,
          addr: araddr_i,
          len: arlen_i,
          size: arsize_i,
          burst: axi_burst_e'(arburst_i),
          lock: arlock_i,
          cache: arcache_i,
          prot: arprot_i,
          qos: arqos_i
      };

  assign aw_beat = aw_port ^ aw_flip;
  assign ar_beat = ar_port ^ ar_flip;
  assign w_data = wdata_i ^ w_flip;

  cv_secded_enc u_w_encode (
      .data_i (w_data),
      .check_o(w_check)
  );

  assign w_beat = '{check: w_check, data: w_data, strb: wstrb_i, last: wlast_i};

  // CHANNEL FIFOS
  // The voter's credits bound the fill level, so the full flags and counts are left open here.
  /* verilator lint_off PINCONNECTEMPTY */
  cv_fifo #(
      .WIDTH(AX_W),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_aw_fifo (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .clear_i    (lanetime.restart),
      .push_i     (aw_handshake),
      .push_data_i(aw_beat),
      .pop_i      (req.aw_pop),
      .head_o     (req.aw_head),
      .empty_o    (aw_empty),
      .full_o     (),
      .count_o    ()
  );

  cv_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .clear_i    (lanetime.restart),
      .push_i     (w_handshake),
      .push_data_i(w_beat),
      .pop_i      (req.w_pop),
      .head_o     (req.w_head),
      .empty_o    (w_empty),
      .full_o     (),
      .count_o    ()
  );

  cv_fifo #(
      .WIDTH(AX_W),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_ar_fifo (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .clear_i    (lanetime.restart),
      .push_i     (ar_handshake),
      .push_data_i(ar_beat),
      .pop_i      (req.ar_pop),
      .head_o     (req.ar_head),
      .empty_o    (ar_empty),
      .full_o     (),
      .count_o    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign req.aw_head_valid = !aw_empty;
  assign req.w_head_valid  = !w_empty;
  assign req.ar_head_valid = !ar_empty;

  // ARRIVAL RE-ALIGNMENT
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      handshake_q <= '0;
    end else begin
      handshake_q <= {ar_handshake, w_handshake, aw_handshake};
    end
  end

  cv_lane_delay #(
      .WIDTH(CHANNELS)
  ) u_arrive_delay (
      .clk    (clk),
      .rst_ni (rst_ni),
      .delay_i(align_delay),
      .d_i    (handshake_q),
      .q_o    ({req.arrive_ar, req.arrive_w, req.arrive_aw})
  );

  // LANE STATUS RE-ALIGNMENT
  logic [HEARTBEAT_W-1:0] heartbeat_aligned;

  cv_lane_delay #(
      .WIDTH(MON_W)
  ) u_mon_delay (
      .clk(clk),
      .rst_ni(rst_ni),
      .delay_i(align_delay),
      .d_i({rready_i, bready_i, heartbeat_i, halted_i, state_rsp_valid_i, state_rsp_rdata_i}),
      .q_o({
        mon.rready,
        mon.bready,
        heartbeat_aligned,
        mon.halted,
        mon.state_rsp_valid,
        mon.state_rsp_rdata
      })
  );

  // HEARTBEAT HOLD
  // An injected hold keeps the re-aligned heartbeat at the value it had in the cycle of the
  // request, for the requested number of cycles after it.
  logic [INJECT_CYCLES_W-1:0] hold_cycles_q;
  logic [HEARTBEAT_W-1:0] heartbeat_last_q;
  logic hold_start;

  assign hold_start = inject.heartbeat_start && (inject.heartbeat_lane == LANE_W'(LANE));

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      hold_cycles_q <= '0;
      heartbeat_last_q <= '0;
    end else begin
      heartbeat_last_q <= mon.heartbeat;
      if (hold_start) begin
        hold_cycles_q <= inject.heartbeat_cycles;
      end else if (hold_cycles_q != '0) begin
        hold_cycles_q <= hold_cycles_q - 1'b1;
      end
    end
  end

  assign mon.heartbeat = (hold_cycles_q != '0) ? heartbeat_last_q : heartbeat_aligned;

endmodule
