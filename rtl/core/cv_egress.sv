// Voted AXI4 manager port with triplicated release and output stages.
module cv_egress
  import cv_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_por_ni,
    input  logic                                     rst_ni,
    input  logic                                     rst_gate_ni,
           cv_req_if.sink                            device,
           cv_egress_rsp_if.egress                   rsp,
           cv_drain_if.egress                        idle,
           cv_event_if.source                        events,
    output logic                                     m_awvalid_o,
    input  logic                                     m_awready_i,
    output logic                   [EGRESS_ID_W-1:0] m_awid_o,
    output logic                   [ AXI_ADDR_W-1:0] m_awaddr_o,
    output logic                   [  AXI_LEN_W-1:0] m_awlen_o,
    output logic                   [ AXI_SIZE_W-1:0] m_awsize_o,
    output logic                   [AXI_BURST_W-1:0] m_awburst_o,
    output logic                                     m_awlock_o,
    output logic                   [AXI_CACHE_W-1:0] m_awcache_o,
    output logic                   [ AXI_PROT_W-1:0] m_awprot_o,
    output logic                   [  AXI_QOS_W-1:0] m_awqos_o,
    output logic                                     m_wvalid_o,
    input  logic                                     m_wready_i,
    output logic                   [ AXI_DATA_W-1:0] m_wdata_o,
    output logic                   [ AXI_STRB_W-1:0] m_wstrb_o,
    output logic                                     m_wlast_o,
    input  logic                                     m_bvalid_i,
    output logic                                     m_bready_o,
    input  logic                   [EGRESS_ID_W-1:0] m_bid_i,
    input  logic                   [ AXI_RESP_W-1:0] m_bresp_i,
    output logic                                     m_arvalid_o,
    input  logic                                     m_arready_i,
    output logic                   [EGRESS_ID_W-1:0] m_arid_o,
    output logic                   [ AXI_ADDR_W-1:0] m_araddr_o,
    output logic                   [  AXI_LEN_W-1:0] m_arlen_o,
    output logic                   [ AXI_SIZE_W-1:0] m_arsize_o,
    output logic                   [AXI_BURST_W-1:0] m_arburst_o,
    output logic                                     m_arlock_o,
    output logic                   [AXI_CACHE_W-1:0] m_arcache_o,
    output logic                   [ AXI_PROT_W-1:0] m_arprot_o,
    output logic                   [  AXI_QOS_W-1:0] m_arqos_o,
    input  logic                                     m_rvalid_i,
    output logic                                     m_rready_o,
    input  logic                   [EGRESS_ID_W-1:0] m_rid_i,
    input  logic                   [ AXI_DATA_W-1:0] m_rdata_i,
    input  logic                   [ AXI_RESP_W-1:0] m_rresp_i,
    input  logic                                     m_rlast_i,
    output logic                                     tmr_corrected_o
);

  localparam int unsigned OWED_W = $clog2(MAX_OUTSTANDING * (1 << AXI_LEN_W) + 1);

  // AW with the hold-buffer mark that becomes egress ID bit 4
  typedef struct packed {
    logic    held;
    axi_ax_t ax;
  } port_aw_t;

  // W beat as presented on the port; the lane check bits end at the router
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } port_w_t;

  logic drain;
  logic drain_d;
  logic drain_corrected;
  logic owed_any;
  logic port_busy;

  logic aw_allow;
  logic aw_in_valid;
  logic aw_in_ready;
  logic aw_release_valid;
  logic aw_corrected;
  port_aw_t [LANES-1:0] aw_in_copy;
  port_aw_t aw_port;
  logic [AXI_LEN_W-1:0] aw_len_voted;

  logic w_allow;
  logic w_from_device;
  logic w_in_valid;
  logic w_in_ready;
  logic w_release_valid;
  logic w_corrected;
  port_w_t [LANES-1:0] w_device_copy;
  port_w_t [LANES-1:0] w_in_copy;
  port_w_t w_null;
  port_w_t w_port;
  logic [LANES-1:0] unused_w_check;

  logic ar_allow;
  logic ar_in_valid;
  logic ar_in_ready;
  logic ar_release_valid;
  logic ar_corrected;
  axi_ax_t ar_port;

  logic burst_pending;
  logic burst_full;
  logic burst_last;
  logic burst_head_held;
  logic burst_head_aw_staged;
  logic held_w_wait;
  logic burst_corrected;
  logic [OWED_W-1:0] owed_w;

  logic [AXI_IDS-1:0] open_reads;  // IDs with a response still open
  logic [AXI_IDS-1:0] open_writes;
  logic [AXI_IDS-1:0] open_held;
  logic held_b_waiting;
  logic rsp_corrected;

  // DRAIN AFTER SUPERVISOR RESET
  // The port logic below is reset only by rst_por_ni. A supervisor reset leaves it running and
  // starts a drain that blocks new releases until every owed beat and response is settled.
  assign owed_any = aw_release_valid || m_awvalid_o || w_release_valid || m_wvalid_o
      || ar_release_valid || m_arvalid_o || burst_pending || (owed_w != '0)
      || (open_reads != '0) || (open_writes != '0);
  assign port_busy = owed_any || (open_held != '0) || held_b_waiting;
  assign drain_d = port_busy && (drain || !rst_ni);
  assign idle.egress_idle = !port_busy;

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_drain (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (drain_d),
      .q_o        (drain),
      .corrected_o(drain_corrected)
  );

  // WRITE ADDRESS
  assign aw_allow = rst_gate_ni && !drain && !burst_full;
  assign aw_in_valid = device.aw_valid && aw_allow;
  assign device.aw_ready = aw_in_ready && aw_allow;

  for (genvar copy = 0; copy < LANES; copy++) begin : g_aw_copy
    assign aw_in_copy[copy].held = device.aw_held;
    assign aw_in_copy[copy].ax   = device.aw_copy[copy];
  end

  cv_egress_stage #(
      .WIDTH($bits(port_aw_t))
  ) u_aw_stage (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .in_valid_i     (aw_in_valid),
      .in_ready_o     (aw_in_ready),
      .in_copy_i      (aw_in_copy),
      .release_valid_o(aw_release_valid),
      .port_valid_o   (m_awvalid_o),
      .port_ready_i   (m_awready_i),
      .port_payload_o (aw_port),
      .corrected_o    (aw_corrected)
  );

  assign m_awid_o    = {aw_port.held, aw_port.ax.id};
  assign m_awaddr_o  = aw_port.ax.addr;
  assign m_awlen_o   = aw_port.ax.len;
  assign m_awsize_o  = aw_port.ax.size;
  assign m_awburst_o = aw_port.ax.burst;
  assign m_awlock_o  = aw_port.ax.lock;
  assign m_awcache_o = aw_port.ax.cache;
  assign m_awprot_o  = aw_port.ax.prot;
  assign m_awqos_o   = aw_port.ax.qos;

  // OWED W BURSTS
  cv_vote3 #(
      .WIDTH(AXI_LEN_W)
  ) u_aw_len_vote (
      .a_i(device.aw_copy[0].len),
      .b_i(device.aw_copy[1].len),
      .c_i(device.aw_copy[2].len),
      .y_o(aw_len_voted)
  );

  cv_egress_burst u_burst (
      .clk             (clk),
      .rst_por_ni      (rst_por_ni),
      .push_i          (aw_in_valid && aw_in_ready),
      .push_len_i      (aw_len_voted),
      .push_held_i     (device.aw_held),
      .beat_i          (w_in_valid && w_in_ready),
      .accept_i        (m_wvalid_o && m_wready_i),
      .aw_release_i    (aw_release_valid),
      .pending_o       (burst_pending),
      .full_o          (burst_full),
      .last_o          (burst_last),
      .head_held_o     (burst_head_held),
      .head_aw_staged_o(burst_head_aw_staged),
      .owed_o          (owed_w),
      .corrected_o     (burst_corrected)
  );

  // WRITE DATA
  // In the drain the W stage is fed null-strobe beats for every lane burst still owed. A burst
  // from the hold buffer keeps its own beats, because committed held writes outlive the reset.
  assign w_allow = rst_gate_ni && !drain;
  assign w_from_device = w_allow || burst_head_held;
  assign device.w_ready = w_in_ready && w_from_device && !held_w_wait;

  // A held W beat enters only once its AW has reached the output stage, so the port never shows
  // held data ahead of its address while the AW channel stalls. Direct beats keep their latency.
  assign held_w_wait = burst_head_held && burst_head_aw_staged;

  assign w_null.data = '0;
  assign w_null.strb = '0;
  assign w_null.last = burst_last;

  for (genvar copy = 0; copy < LANES; copy++) begin : g_w_copy
    assign w_device_copy[copy].data = device.w_copy[copy].data;
    assign w_device_copy[copy].strb = device.w_copy[copy].strb;
    assign w_device_copy[copy].last = device.w_copy[copy].last;
    assign w_in_copy[copy] = w_from_device ? w_device_copy[copy] : w_null;
    assign unused_w_check[copy] = ^device.w_copy[copy].check;
  end

  assign w_in_valid = w_from_device ? (device.w_valid && !held_w_wait) : (drain && burst_pending);

  cv_egress_stage #(
      .WIDTH($bits(port_w_t))
  ) u_w_stage (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .in_valid_i     (w_in_valid),
      .in_ready_o     (w_in_ready),
      .in_copy_i      (w_in_copy),
      .release_valid_o(w_release_valid),
      .port_valid_o   (m_wvalid_o),
      .port_ready_i   (m_wready_i),
      .port_payload_o (w_port),
      .corrected_o    (w_corrected)
  );

  assign m_wdata_o = w_port.data;
  assign m_wstrb_o = w_port.strb;
  assign m_wlast_o = w_port.last;

  // READ ADDRESS
  assign ar_allow = rst_gate_ni && !drain;
  assign ar_in_valid = device.ar_valid && ar_allow;
  assign device.ar_ready = ar_in_ready && ar_allow;

  cv_egress_stage #(
      .WIDTH($bits(axi_ax_t))
  ) u_ar_stage (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .in_valid_i     (ar_in_valid),
      .in_ready_o     (ar_in_ready),
      .in_copy_i      (device.ar_copy),
      .release_valid_o(ar_release_valid),
      .port_valid_o   (m_arvalid_o),
      .port_ready_i   (m_arready_i),
      .port_payload_o (ar_port),
      .corrected_o    (ar_corrected)
  );

  assign m_arid_o    = {1'b0, ar_port.id};
  assign m_araddr_o  = ar_port.addr;
  assign m_arlen_o   = ar_port.len;
  assign m_arsize_o  = ar_port.size;
  assign m_arburst_o = ar_port.burst;
  assign m_arlock_o  = ar_port.lock;
  assign m_arcache_o = ar_port.cache;
  assign m_arprot_o  = ar_port.prot;
  assign m_arqos_o   = ar_port.qos;

  // RESPONSES
  cv_egress_rsp u_rsp (
      .clk          (clk),
      .rst_por_ni   (rst_por_ni),
      .rst_ni       (rst_ni),
      .rst_gate_ni  (rst_gate_ni),
      .drain_i      (drain),
      .ar_accept_i  (m_arvalid_o && m_arready_i),
      .ar_id_i      (ar_port.id),
      .aw_accept_i  (m_awvalid_o && m_awready_i),
      .aw_id_i      (aw_port.ax.id),
      .aw_held_i    (aw_port.held),
      .rsp          (rsp),
      .events       (events),
      .m_rvalid_i   (m_rvalid_i),
      .m_rready_o   (m_rready_o),
      .m_rid_i      (m_rid_i),
      .m_rdata_i    (m_rdata_i),
      .m_rresp_i    (m_rresp_i),
      .m_rlast_i    (m_rlast_i),
      .m_bvalid_i   (m_bvalid_i),
      .m_bready_o   (m_bready_o),
      .m_bid_i      (m_bid_i),
      .m_bresp_i    (m_bresp_i),
      .open_reads_o (open_reads),
      .open_writes_o(open_writes),
      .open_held_o  (open_held),
      .held_b_o     (held_b_waiting),
      .corrected_o  (rsp_corrected)
  );

  assign tmr_corrected_o = drain_corrected || aw_corrected || w_corrected || ar_corrected
      || burst_corrected || rsp_corrected;

endmodule
