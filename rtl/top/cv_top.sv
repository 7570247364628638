// Top level of Covellite-TMR with flat lane, egress, APB and supervisor ports.
module cv_top
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input logic clk,
    input logic rst_ni,
    input logic [LANES-1:0] lane_awvalid_i,
    output logic [LANES-1:0] lane_awready_o,
    input logic [LANES-1:0][AXI_ID_W-1:0] lane_awid_i,
    input logic [LANES-1:0][AXI_ADDR_W-1:0] lane_awaddr_i,
    input logic [LANES-1:0][AXI_LEN_W-1:0] lane_awlen_i,
    input logic [LANES-1:0][AXI_SIZE_W-1:0] lane_awsize_i,
    input logic [LANES-1:0][AXI_BURST_W-1:0] lane_awburst_i,
    input logic [LANES-1:0] lane_awlock_i,
    input logic [LANES-1:0][AXI_CACHE_W-1:0] lane_awcache_i,
    input logic [LANES-1:0][AXI_PROT_W-1:0] lane_awprot_i,
    input logic [LANES-1:0][AXI_QOS_W-1:0] lane_awqos_i,
    input logic [LANES-1:0] lane_wvalid_i,
    output logic [LANES-1:0] lane_wready_o,
    input logic [LANES-1:0][AXI_DATA_W-1:0] lane_wdata_i,
    input logic [LANES-1:0][AXI_STRB_W-1:0] lane_wstrb_i,
    input logic [LANES-1:0] lane_wlast_i,
    output logic [LANES-1:0] lane_bvalid_o,
    input logic [LANES-1:0] lane_bready_i,
    output logic [LANES-1:0][AXI_ID_W-1:0] lane_bid_o,
    output logic [LANES-1:0][AXI_RESP_W-1:0] lane_bresp_o,
    input logic [LANES-1:0] lane_arvalid_i,
    output logic [LANES-1:0] lane_arready_o,
    input logic [LANES-1:0][AXI_ID_W-1:0] lane_arid_i,
    input logic [LANES-1:0][AXI_ADDR_W-1:0] lane_araddr_i,
    input logic [LANES-1:0][AXI_LEN_W-1:0] lane_arlen_i,
    input logic [LANES-1:0][AXI_SIZE_W-1:0] lane_arsize_i,
    input logic [LANES-1:0][AXI_BURST_W-1:0] lane_arburst_i,
    input logic [LANES-1:0] lane_arlock_i,
    input logic [LANES-1:0][AXI_CACHE_W-1:0] lane_arcache_i,
    input logic [LANES-1:0][AXI_PROT_W-1:0] lane_arprot_i,
    input logic [LANES-1:0][AXI_QOS_W-1:0] lane_arqos_i,
    output logic [LANES-1:0] lane_rvalid_o,
    input logic [LANES-1:0] lane_rready_i,
    output logic [LANES-1:0][AXI_ID_W-1:0] lane_rid_o,
    output logic [LANES-1:0][AXI_DATA_W-1:0] lane_rdata_o,
    output logic [LANES-1:0][AXI_RESP_W-1:0] lane_rresp_o,
    output logic [LANES-1:0] lane_rlast_o,
    input logic [LANES-1:0][HEARTBEAT_W-1:0] lane_heartbeat_i,
    output logic [LANES-1:0] lane_state_req_valid_o,
    output logic [LANES-1:0][1:0] lane_state_req_op_o,
    output logic [LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o,
    output logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_req_wdata_o,
    input logic [LANES-1:0] lane_state_rsp_valid_i,
    input logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_rsp_rdata_i,
    input logic [LANES-1:0] lane_halted_i,
    output logic [LANES-1:0][IRQ_W-1:0] lane_irq_o,
    output logic [LANES-1:0] lane_halt_o,
    output logic [LANES-1:0] lane_reset_o,
    output logic m_awvalid_o,
    input logic m_awready_i,
    output logic [EGRESS_ID_W-1:0] m_awid_o,
    output logic [AXI_ADDR_W-1:0] m_awaddr_o,
    output logic [AXI_LEN_W-1:0] m_awlen_o,
    output logic [AXI_SIZE_W-1:0] m_awsize_o,
    output logic [AXI_BURST_W-1:0] m_awburst_o,
    output logic m_awlock_o,
    output logic [AXI_CACHE_W-1:0] m_awcache_o,
    output logic [AXI_PROT_W-1:0] m_awprot_o,
    output logic [AXI_QOS_W-1:0] m_awqos_o,
    output logic m_wvalid_o,
    input logic m_wready_i,
    output logic [AXI_DATA_W-1:0] m_wdata_o,
    output logic [AXI_STRB_W-1:0] m_wstrb_o,
    output logic m_wlast_o,
    input logic m_bvalid_i,
    output logic m_bready_o,
    input logic [EGRESS_ID_W-1:0] m_bid_i,
    input logic [AXI_RESP_W-1:0] m_bresp_i,
    output logic m_arvalid_o,
    input logic m_arready_i,
    output logic [EGRESS_ID_W-1:0] m_arid_o,
    output logic [AXI_ADDR_W-1:0] m_araddr_o,
    output logic [AXI_LEN_W-1:0] m_arlen_o,
    output logic [AXI_SIZE_W-1:0] m_arsize_o,
    output logic [AXI_BURST_W-1:0] m_arburst_o,
    output logic m_arlock_o,
    output logic [AXI_CACHE_W-1:0] m_arcache_o,
    output logic [AXI_PROT_W-1:0] m_arprot_o,
    output logic [AXI_QOS_W-1:0] m_arqos_o,
    input logic m_rvalid_i,
    output logic m_rready_o,
    input logic [EGRESS_ID_W-1:0] m_rid_i,
    input logic [AXI_DATA_W-1:0] m_rdata_i,
    input logic [AXI_RESP_W-1:0] m_rresp_i,
    input logic m_rlast_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic pslverr_o,
    input logic [SYS_IRQ_W-1:0] sys_irq_i,
    output logic irq_error_o,
    input logic sup_reset_req_i,
    output logic [1:0] sup_fault_o
);

  // RESETS
  typedef enum int unsigned {
    FIX_VOTER,
    FIX_ROUTER,
    FIX_EGRESS,
    FIX_MERGE,
    FIX_REPLICATOR,
    FIX_SEQUENCER,
    FIX_SRAM,
    FIX_UNDO,
    FIX_HOLD,
    FIX_RESET,
    FIX_WATCHDOG,
    FIX_EVENT_LOG,
    FIX_WORD_ARB,
    FIX_UNITS
  } fix_source_e;

  logic [FIX_UNITS-1:0] tmr_corrected;

  logic rst_por_n;
  logic rst_sys_n;
  logic rst_gate_n;
  logic supervisor_reset;

  cv_reset_ctrl u_reset_ctrl (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .sup_reset_req_i   (sup_reset_req_i),
      .rst_por_no        (rst_por_n),
      .rst_sys_no        (rst_sys_n),
      .rst_gate_no       (rst_gate_n),
      .supervisor_reset_o(supervisor_reset),
      .tmr_corrected_o   (tmr_corrected[FIX_RESET])
  );

  // UNIT INTERFACES
  cv_lanetime_if lanetime ();
  cv_cfg_if cfg ();
  cv_status_if status ();
  cv_lane_req_if lane_req[LANES] ();
  cv_lane_mon_if lane_mon[LANES] ();
  cv_req_if voted ();
  cv_route_if route ();
  cv_req_if device_voted ();
  cv_req_if device ();
  cv_sram_if sram ();
  cv_order_if order ();
  cv_finish_if finish ();
  cv_egress_rsp_if egress_rsp ();
  cv_egress_rsp_if held_rsp ();
  cv_resp_if resp ();
  cv_seq_ctl_if seq_ctl ();
  cv_undo_ctl_if undo_ctl ();
  cv_hold_ctl_if hold_ctl ();
  cv_drain_if drain ();
  cv_recover_if recover ();
  cv_sram_word_if ckpt_word ();
  cv_sram_word_if sequencer_word ();
  cv_sram_word_if ring_word ();
  cv_sram_rec_if event_rec ();
  cv_inject_if inject ();
  cv_ring_read_if ring_read ();
  cv_undo_handoff_if undo_handoff ();
  cv_sram_row_if undo_replay ();
  cv_event_if #(.SLOTS(VOTER_EVENT_SLOTS)) voter_events ();
  cv_event_if #(.SLOTS(SRAM_EVENT_SLOTS)) sram_events ();
  cv_event_if #(.SLOTS(EGRESS_EVENT_SLOTS)) egress_events ();
  cv_event_if #(.SLOTS(MERGE_EVENT_SLOTS)) merge_events ();
  cv_event_if #(.SLOTS(REPLICATOR_EVENT_SLOTS)) replicator_events ();
  cv_event_if #(.SLOTS(SEQUENCER_EVENT_SLOTS)) sequencer_events ();
  cv_event_if #(.SLOTS(UNDO_EVENT_SLOTS)) undo_events ();
  cv_event_if #(.SLOTS(HOLD_EVENT_SLOTS)) hold_events ();
  cv_event_if #(.SLOTS(WATCHDOG_EVENT_SLOTS)) watchdog_events ();
  cv_event_if #(.SLOTS(REGFILE_EVENT_SLOTS)) regfile_events ();
  cv_event_if #(.SLOTS(EVENT_SLOTS)) ranked_events ();

  logic hold;

  assign status.supervisor_reset = supervisor_reset;
  assign status.hold = hold;

  // LANE INGRESS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_ingress
    cv_lane_ingress #(
        .LANE(lane)
    ) u_ingress (
        .clk              (clk),
        .rst_ni           (rst_sys_n),
        .rst_gate_ni      (rst_gate_n),
        .lanetime         (lanetime),
        .req              (lane_req[lane]),
        .mon              (lane_mon[lane]),
        .inject           (inject),
        .beat_fired_o     (inject.beat_fired[lane]),
        .awvalid_i        (lane_awvalid_i[lane]),
        .awready_o        (lane_awready_o[lane]),
        .awid_i           (lane_awid_i[lane]),
        .awaddr_i         (lane_awaddr_i[lane]),
        .awlen_i          (lane_awlen_i[lane]),
        .awsize_i         (lane_awsize_i[lane]),
        .awburst_i        (lane_awburst_i[lane]),
        .awlock_i         (lane_awlock_i[lane]),
        .awcache_i        (lane_awcache_i[lane]),
        .awprot_i         (lane_awprot_i[lane]),
        .awqos_i          (lane_awqos_i[lane]),
        .wvalid_i         (lane_wvalid_i[lane]),
        .wready_o         (lane_wready_o[lane]),
        .wdata_i          (lane_wdata_i[lane]),
        .wstrb_i          (lane_wstrb_i[lane]),
        .wlast_i          (lane_wlast_i[lane]),
        .arvalid_i        (lane_arvalid_i[lane]),
        .arready_o        (lane_arready_o[lane]),
        .arid_i           (lane_arid_i[lane]),
        .araddr_i         (lane_araddr_i[lane]),
        .arlen_i          (lane_arlen_i[lane]),
        .arsize_i         (lane_arsize_i[lane]),
        .arburst_i        (lane_arburst_i[lane]),
        .arlock_i         (lane_arlock_i[lane]),
        .arcache_i        (lane_arcache_i[lane]),
        .arprot_i         (lane_arprot_i[lane]),
        .arqos_i          (lane_arqos_i[lane]),
        .rready_i         (lane_rready_i[lane]),
        .bready_i         (lane_bready_i[lane]),
        .heartbeat_i      (lane_heartbeat_i[lane]),
        .halted_i         (lane_halted_i[lane]),
        .state_rsp_valid_i(lane_state_rsp_valid_i[lane]),
        .state_rsp_rdata_i(lane_state_rsp_rdata_i[lane])
    );
  end

  // VOTER
  cv_voter u_voter (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .lanetime       (lanetime),
      .lane_req       (lane_req),
      .voted          (voted),
      .route          (route),
      .finish         (finish),
      .events         (voter_events),
      .hold_o         (hold),
      .tmr_corrected_o(tmr_corrected[FIX_VOTER])
  );

  // ROUTER
  cv_router #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_router (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .cfg            (cfg),
      .voted          (voted),
      .device         (device_voted),
      .sram           (sram),
      .order          (order),
      .route          (route),
      .tmr_corrected_o(tmr_corrected[FIX_ROUTER])
  );

  // DMR HOLD BUFFER
  cv_hold_buffer u_hold_buffer (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_sys_n),
      .rst_gate_ni    (rst_gate_n),
      .lanetime       (lanetime),
      .ctl            (hold_ctl),
      .voted          (device_voted),
      .device         (device),
      .egress_rsp     (egress_rsp),
      .merge_rsp      (held_rsp),
      .status         (status),
      .events         (hold_events),
      .tmr_corrected_o(tmr_corrected[FIX_HOLD])
  );

  // EGRESS PORT
  cv_egress u_egress (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_sys_n),
      .rst_gate_ni    (rst_gate_n),
      .device         (device),
      .rsp            (egress_rsp),
      .idle           (drain),
      .events         (egress_events),
      .m_awvalid_o    (m_awvalid_o),
      .m_awready_i    (m_awready_i),
      .m_awid_o       (m_awid_o),
      .m_awaddr_o     (m_awaddr_o),
      .m_awlen_o      (m_awlen_o),
      .m_awsize_o     (m_awsize_o),
      .m_awburst_o    (m_awburst_o),
      .m_awlock_o     (m_awlock_o),
      .m_awcache_o    (m_awcache_o),
      .m_awprot_o     (m_awprot_o),
      .m_awqos_o      (m_awqos_o),
      .m_wvalid_o     (m_wvalid_o),
      .m_wready_i     (m_wready_i),
      .m_wdata_o      (m_wdata_o),
      .m_wstrb_o      (m_wstrb_o),
      .m_wlast_o      (m_wlast_o),
      .m_bvalid_i     (m_bvalid_i),
      .m_bready_o     (m_bready_o),
      .m_bid_i        (m_bid_i),
      .m_bresp_i      (m_bresp_i),
      .m_arvalid_o    (m_arvalid_o),
      .m_arready_i    (m_arready_i),
      .m_arid_o       (m_arid_o),
      .m_araddr_o     (m_araddr_o),
      .m_arlen_o      (m_arlen_o),
      .m_arsize_o     (m_arsize_o),
      .m_arburst_o    (m_arburst_o),
      .m_arlock_o     (m_arlock_o),
      .m_arcache_o    (m_arcache_o),
      .m_arprot_o     (m_arprot_o),
      .m_arqos_o      (m_arqos_o),
      .m_rvalid_i     (m_rvalid_i),
      .m_rready_o     (m_rready_o),
      .m_rid_i        (m_rid_i),
      .m_rdata_i      (m_rdata_i),
      .m_rresp_i      (m_rresp_i),
      .m_rlast_i      (m_rlast_i),
      .tmr_corrected_o(tmr_corrected[FIX_EGRESS])
  );

  // RESPONSE MERGE
  cv_resp_merge u_resp_merge (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .order          (order),
      .finish         (finish),
      .sram           (sram),
      .egress         (held_rsp),
      .resp           (resp),
      .idle           (drain),
      .events         (merge_events),
      .tmr_corrected_o(tmr_corrected[FIX_MERGE])
  );

  // REPLICATOR
  cv_replicator u_replicator (
      .clk                   (clk),
      .rst_ni                (rst_sys_n),
      .rst_gate_ni           (rst_gate_n),
      .lanetime              (lanetime),
      .resp                  (resp),
      .seq_ctl               (seq_ctl),
      .lane_mon              (lane_mon),
      .events                (replicator_events),
      .sys_irq_i             (sys_irq_i),
      .irq_error_i           (irq_error_o),
      .lane_rvalid_o         (lane_rvalid_o),
      .lane_rid_o            (lane_rid_o),
      .lane_rdata_o          (lane_rdata_o),
      .lane_rresp_o          (lane_rresp_o),
      .lane_rlast_o          (lane_rlast_o),
      .lane_bvalid_o         (lane_bvalid_o),
      .lane_bid_o            (lane_bid_o),
      .lane_bresp_o          (lane_bresp_o),
      .lane_irq_o            (lane_irq_o),
      .lane_halt_o           (lane_halt_o),
      .lane_reset_o          (lane_reset_o),
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_req_index_o(lane_state_req_index_o),
      .lane_state_req_wdata_o(lane_state_req_wdata_o),
      .tmr_corrected_o       (tmr_corrected[FIX_REPLICATOR])
  );

  // SEQUENCER
  cv_sequencer #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_sequencer (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .cfg            (cfg),
      .lanetime       (lanetime),
      .seq_ctl        (seq_ctl),
      .lane_mon       (lane_mon),
      .ckpt_word      (sequencer_word),
      .status         (status),
      .undo           (undo_ctl),
      .hold           (hold_ctl),
      .drain          (drain),
      .recover        (recover),
      .events         (sequencer_events),
      .sram_ready_i   (status.sram_ready),
      .sup_fault_o    (sup_fault_o),
      .tmr_corrected_o(tmr_corrected[FIX_SEQUENCER])
  );

  // SHARED SRAM
  cv_sram_ctrl #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_sram_ctrl (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_sys_n),
      .cfg            (cfg),
      .lane           (sram),
      .word           (ckpt_word),
      .rec            (event_rec),
      .replay         (undo_replay),
      .handoff        (undo_handoff),
      .events         (sram_events),
      .status         (status),
      .idle           (drain),
      .inject         (inject),
      .tmr_corrected_o(tmr_corrected[FIX_SRAM])
  );

  // UNDO LOG
  cv_undo_log u_undo_log (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .cfg            (cfg),
      .ctl            (undo_ctl),
      .hold           (hold_ctl),
      .handoff        (undo_handoff),
      .replay         (undo_replay),
      .events         (undo_events),
      .inject         (inject),
      .tmr_corrected_o(tmr_corrected[FIX_UNDO])
  );

  // SEFI WATCHDOG
  cv_watchdog u_watchdog (
      .clk              (clk),
      .rst_ni           (rst_sys_n),
      .cfg              (cfg),
      .lanetime         (lanetime),
      .lane_mon         (lane_mon),
      .voter_events     (voter_events),
      .replicator_events(replicator_events),
      .recover          (recover),
      .status           (status),
      .events           (watchdog_events),
      .tmr_corrected_o  (tmr_corrected[FIX_WATCHDOG])
  );

  // SRAM WORD PORT SHARING
  cv_word_arb u_word_arb (
      .clk            (clk),
      .rst_ni         (rst_sys_n),
      .sequencer      (sequencer_word),
      .event_log      (ring_word),
      .sram           (ckpt_word),
      .tmr_corrected_o(tmr_corrected[FIX_WORD_ARB])
  );

  // EVENT LOG
  cv_event_slots u_event_slots (
      .voter_events     (voter_events),
      .sram_events      (sram_events),
      .egress_events    (egress_events),
      .merge_events     (merge_events),
      .replicator_events(replicator_events),
      .sequencer_events (sequencer_events),
      .undo_events      (undo_events),
      .hold_events      (hold_events),
      .watchdog_events  (watchdog_events),
      .regfile_events   (regfile_events),
      .ranked_events    (ranked_events)
  );

  cv_event_log #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_event_log (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_sys_n),
      .rst_gate_ni    (rst_gate_n),
      .ranked_events  (ranked_events),
      .rec            (event_rec),
      .word           (ring_word),
      .ring_read      (ring_read),
      .status         (status),
      .tmr_corrected_o(tmr_corrected[FIX_EVENT_LOG])
  );

  // REGISTER FILE
  cv_regfile #(
      .FIX_UNITS (FIX_UNITS),
      .SRAM_BYTES(SRAM_BYTES)
  ) u_regfile (
      .clk            (clk),
      .rst_por_ni     (rst_por_n),
      .rst_ni         (rst_sys_n),
      .rst_gate_ni    (rst_gate_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .cfg            (cfg),
      .lanetime       (lanetime),
      .status         (status),
      .ranked_events  (ranked_events),
      .events         (regfile_events),
      .inject         (inject),
      .ring_read      (ring_read),
      .tmr_corrected_i(tmr_corrected),
      .irq_error_o    (irq_error_o)
  );

endmodule
