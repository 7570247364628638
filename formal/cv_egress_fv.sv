// Formal harness of the egress port, watching one device write through supervisor resets.
module cv_egress_fv
  import cv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_por_ni,
    input logic                      rst_ni,
    input logic                      watch,
    input logic    [  AXI_LEN_W-1:0] watch_beat,
    input logic    [     LANE_W-1:0] bad_lane,
    input logic                      aw_valid,
    input axi_ax_t                   aw,
    input axi_ax_t                   aw_bad,
    input logic                      aw_held,
    input logic                      w_valid,
    input logic                      w_data,
    input logic    [ AXI_STRB_W-1:0] w_strb,
    input axi_w_t                    w_bad,
    input logic                      ar_valid,
    input logic    [   AXI_ID_W-1:0] ar_id,
    input logic                      awready,
    input logic                      wready,
    input logic                      arready,
    input logic                      bvalid,
    input logic    [EGRESS_ID_W-1:0] bid,
    input logic    [ AXI_RESP_W-1:0] bresp,
    input logic                      rvalid,
    input logic    [EGRESS_ID_W-1:0] rid,
    input logic    [ AXI_RESP_W-1:0] rresp,
    input logic                      rlast,
    input logic                      merge_r_ready,
    input logic                      merge_r_next_ready,
    input logic                      merge_b_ready
);

  logic first_cycle = 1'b1;
  axi_w_t w_beat;
  axi_ax_t aw_good;
  axi_ax_t ar;

  logic m_awvalid;
  logic [EGRESS_ID_W-1:0] m_awid;
  logic [AXI_ADDR_W-1:0] m_awaddr;
  logic [AXI_LEN_W-1:0] m_awlen;
  logic [AXI_SIZE_W-1:0] m_awsize;
  logic [AXI_BURST_W-1:0] m_awburst;
  logic m_awlock;
  logic [AXI_CACHE_W-1:0] m_awcache;
  logic [AXI_PROT_W-1:0] m_awprot;
  logic [AXI_QOS_W-1:0] m_awqos;
  logic m_wvalid;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bready;
  logic m_arvalid;
  logic [EGRESS_ID_W-1:0] m_arid;
  logic [AXI_ADDR_W-1:0] m_araddr;
  logic [AXI_LEN_W-1:0] m_arlen;
  logic [AXI_SIZE_W-1:0] m_arsize;
  logic [AXI_BURST_W-1:0] m_arburst;
  logic m_arlock;
  logic [AXI_CACHE_W-1:0] m_arcache;
  logic [AXI_PROT_W-1:0] m_arprot;
  logic [AXI_QOS_W-1:0] m_arqos;
  logic m_rready;
  logic tmr_corrected;

  cv_req_if device ();
  cv_egress_rsp_if rsp ();
  cv_drain_if idle ();
  cv_event_if #(.SLOTS(1)) events ();

  // RESETS AT THE START
  // The power-on reset comes once. A supervisor reset may come in any later cycle.
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_por_ni && !rst_ni);
    end else begin
      assume (rst_por_ni);
    end
  end

  // DEVICE SIDE
  // The hold buffer and the router send W beats after their AW, burst by burst in AW order, and
  // never a held write while lane bursts are owed or the reverse (Order on the egress port). The
  // upstream model of the checker gives the burst and beat, so the harness builds WLAST from it.
  // In any cycle at most one of the three copies may differ, in every bit. The egress only
  // carries the AW fields and the data, so the good copies are narrowed to the ID, the length, one
  // address bit and one data bit. One free bit is enough to show a misplaced write or beat.
  assign w_beat = '{
          check: '0,
          data: AXI_DATA_W'(w_data),
          strb: w_strb,
          last: u_release.up_last
      };

  always_comb begin
    aw_good = '0;
    aw_good.id = aw.id;
    aw_good.addr = aw.addr;
    aw_good.len = aw.len;
  end

  assign device.aw_valid = aw_valid;
  assign device.aw_held  = (u_release.up_count_q != '0) ? u_release.up_held_q : aw_held;
  assign device.w_valid  = w_valid && (u_release.up_count_q != '0);
  assign device.ar_valid = ar_valid;

  always_comb begin
    ar = '0;
    ar.id = ar_id;
  end

  for (genvar copy = 0; copy < LANES; copy++) begin : g_copy
    assign device.aw_copy[copy] = (bad_lane == LANE_W'(copy)) ? aw_bad : aw_good;
    assign device.w_copy[copy]  = (bad_lane == LANE_W'(copy)) ? w_bad : w_beat;
    assign device.ar_copy[copy] = ar;
  end

  // RESPONSE SIDE
  // Responses and the merge's ready signals are free, strays included.
  assign rsp.r_ready = merge_r_ready;
  assign rsp.r_next_ready = merge_r_next_ready;
  assign rsp.b_ready = merge_b_ready;

  cv_egress u_egress (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .rst_gate_ni    (rst_ni),
      .device         (device),
      .rsp            (rsp),
      .idle           (idle),
      .events         (events),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (awready),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_awaddr),
      .m_awlen_o      (m_awlen),
      .m_awsize_o     (m_awsize),
      .m_awburst_o    (m_awburst),
      .m_awlock_o     (m_awlock),
      .m_awcache_o    (m_awcache),
      .m_awprot_o     (m_awprot),
      .m_awqos_o      (m_awqos),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (wready),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast),
      .m_bvalid_i     (bvalid),
      .m_bready_o     (m_bready),
      .m_bid_i        (bid),
      .m_bresp_i      (bresp),
      .m_arvalid_o    (m_arvalid),
      .m_arready_i    (arready),
      .m_arid_o       (m_arid),
      .m_araddr_o     (m_araddr),
      .m_arlen_o      (m_arlen),
      .m_arsize_o     (m_arsize),
      .m_arburst_o    (m_arburst),
      .m_arlock_o     (m_arlock),
      .m_arcache_o    (m_arcache),
      .m_arprot_o     (m_arprot),
      .m_arqos_o      (m_arqos),
      .m_rvalid_i     (rvalid),
      .m_rready_o     (m_rready),
      .m_rid_i        (rid),
      .m_rdata_i      ('0),
      .m_rresp_i      (rresp),
      .m_rlast_i      (rlast),
      .tmr_corrected_o(tmr_corrected)
  );

  // WATCHED WRITE
  cv_egress_release_sva u_release (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .rst_ni         (rst_ni),
      .watch          (watch),
      .watch_beat     (watch_beat),
      .device_aw_valid(device.aw_valid),
      .device_aw_ready(device.aw_ready),
      .device_aw_copy (device.aw_copy),
      .device_aw_held (device.aw_held),
      .device_w_valid (device.w_valid),
      .device_w_ready (device.w_ready),
      .device_w_copy  (device.w_copy),
      .m_awvalid_o    (m_awvalid),
      .m_awready_i    (awready),
      .m_awid_o       (m_awid),
      .m_awaddr_o     (m_awaddr),
      .m_awlen_o      (m_awlen),
      .m_awsize_o     (m_awsize),
      .m_awburst_o    (m_awburst),
      .m_awlock_o     (m_awlock),
      .m_awcache_o    (m_awcache),
      .m_awprot_o     (m_awprot),
      .m_awqos_o      (m_awqos),
      .m_wvalid_o     (m_wvalid),
      .m_wready_i     (wready),
      .m_wdata_o      (m_wdata),
      .m_wstrb_o      (m_wstrb),
      .m_wlast_o      (m_wlast)
  );

  // REACH
  // Shows that the watched write's cases are reachable within the cover depth.
  watched_beat_compared :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.own_beat_out && u_release.beat_taken_q && u_release.aw_q.len != '0);

  cut_beat_compared :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.own_beat_out && u_release.beat_cut_q);

  held_beat_in_drain :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.own_beat_out && u_release.held_q && u_egress.drain);

  held_beat_waits_for_aw :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.watching_q && u_release.held_q && device.w_valid && u_egress.held_w_wait);

  watched_aw_behind_two :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.start && u_release.aw_open_q == 2'd2);

  bursts_owed_at_bound :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.port_count_q == 3'(MAX_OUTSTANDING + 2));

  watched_write_done :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      u_release.own_burst_done && u_release.aw_sent_q && u_release.beat_sent_q);

endmodule
