module cv_tb_top
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL,
    parameter int unsigned L1_BYTES = 4096
);

  localparam int unsigned SCRIPT_DEPTH = 1024;

  localparam logic [AXI_ADDR_W-1:0] SRAM_BASE = 48'h0000_8000_0000;
  localparam logic [AXI_ADDR_W-1:0] MEM_BASE = 48'h0000_4000_0000;
  localparam logic [AXI_ADDR_W-1:0] DEV_BASE = 48'h0000_1000_0000;
  localparam int unsigned SRAM_WINDOW = (SRAM_BYTES >= 256 * 1024) ? 64 * 1024 : SRAM_BYTES / 4;

  localparam logic [3:0] PROFILE_MIXED = 4'd0;
  localparam logic [3:0] PROFILE_DEVICE = 4'd1;
  localparam logic [3:0] PROFILE_SRAM = 4'd2;
  localparam logic [3:0] PROFILE_ALU = 4'd3;
  localparam logic [3:0] PROFILE_SCRIPT = 4'd4;

  localparam int unsigned UPSET_FLIP = 1;
  localparam int unsigned UPSET_DROP = 2;
  localparam int unsigned UPSET_READY = 3;
  localparam int unsigned UPSET_STUCK = 4;

  // CLOCK AND CYCLE COUNT
  logic clk;
  int unsigned cycle;
  int unsigned cycle_limit;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic rst_ni;
  logic [LANES-1:0] lane_awvalid_i;
  logic [LANES-1:0] lane_awready_o;
  logic [LANES-1:0][AXI_ID_W-1:0] lane_awid_i;
  logic [LANES-1:0][AXI_ADDR_W-1:0] lane_awaddr_i;
  logic [LANES-1:0][AXI_LEN_W-1:0] lane_awlen_i;
  logic [LANES-1:0][AXI_SIZE_W-1:0] lane_awsize_i;
  logic [LANES-1:0][AXI_BURST_W-1:0] lane_awburst_i;
  logic [LANES-1:0] lane_awlock_i;
  logic [LANES-1:0][AXI_CACHE_W-1:0] lane_awcache_i;
  logic [LANES-1:0][AXI_PROT_W-1:0] lane_awprot_i;
  logic [LANES-1:0][AXI_QOS_W-1:0] lane_awqos_i;
  logic [LANES-1:0] lane_wvalid_i;
  logic [LANES-1:0] lane_wready_o;
  logic [LANES-1:0][AXI_DATA_W-1:0] lane_wdata_i;
  logic [LANES-1:0][AXI_STRB_W-1:0] lane_wstrb_i;
  logic [LANES-1:0] lane_wlast_i;
  logic [LANES-1:0] lane_bvalid_o;
  logic [LANES-1:0] lane_bready_i;
  logic [LANES-1:0][AXI_ID_W-1:0] lane_bid_o;
  logic [LANES-1:0][AXI_RESP_W-1:0] lane_bresp_o;
  logic [LANES-1:0] lane_arvalid_i;
  logic [LANES-1:0] lane_arready_o;
  logic [LANES-1:0][AXI_ID_W-1:0] lane_arid_i;
  logic [LANES-1:0][AXI_ADDR_W-1:0] lane_araddr_i;
  logic [LANES-1:0][AXI_LEN_W-1:0] lane_arlen_i;
  logic [LANES-1:0][AXI_SIZE_W-1:0] lane_arsize_i;
  logic [LANES-1:0][AXI_BURST_W-1:0] lane_arburst_i;
  logic [LANES-1:0] lane_arlock_i;
  logic [LANES-1:0][AXI_CACHE_W-1:0] lane_arcache_i;
  logic [LANES-1:0][AXI_PROT_W-1:0] lane_arprot_i;
  logic [LANES-1:0][AXI_QOS_W-1:0] lane_arqos_i;
  logic [LANES-1:0] lane_rvalid_o;
  logic [LANES-1:0] lane_rready_i;
  logic [LANES-1:0][AXI_ID_W-1:0] lane_rid_o;
  logic [LANES-1:0][AXI_DATA_W-1:0] lane_rdata_o;
  logic [LANES-1:0][AXI_RESP_W-1:0] lane_rresp_o;
  logic [LANES-1:0] lane_rlast_o;
  logic [LANES-1:0][HEARTBEAT_W-1:0] lane_heartbeat_i;
  logic [LANES-1:0] lane_state_req_valid_o;
  logic [LANES-1:0][1:0] lane_state_req_op_o;
  logic [LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o;
  logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_req_wdata_o;
  logic [LANES-1:0] lane_state_rsp_valid_i;
  logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_rsp_rdata_i;
  logic [LANES-1:0] lane_halted_i;
  logic [LANES-1:0][IRQ_W-1:0] lane_irq_o;
  logic [LANES-1:0] lane_halt_o;
  logic [LANES-1:0] lane_reset_o;
  logic m_awvalid_o;
  logic m_awready_i;
  logic [EGRESS_ID_W-1:0] m_awid_o;
  logic [AXI_ADDR_W-1:0] m_awaddr_o;
  logic [AXI_LEN_W-1:0] m_awlen_o;
  logic [AXI_SIZE_W-1:0] m_awsize_o;
  logic [AXI_BURST_W-1:0] m_awburst_o;
  logic m_awlock_o;
  logic [AXI_CACHE_W-1:0] m_awcache_o;
  logic [AXI_PROT_W-1:0] m_awprot_o;
  logic [AXI_QOS_W-1:0] m_awqos_o;
  logic m_wvalid_o;
  logic m_wready_i;
  logic [AXI_DATA_W-1:0] m_wdata_o;
  logic [AXI_STRB_W-1:0] m_wstrb_o;
  logic m_wlast_o;
  logic m_bvalid_i;
  logic m_bready_o;
  logic [EGRESS_ID_W-1:0] m_bid_i;
  logic [AXI_RESP_W-1:0] m_bresp_i;
  logic m_arvalid_o;
  logic m_arready_i;
  logic [EGRESS_ID_W-1:0] m_arid_o;
  logic [AXI_ADDR_W-1:0] m_araddr_o;
  logic [AXI_LEN_W-1:0] m_arlen_o;
  logic [AXI_SIZE_W-1:0] m_arsize_o;
  logic [AXI_BURST_W-1:0] m_arburst_o;
  logic m_arlock_o;
  logic [AXI_CACHE_W-1:0] m_arcache_o;
  logic [AXI_PROT_W-1:0] m_arprot_o;
  logic [AXI_QOS_W-1:0] m_arqos_o;
  logic m_rvalid_i;
  logic m_rready_o;
  logic [EGRESS_ID_W-1:0] m_rid_i;
  logic [AXI_DATA_W-1:0] m_rdata_i;
  logic [AXI_RESP_W-1:0] m_rresp_i;
  logic m_rlast_i;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [APB_ADDR_W-1:0] paddr_i;
  logic [APB_DATA_W-1:0] pwdata_i;
  logic [APB_DATA_W/8-1:0] pstrb_i;
  logic [2:0] pprot_i;
  logic pready_o;
  logic [APB_DATA_W-1:0] prdata_o;
  logic pslverr_o;
  logic [SYS_IRQ_W-1:0] sys_irq_i;
  logic irq_error_o;
  logic sup_reset_req_i;
  logic [1:0] sup_fault_o;

  // TEST KNOBS
  string test_name;
  int unsigned seed;
  logic [63:0] lane_seed;
  logic [3:0] profile;
  logic w_before_aw;
  logic [7:0] gap_percent;
  logic [31:0] insn_limit;
  logic [15:0] fabric_latency;
  logic [15:0] fabric_jitter;
  logic [15:0] device_latency;
  logic [7:0] stall_percent;
  logic [7:0] slverr_percent;
  logic [5:0] lane_offset;
  logic [LANES-1:0] checked_lanes;  // lanes whose own checks count

  // DUT
  // The netlist of the gate-level bench is synthesized for one SRAM size and takes no parameter.
`ifdef CV_TB_GLS
  cv_top u_dut (
`else
  cv_top #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_dut (
`endif
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .lane_awvalid_i        (lane_awvalid_i),
      .lane_awready_o        (lane_awready_o),
      .lane_awid_i           (lane_awid_i),
      .lane_awaddr_i         (lane_awaddr_i),
      .lane_awlen_i          (lane_awlen_i),
      .lane_awsize_i         (lane_awsize_i),
      .lane_awburst_i        (lane_awburst_i),
      .lane_awlock_i         (lane_awlock_i),
      .lane_awcache_i        (lane_awcache_i),
      .lane_awprot_i         (lane_awprot_i),
      .lane_awqos_i          (lane_awqos_i),
      .lane_wvalid_i         (lane_wvalid_i),
      .lane_wready_o         (lane_wready_o),
      .lane_wdata_i          (lane_wdata_i),
      .lane_wstrb_i          (lane_wstrb_i),
      .lane_wlast_i          (lane_wlast_i),
      .lane_bvalid_o         (lane_bvalid_o),
      .lane_bready_i         (lane_bready_i),
      .lane_bid_o            (lane_bid_o),
      .lane_bresp_o          (lane_bresp_o),
      .lane_arvalid_i        (lane_arvalid_i),
      .lane_arready_o        (lane_arready_o),
      .lane_arid_i           (lane_arid_i),
      .lane_araddr_i         (lane_araddr_i),
      .lane_arlen_i          (lane_arlen_i),
      .lane_arsize_i         (lane_arsize_i),
      .lane_arburst_i        (lane_arburst_i),
      .lane_arlock_i         (lane_arlock_i),
      .lane_arcache_i        (lane_arcache_i),
      .lane_arprot_i         (lane_arprot_i),
      .lane_arqos_i          (lane_arqos_i),
      .lane_rvalid_o         (lane_rvalid_o),
      .lane_rready_i         (lane_rready_i),
      .lane_rid_o            (lane_rid_o),
      .lane_rdata_o          (lane_rdata_o),
      .lane_rresp_o          (lane_rresp_o),
      .lane_rlast_o          (lane_rlast_o),
      .lane_heartbeat_i      (lane_heartbeat_i),
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_req_index_o(lane_state_req_index_o),
      .lane_state_req_wdata_o(lane_state_req_wdata_o),
      .lane_state_rsp_valid_i(lane_state_rsp_valid_i),
      .lane_state_rsp_rdata_i(lane_state_rsp_rdata_i),
      .lane_halted_i         (lane_halted_i),
      .lane_irq_o            (lane_irq_o),
      .lane_halt_o           (lane_halt_o),
      .lane_reset_o          (lane_reset_o),
      .m_awvalid_o           (m_awvalid_o),
      .m_awready_i           (m_awready_i),
      .m_awid_o              (m_awid_o),
      .m_awaddr_o            (m_awaddr_o),
      .m_awlen_o             (m_awlen_o),
      .m_awsize_o            (m_awsize_o),
      .m_awburst_o           (m_awburst_o),
      .m_awlock_o            (m_awlock_o),
      .m_awcache_o           (m_awcache_o),
      .m_awprot_o            (m_awprot_o),
      .m_awqos_o             (m_awqos_o),
      .m_wvalid_o            (m_wvalid_o),
      .m_wready_i            (m_wready_i),
      .m_wdata_o             (m_wdata_o),
      .m_wstrb_o             (m_wstrb_o),
      .m_wlast_o             (m_wlast_o),
      .m_bvalid_i            (m_bvalid_i),
      .m_bready_o            (m_bready_o),
      .m_bid_i               (m_bid_i),
      .m_bresp_i             (m_bresp_i),
      .m_arvalid_o           (m_arvalid_o),
      .m_arready_i           (m_arready_i),
      .m_arid_o              (m_arid_o),
      .m_araddr_o            (m_araddr_o),
      .m_arlen_o             (m_arlen_o),
      .m_arsize_o            (m_arsize_o),
      .m_arburst_o           (m_arburst_o),
      .m_arlock_o            (m_arlock_o),
      .m_arcache_o           (m_arcache_o),
      .m_arprot_o            (m_arprot_o),
      .m_arqos_o             (m_arqos_o),
      .m_rvalid_i            (m_rvalid_i),
      .m_rready_o            (m_rready_o),
      .m_rid_i               (m_rid_i),
      .m_rdata_i             (m_rdata_i),
      .m_rresp_i             (m_rresp_i),
      .m_rlast_i             (m_rlast_i),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .pready_o              (pready_o),
      .prdata_o              (prdata_o),
      .pslverr_o             (pslverr_o),
      .sys_irq_i             (sys_irq_i),
      .irq_error_o           (irq_error_o),
      .sup_reset_req_i       (sup_reset_req_i),
      .sup_fault_o           (sup_fault_o)
  );

  // LANES
  logic [LANES-1:0] lane_done;
  logic landed_valid;
  logic [AXI_ADDR_W-1:0] landed_addr;
  logic [AXI_DATA_W-1:0] landed_data;

  // Serial bases after a reset of every lane. Rollbacks that reset the lanes together count
  // too, which is harmless because their load sets the serials.
  logic [31:0] reset_epoch;
  logic all_reset_last;

  initial begin
    reset_epoch = '0;
    all_reset_last = 1'b0;
  end

  always @(posedge clk) begin
    all_reset_last <= lane_reset_o == '1;
    if (lane_reset_o == '1 && !all_reset_last) reset_epoch <= reset_epoch + 1;
  end

  logic lanes_enabled;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic core_awvalid;
    logic [AXI_ID_W-1:0] core_awid;
    logic [AXI_ADDR_W-1:0] core_awaddr;
    logic [AXI_LEN_W-1:0] core_awlen;
    logic core_wvalid;
    logic [AXI_DATA_W-1:0] core_wdata;
    logic [AXI_STRB_W-1:0] core_wstrb;
    logic core_wlast;
    logic core_arvalid;
    logic [AXI_ID_W-1:0] core_arid;
    logic [AXI_ADDR_W-1:0] core_araddr;
    logic [AXI_LEN_W-1:0] core_arlen;
    logic core_awready;
    logic core_wready;
    logic core_arready;

    cv_lane_core #(
        .L1_BYTES   (L1_BYTES),
        .SCRIPT_DEPTH(SCRIPT_DEPTH),
        .SRAM_BASE  (SRAM_BASE),
        .SRAM_WINDOW(SRAM_WINDOW),
        .MEM_BASE   (MEM_BASE),
        .DEV_BASE   (DEV_BASE)
    ) u_core (
        .clk              (clk),
        .seed_i           (lane_seed),
        .profile_i        (profile),
        .w_before_aw_i    (w_before_aw),
        .gap_percent_i    (gap_percent),
        .insn_limit_i     (insn_limit),
        .awvalid_o        (core_awvalid),
        .awready_i        (core_awready),
        .awid_o           (core_awid),
        .awaddr_o         (core_awaddr),
        .awlen_o          (core_awlen),
        .awsize_o         (lane_awsize_i[lane]),
        .awburst_o        (lane_awburst_i[lane]),
        .awlock_o         (lane_awlock_i[lane]),
        .awcache_o        (lane_awcache_i[lane]),
        .awprot_o         (lane_awprot_i[lane]),
        .awqos_o          (lane_awqos_i[lane]),
        .wvalid_o         (core_wvalid),
        .wready_i         (core_wready),
        .wdata_o          (core_wdata),
        .wstrb_o          (core_wstrb),
        .wlast_o          (core_wlast),
        .bvalid_i         (lane_bvalid_o[lane]),
        .bready_o         (lane_bready_i[lane]),
        .bid_i            (lane_bid_o[lane]),
        .bresp_i          (lane_bresp_o[lane]),
        .arvalid_o        (core_arvalid),
        .arready_i        (core_arready),
        .arid_o           (core_arid),
        .araddr_o         (core_araddr),
        .arlen_o          (core_arlen),
        .arsize_o         (lane_arsize_i[lane]),
        .arburst_o        (lane_arburst_i[lane]),
        .arlock_o         (lane_arlock_i[lane]),
        .arcache_o        (lane_arcache_i[lane]),
        .arprot_o         (lane_arprot_i[lane]),
        .arqos_o          (lane_arqos_i[lane]),
        .rvalid_i         (lane_rvalid_o[lane]),
        .rready_o         (lane_rready_i[lane]),
        .rid_i            (lane_rid_o[lane]),
        .rdata_i          (lane_rdata_o[lane]),
        .rresp_i          (lane_rresp_o[lane]),
        .rlast_i          (lane_rlast_o[lane]),
        .heartbeat_o      (lane_heartbeat_i[lane]),
        .state_req_valid_i(lane_state_req_valid_o[lane]),
        .state_req_op_i   (lane_state_req_op_o[lane]),
        .state_req_index_i(lane_state_req_index_o[lane]),
        .state_req_wdata_i(lane_state_req_wdata_o[lane]),
        .state_rsp_valid_o(lane_state_rsp_valid_i[lane]),
        .state_rsp_rdata_o(lane_state_rsp_rdata_i[lane]),
        .halted_o         (lane_halted_i[lane]),
        .irq_i            (lane_irq_o[lane]),
        .halt_i           (lane_halt_o[lane]),
        .reset_i          (lane_reset_o[lane]),
        .enable_i         (lanes_enabled),
        .reset_epoch_i    (reset_epoch),
        .landed_valid_i   (landed_valid),
        .landed_addr_i    (landed_addr),
        .landed_data_i    (landed_data),
        .done_o           (lane_done[lane])
    );

    cv_upset u_upset (
        .clk           (clk),
        .lane_cycle_i  (u_core.lane_cycle),
        .core_awvalid_i(core_awvalid),
        .core_awid_i   (core_awid),
        .core_awaddr_i (core_awaddr),
        .core_awlen_i  (core_awlen),
        .core_wvalid_i (core_wvalid),
        .core_wdata_i  (core_wdata),
        .core_wstrb_i  (core_wstrb),
        .core_wlast_i  (core_wlast),
        .core_arvalid_i(core_arvalid),
        .core_arid_i   (core_arid),
        .core_araddr_i (core_araddr),
        .core_arlen_i  (core_arlen),
        .top_awready_i (lane_awready_o[lane]),
        .top_wready_i  (lane_wready_o[lane]),
        .top_arready_i (lane_arready_o[lane]),
        .awvalid_o     (lane_awvalid_i[lane]),
        .awid_o        (lane_awid_i[lane]),
        .awaddr_o      (lane_awaddr_i[lane]),
        .awlen_o       (lane_awlen_i[lane]),
        .wvalid_o      (lane_wvalid_i[lane]),
        .wdata_o       (lane_wdata_i[lane]),
        .wstrb_o       (lane_wstrb_i[lane]),
        .wlast_o       (lane_wlast_i[lane]),
        .arvalid_o     (lane_arvalid_i[lane]),
        .arid_o        (lane_arid_i[lane]),
        .araddr_o      (lane_araddr_i[lane]),
        .arlen_o       (lane_arlen_i[lane]),
        .core_awready_o(core_awready),
        .core_wready_o (core_wready),
        .core_arready_o(core_arready)
    );
  end

  // INTERCONNECT
  logic [31:0] fabric_checks;
  logic [31:0] fabric_errors;
  logic [2:0] fabric_freeze;  // READY low on AW, W, AR while set
  logic fabric_b_hold;
  logic fabric_stray_b;
  logic stray_b_shown;

  cv_axi_fabric #(
      .SRAM_BASE(SRAM_BASE),
      .DEV_BASE (DEV_BASE)
  ) u_fabric (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .seed_i          (lane_seed ^ 64'h1234_5678),
      .latency_i       (fabric_latency),
      .jitter_i        (fabric_jitter),
      .device_latency_i(device_latency),
      .stall_percent_i (stall_percent),
      .slverr_percent_i(slverr_percent),
      .freeze_i        (fabric_freeze),
      .b_hold_i        (fabric_b_hold),
      .stray_b_i       (fabric_stray_b),
      .stray_b_o       (stray_b_shown),
      .landed_valid_o  (landed_valid),
      .landed_addr_o   (landed_addr),
      .landed_data_o   (landed_data),
      .m_awvalid_o     (m_awvalid_o),
      .m_awready_i     (m_awready_i),
      .m_awid_o        (m_awid_o),
      .m_awaddr_o      (m_awaddr_o),
      .m_awlen_o       (m_awlen_o),
      .m_awsize_o      (m_awsize_o),
      .m_awburst_o     (m_awburst_o),
      .m_wvalid_o      (m_wvalid_o),
      .m_wready_i      (m_wready_i),
      .m_wdata_o       (m_wdata_o),
      .m_wstrb_o       (m_wstrb_o),
      .m_wlast_o       (m_wlast_o),
      .m_bvalid_i      (m_bvalid_i),
      .m_bready_o      (m_bready_o),
      .m_bid_i         (m_bid_i),
      .m_bresp_i       (m_bresp_i),
      .m_arvalid_o     (m_arvalid_o),
      .m_arready_i     (m_arready_i),
      .m_arid_o        (m_arid_o),
      .m_araddr_o      (m_araddr_o),
      .m_arlen_o       (m_arlen_o),
      .m_arsize_o      (m_arsize_o),
      .m_arburst_o     (m_arburst_o),
      .m_rvalid_i      (m_rvalid_i),
      .m_rready_o      (m_rready_o),
      .m_rid_i         (m_rid_i),
      .m_rdata_i       (m_rdata_i),
      .m_rresp_i       (m_rresp_i),
      .m_rlast_i       (m_rlast_i),
      .checks_o        (fabric_checks),
      .errors_o        (fabric_errors)
  );

  // APB
  cv_apb_master u_apb (
      .clk      (clk),
      .psel_o   (psel_i),
      .penable_o(penable_i),
      .pwrite_o (pwrite_i),
      .paddr_o  (paddr_i),
      .pwdata_o (pwdata_i),
      .pstrb_o  (pstrb_i),
      .pprot_o  (pprot_i),
      .pready_i (pready_o),
      .prdata_i (prdata_o),
      .pslverr_i(pslverr_o)
  );

  // REFERENCE MODEL
  logic [31:0] model_errors;
  logic [31:0] model_checks;

  cv_scoreboard #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_scoreboard (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .lane_awvalid_i        (lane_awvalid_i),
      .lane_awready_o        (lane_awready_o),
      .lane_awid_i           (lane_awid_i),
      .lane_awaddr_i         (lane_awaddr_i),
      .lane_awlen_i          (lane_awlen_i),
      .lane_awsize_i         (lane_awsize_i),
      .lane_awburst_i        (lane_awburst_i),
      .lane_awlock_i         (lane_awlock_i),
      .lane_awcache_i        (lane_awcache_i),
      .lane_awprot_i         (lane_awprot_i),
      .lane_awqos_i          (lane_awqos_i),
      .lane_wvalid_i         (lane_wvalid_i),
      .lane_wready_o         (lane_wready_o),
      .lane_wdata_i          (lane_wdata_i),
      .lane_wstrb_i          (lane_wstrb_i),
      .lane_wlast_i          (lane_wlast_i),
      .lane_bvalid_o         (lane_bvalid_o),
      .lane_bready_i         (lane_bready_i),
      .lane_bid_o            (lane_bid_o),
      .lane_bresp_o          (lane_bresp_o),
      .lane_arvalid_i        (lane_arvalid_i),
      .lane_arready_o        (lane_arready_o),
      .lane_arid_i           (lane_arid_i),
      .lane_araddr_i         (lane_araddr_i),
      .lane_arlen_i          (lane_arlen_i),
      .lane_arsize_i         (lane_arsize_i),
      .lane_arburst_i        (lane_arburst_i),
      .lane_arlock_i         (lane_arlock_i),
      .lane_arcache_i        (lane_arcache_i),
      .lane_arprot_i         (lane_arprot_i),
      .lane_arqos_i          (lane_arqos_i),
      .lane_rvalid_o         (lane_rvalid_o),
      .lane_rready_i         (lane_rready_i),
      .lane_rid_o            (lane_rid_o),
      .lane_rdata_o          (lane_rdata_o),
      .lane_rresp_o          (lane_rresp_o),
      .lane_rlast_o          (lane_rlast_o),
      .lane_heartbeat_i      (lane_heartbeat_i),
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_req_index_o(lane_state_req_index_o),
      .lane_state_req_wdata_o(lane_state_req_wdata_o),
      .lane_state_rsp_valid_i(lane_state_rsp_valid_i),
      .lane_state_rsp_rdata_i(lane_state_rsp_rdata_i),
      .lane_halted_i         (lane_halted_i),
      .lane_irq_o            (lane_irq_o),
      .lane_halt_o           (lane_halt_o),
      .lane_reset_o          (lane_reset_o),
      .m_awvalid_o           (m_awvalid_o),
      .m_awready_i           (m_awready_i),
      .m_awid_o              (m_awid_o),
      .m_awaddr_o            (m_awaddr_o),
      .m_awlen_o             (m_awlen_o),
      .m_awsize_o            (m_awsize_o),
      .m_awburst_o           (m_awburst_o),
      .m_awlock_o            (m_awlock_o),
      .m_awcache_o           (m_awcache_o),
      .m_awprot_o            (m_awprot_o),
      .m_awqos_o             (m_awqos_o),
      .m_wvalid_o            (m_wvalid_o),
      .m_wready_i            (m_wready_i),
      .m_wdata_o             (m_wdata_o),
      .m_wstrb_o             (m_wstrb_o),
      .m_wlast_o             (m_wlast_o),
      .m_bvalid_i            (m_bvalid_i),
      .m_bready_o            (m_bready_o),
      .m_bid_i               (m_bid_i),
      .m_bresp_i             (m_bresp_i),
      .m_arvalid_o           (m_arvalid_o),
      .m_arready_i           (m_arready_i),
      .m_arid_o              (m_arid_o),
      .m_araddr_o            (m_araddr_o),
      .m_arlen_o             (m_arlen_o),
      .m_arsize_o            (m_arsize_o),
      .m_arburst_o           (m_arburst_o),
      .m_arlock_o            (m_arlock_o),
      .m_arcache_o           (m_arcache_o),
      .m_arprot_o            (m_arprot_o),
      .m_arqos_o             (m_arqos_o),
      .m_rvalid_i            (m_rvalid_i),
      .m_rready_o            (m_rready_o),
      .m_rid_i               (m_rid_i),
      .m_rdata_i             (m_rdata_i),
      .m_rresp_i             (m_rresp_i),
      .m_rlast_i             (m_rlast_i),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .pready_o              (pready_o),
      .prdata_o              (prdata_o),
      .pslverr_o             (pslverr_o),
      .sys_irq_i             (sys_irq_i),
      .irq_error_o           (irq_error_o),
      .sup_reset_req_i       (sup_reset_req_i),
      .sup_fault_o           (sup_fault_o),
      .errors_o              (model_errors),
      .checks_o              (model_checks)
  );

  // PROTOCOL CHECKERS
  logic [LANES-1:0] lane_unchecked;  // program diverged after an upset, so stray responses are due
  logic [LANES-1:0] port_upset;  // an upset in the lane's own outbound delay drives its outputs
  logic [LANES-1:0] vote_mask;
  logic [LANES-1:0] lanetime_mask;  // a lane reset inside a sequence leaves it until the restart
  logic [LANES-1:0] lanetime_leaving;  // lanes a watchdog lane reset takes out from the halt on
  logic [LANES-1:0] watchdog_leaving;  // the part of lanetime_leaving the harness set itself
  logic watchdog_follow;  // off where a test follows the ladder through its own model
  logic [LANES-1:0][1:0] active_offsets;
  logic lanetime_enable;
  logic [31:0] step_order_errors;
  logic [31:0] step_order_checks;
  logic [LANES-1:0] model_run_mask;

  always @(negedge clk) model_run_mask = LANES'(cv_ref_pkg::cv_ref_dpi_run_mask(u_scoreboard.model));

  // Lanes whose lane reset the ladder asked for inside the open checkpoint, set by the test that
  // provokes it, so the reset may come after the flush
  logic [LANES-1:0] late_reset_ok = '0;

  cv_step_order_check u_step_order (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .lane_halt_o           (lane_halt_o),
      .lane_reset_o          (lane_reset_o),
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_rsp_valid_i(lane_state_rsp_valid_i),
      .port_upset_i          (port_upset),
      .sup_reset_req_i       (sup_reset_req_i),
      .run_mask_i            (model_run_mask),
      .late_reset_ok_i       (late_reset_ok),
      .errors_o              (step_order_errors),
      .checks_o              (step_order_checks)
  );

  // Step lengths, read from the sequencer state and the units it waits on
  logic [31:0] step_time_errors;
  logic [31:0] step_time_checks;

`ifndef CV_TB_GLS
  cv_step_time_check u_step_time (
      .clk                   (clk),
      .rst_ni                (rst_ni),
      .state_i               (u_dut.u_sequencer.control_q.state),
      .hold_i                (u_dut.hold),
      .lane_reset_len_i      (u_dut.cfg.lane_reset_len),
      .lane_reset_o          (lane_reset_o),
      .lane_halted_i         (lane_halted_i),
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_rsp_valid_i(lane_state_rsp_valid_i),
      .slot_req_valid_i      (u_dut.sequencer_word.req_valid),
      .slot_req_ready_i      (u_dut.sequencer_word.req_ready),
      .slot_rsp_valid_i      (u_dut.sequencer_word.rsp_valid),
      .egress_idle_i         (u_dut.drain.egress_idle),
      .resp_idle_i           (u_dut.drain.resp_idle),
      .sram_idle_i           (u_dut.drain.sram_idle),
      .held_drained_i        (u_dut.hold_ctl.drained),
      .port_upset_i          (port_upset),
      .sup_reset_req_i       (sup_reset_req_i),
      .errors_o              (step_time_errors),
      .checks_o              (step_time_checks)
  );
`else
  // The netlist has no sequencer state to read, so the gate-level bench leaves step lengths
  // unchecked.
  assign step_time_errors = 0;
  assign step_time_checks = 0;
`endif

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    cv_axi_sva #(
        .ID_W(AXI_ID_W)
    ) u_axi_sva (
        .clk    (clk),
        .rst_ni (rst_ni),
        .clear_i(lane_reset_o[lane] || lane_unchecked[lane]),
        .stray_b_i(1'b0),
        .awvalid(lane_awvalid_i[lane]),
        .awready(lane_awready_o[lane]),
        .awid   (lane_awid_i[lane]),
        .awaddr (lane_awaddr_i[lane]),
        .awlen  (lane_awlen_i[lane]),
        .awsize (lane_awsize_i[lane]),
        .awburst(lane_awburst_i[lane]),
        .awlock (lane_awlock_i[lane]),
        .awcache(lane_awcache_i[lane]),
        .awprot (lane_awprot_i[lane]),
        .awqos  (lane_awqos_i[lane]),
        .wvalid (lane_wvalid_i[lane]),
        .wready (lane_wready_o[lane]),
        .wdata  (lane_wdata_i[lane]),
        .wstrb  (lane_wstrb_i[lane]),
        .wlast  (lane_wlast_i[lane]),
        .bvalid (lane_bvalid_o[lane]),
        .bready (lane_bready_i[lane]),
        .bid    (lane_bid_o[lane]),
        .bresp  (lane_bresp_o[lane]),
        .arvalid(lane_arvalid_i[lane]),
        .arready(lane_arready_o[lane]),
        .arid   (lane_arid_i[lane]),
        .araddr (lane_araddr_i[lane]),
        .arlen  (lane_arlen_i[lane]),
        .arsize (lane_arsize_i[lane]),
        .arburst(lane_arburst_i[lane]),
        .arlock (lane_arlock_i[lane]),
        .arcache(lane_arcache_i[lane]),
        .arprot (lane_arprot_i[lane]),
        .arqos  (lane_arqos_i[lane]),
        .rvalid (lane_rvalid_o[lane]),
        .rready (lane_rready_i[lane]),
        .rid    (lane_rid_o[lane]),
        .rdata  (lane_rdata_o[lane]),
        .rresp  (lane_rresp_o[lane]),
        .rlast  (lane_rlast_o[lane])
    );
  end

  cv_axi_sva #(
      .ID_W(EGRESS_ID_W)
  ) u_egress_sva (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .stray_b_i(stray_b_shown),
      .awvalid(m_awvalid_o),
      .awready(m_awready_i),
      .awid   (m_awid_o),
      .awaddr (m_awaddr_o),
      .awlen  (m_awlen_o),
      .awsize (m_awsize_o),
      .awburst(m_awburst_o),
      .awlock (m_awlock_o),
      .awcache(m_awcache_o),
      .awprot (m_awprot_o),
      .awqos  (m_awqos_o),
      .wvalid (m_wvalid_o),
      .wready (m_wready_i),
      .wdata  (m_wdata_o),
      .wstrb  (m_wstrb_o),
      .wlast  (m_wlast_o),
      .bvalid (m_bvalid_i),
      .bready (m_bready_o),
      .bid    (m_bid_i),
      .bresp  (m_bresp_i),
      .arvalid(m_arvalid_o),
      .arready(m_arready_i),
      .arid   (m_arid_o),
      .araddr (m_araddr_o),
      .arlen  (m_arlen_o),
      .arsize (m_arsize_o),
      .arburst(m_arburst_o),
      .arlock (m_arlock_o),
      .arcache(m_arcache_o),
      .arprot (m_arprot_o),
      .arqos  (m_arqos_o),
      .rvalid (m_rvalid_i),
      .rready (m_rready_o),
      .rid    (m_rid_i),
      .rdata  (m_rdata_i),
      .rresp  (m_rresp_i),
      .rlast  (m_rlast_i)
  );

  cv_apb_sva u_apb_sva (
      .clk    (clk),
      .rst_ni (rst_ni),
      .psel   (psel_i),
      .penable(penable_i),
      .pwrite (pwrite_i),
      .paddr  (paddr_i),
      .pwdata (pwdata_i),
      .pstrb  (pstrb_i),
      .pprot  (pprot_i),
      .pready (pready_o),
      .prdata (prdata_o),
      .pslverr(pslverr_o)
  );

  cv_lanetime_sva #(
      .LANES     (LANES),
      .IRQ_W     (IRQ_W),
      .MAX_OFFSET(MAX_OFFSET)
  ) u_lanetime_sva (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .enable_i      (lanetime_enable),
      .offset_i      (active_offsets),
      .mask_i        (lanetime_mask),
      .lane_awready_o(lane_awready_o),
      .lane_wready_o (lane_wready_o),
      .lane_arready_o(lane_arready_o),
      .lane_rvalid_o (lane_rvalid_o),
      .lane_bvalid_o (lane_bvalid_o),
      .lane_irq_o    (lane_irq_o),
      .lane_halt_o   (lane_halt_o),
      .lane_reset_o  (lane_reset_o)
  );

  // Offsets become active at every restart, when the lanes of the vote mask first see halt low.
  logic [LANES-1:0] halt_last;
  logic [LANES-1:0] reset_last;
  logic restart_checked;

  always @(posedge clk) begin
    if (!rst_ni) begin
      active_offsets <= {2'd2, 2'd1, 2'd0};
    end else if ((halt_last & vote_mask) == vote_mask && (lane_halt_o & vote_mask) != vote_mask &&
                 (lane_reset_o & vote_mask) == '0) begin
      for (int lane = 0; lane < LANES; lane++) active_offsets[lane] <= lane_offset[lane*2+:2];
    end
    halt_last <= lane_halt_o;
  end

  // OWN CHECKS
  int unsigned checks;
  int unsigned errors;

  function automatic void expect_equal(input string what, input logic [63:0] seen,
                                       input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("CHECK %s cycle=%0d expected=%0h seen=%0h", what, cycle, expected, seen);
    end
  endfunction

  function automatic void expect_true(input string what, input logic condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("CHECK %s cycle=%0d failed", what, cycle);
    end
  endfunction

  // Egress beats stay stable until accepted, through every reset except rst_ni
  typedef struct packed {
    logic [EGRESS_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } egress_ax_t;

  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  egress_ax_t aw_held;
  egress_ax_t ar_held;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held;
  int unsigned egress_aw_count;
  int unsigned egress_ar_count;
  int unsigned egress_w_count;

  always @(posedge clk) begin
    if (!rst_ni) begin
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
      ar_waiting <= 1'b0;
    end else begin
      if (aw_waiting) expect_true("egress AW stable until AWREADY",
                                  m_awvalid_o && aw_held == {m_awid_o, m_awaddr_o, m_awlen_o});
      if (w_waiting) expect_true("egress W stable until WREADY",
                                 m_wvalid_o && w_held == {m_wdata_o, m_wstrb_o, m_wlast_o});
      if (ar_waiting) expect_true("egress AR stable until ARREADY",
                                  m_arvalid_o && ar_held == {m_arid_o, m_araddr_o, m_arlen_o});
      aw_waiting <= m_awvalid_o && !m_awready_i;
      w_waiting <= m_wvalid_o && !m_wready_i;
      ar_waiting <= m_arvalid_o && !m_arready_i;
      aw_held <= {m_awid_o, m_awaddr_o, m_awlen_o};
      ar_held <= {m_arid_o, m_araddr_o, m_arlen_o};
      w_held <= {m_wdata_o, m_wstrb_o, m_wlast_o};
      if (m_awvalid_o && m_awready_i) egress_aw_count <= egress_aw_count + 1;
      if (m_arvalid_o && m_arready_i) egress_ar_count <= egress_ar_count + 1;
      if (m_wvalid_o && m_wready_i) egress_w_count <= egress_w_count + 1;
    end
  end

  // INTERRUPT TIMING
  // An edge driven high in cycle c is due at lane i in absolute cycle c + 4 + O_i.
  int unsigned irq_due[LANES][$];
  int unsigned irq_pulses_seen[LANES];
  logic [1:0] offset_of[LANES];
  logic irq_timing_on;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (irq_timing_on && lane_irq_o[lane][SYS_IRQ_W-1:0] != '0) begin
        irq_pulses_seen[lane]++;
        if (irq_due[lane].size() == 0) begin
          expect_true($sformatf("lane %0d interrupt pulse with no edge due", lane), 1'b0);
        end else begin
          expect_equal($sformatf("lane %0d interrupt pulse cycle", lane), 64'(cycle),
                       64'(irq_due[lane][0]));
          void'(irq_due[lane].pop_front());
        end
      end
    end
  end

  // PROBE TIMING
  // Lane 0 hands the probe AR over at lane-relative t, which is absolute t + O_0.
  localparam logic [AXI_ADDR_W-1:0] PROBE_ADDR = DEV_BASE + 48'h800;

  logic probe_on;
  int unsigned probe_handshake;
  int unsigned probe_presented;

  always @(posedge clk) begin
    if (probe_on && probe_handshake == 0 && g_lane[0].core_arvalid && lane_arready_o[0] &&
        g_lane[0].core_araddr == PROBE_ADDR)
      probe_handshake <= cycle;
    if (probe_on && probe_presented == 0 && m_arvalid_o && m_araddr_o == PROBE_ADDR)
      probe_presented <= cycle;
  end

  // STREAM MONITOR
  // Lane handshakes are counted in lane-relative cycles. Every egress beat of a stream is
  // matched in order with lane 0's handshake and is due exactly S + 3 cycles after it.
  localparam logic [AXI_ADDR_W-1:0] STREAM_READ_BASE = DEV_BASE + 48'h400;
  localparam logic [AXI_ADDR_W-1:0] STREAM_WRITE_BASE = DEV_BASE + 48'h2000;
  localparam int unsigned STREAM_READS = 96;
  localparam int unsigned STREAM_BURSTS = 16;
  localparam int unsigned STREAM_BURST_BEATS = 4;
  localparam int unsigned CHANNELS = 3;

  typedef struct {
    int unsigned beats;
    int unsigned first;
    int unsigned last;
    int unsigned ready_low;  // cycles with READY low between the first and the last beat
  } stream_count_t;

  logic stream_on;
  int unsigned stream_skew;
  int unsigned stream_limit[CHANNELS];
  stream_count_t lane_stream[LANES][CHANNELS];
  stream_count_t egress_stream[CHANNELS];
  int unsigned stream_due[CHANNELS][$];
  int unsigned stream_misplaced[CHANNELS];  // egress beats away from their due cycle
  int unsigned stream_stalled[CHANNELS];  // egress beats presented with READY low

  function automatic logic stream_read(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= STREAM_READ_BASE && addr < STREAM_READ_BASE + AXI_ADDR_W'(STREAM_READS * 8);
  endfunction

  function automatic logic stream_write(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= STREAM_WRITE_BASE &&
        addr < STREAM_WRITE_BASE + AXI_ADDR_W'(STREAM_BURSTS * STREAM_BURST_BEATS * 16);
  endfunction

  function automatic void stream_lane_cycle(input int lane, input channel_e channel,
                                            input logic valid, input logic ready,
                                            input logic member);
    int unsigned relative;
    relative = cycle - offset_of[lane];
    if (lane_stream[lane][channel].beats != 0 &&
        lane_stream[lane][channel].beats < stream_limit[channel] && !ready)
      lane_stream[lane][channel].ready_low++;
    if (valid && ready && member && lane_stream[lane][channel].beats < stream_limit[channel]) begin
      if (lane_stream[lane][channel].beats == 0) lane_stream[lane][channel].first = relative;
      lane_stream[lane][channel].last = relative;
      lane_stream[lane][channel].beats++;
      if (lane == 0) stream_due[channel].push_back(relative + stream_skew + 3);
    end
  endfunction

  function automatic void stream_egress_cycle(input channel_e channel, input logic valid,
                                              input logic ready, input logic member);
    int unsigned due;
    if (!valid || !member) return;
    if (!ready) begin
      stream_stalled[channel]++;
      return;
    end
    if (egress_stream[channel].beats == 0) egress_stream[channel].first = cycle;
    egress_stream[channel].last = cycle;
    egress_stream[channel].beats++;
    due = (stream_due[channel].size() != 0) ? stream_due[channel].pop_front() : 0;
    if (cycle != due) begin
      stream_misplaced[channel]++;
      if (stream_misplaced[channel] <= 4)
        $display("STREAM %s beat %0d presented at cycle %0d, due at %0d", channel.name(),
                 egress_stream[channel].beats, cycle, due);
    end
  endfunction

  // Counting starts once every lane runs, because the egress port is undefined before rst_ni.
  always @(posedge clk) begin
    if (stream_on && rst_ni && lane_reset_o == '0 && lane_halt_o == '0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        stream_lane_cycle(lane, CHAN_AR, lane_arvalid_i[lane], lane_arready_o[lane],
                          stream_read(lane_araddr_i[lane]));
        stream_lane_cycle(lane, CHAN_AW, lane_awvalid_i[lane], lane_awready_o[lane],
                          stream_write(lane_awaddr_i[lane]));
        stream_lane_cycle(lane, CHAN_W, lane_wvalid_i[lane], lane_wready_o[lane], 1'b1);
      end
      stream_egress_cycle(CHAN_AR, m_arvalid_o, m_arready_i, stream_read(m_araddr_o));
      stream_egress_cycle(CHAN_AW, m_awvalid_o, m_awready_i, stream_write(m_awaddr_o));
      stream_egress_cycle(CHAN_W, m_wvalid_o, m_wready_i, 1'b1);
    end
  end

  // RESTART ALIGNMENT
  // Halt falls at one lane-relative cycle R in every lane, so absolute fall minus offset agrees.
  int unsigned halt_fall[LANES];
  logic [LANES-1:0] halt_fell;

  always @(posedge clk) begin
    if (!rst_ni || (lane_reset_o & vote_mask) != '0 ||
        (lane_halt_o & ~halt_last & vote_mask) != '0) begin
      halt_fell <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (vote_mask[lane] && !halt_fell[lane] && halt_last[lane] && !lane_halt_o[lane]) begin
          halt_fell[lane] <= 1'b1;
          halt_fall[lane] <= cycle - lane_offset[lane*2+:2];
        end
      end
      if (halt_fell == vote_mask && vote_mask != '0 && !restart_checked) begin
        for (int lane = 1; lane < LANES; lane++)
          if (vote_mask[lane] && vote_mask[0])
            expect_equal($sformatf("lane %0d restart cycle against lane 0 (lane-relative)", lane),
                         64'(halt_fall[lane]), 64'(halt_fall[0]));
        restart_checked <= 1'b1;
      end
    end
    if ((lane_reset_o & vote_mask) != '0 || (lane_halt_o & ~halt_last & vote_mask) != '0)
      restart_checked <= 1'b0;
  end

  always @(negedge clk) if (!seq_open) lanetime_mask = vote_mask;

  // RECOVERY SEQUENCES
  // A sequence opens when the lanes of the vote mask are halted outside reset and closes at the
  // first halt fall of its restart. It is a rollback when every lane of its vote mask was reset
  // inside it. Lane-relative cycles are taken from the lowest lane of the vote mask.
  typedef struct packed {
    logic [1:0] op;
    logic [STATE_INDEX_W-1:0] index;
    logic [31:0] issued;
  } state_pending_t;

  localparam int unsigned STATE_RSP_LIMIT = 256;
  localparam int unsigned ROLLBACK_HALT_LIMIT = 4096 + 16;  // halt limit and trust delay
  localparam int unsigned FLUSH_RSP_LIMIT = 32_768;
  localparam int unsigned HALT_STEP_CYCLES = 4096;
  localparam int unsigned STRIKE_CAUSE_STEP = 4;
  localparam int unsigned STRIKE_CAUSE_STATE_ODD = 6;

  localparam int unsigned LANE_AREA_ROWS = (SRAM_BYTES - SYS_AREA_BYTES) / (ROW_BYTES * SRAM_BANKS);
  localparam int unsigned SERIAL_EPOCH_W = 22;

  logic seq_open;
  logic seq_all_halted;
  logic seq_boot;
  logic trace_sequences;
  int unsigned seq_abort_cycle;
  int unsigned load_unchecked;  // rollback load words with no commit since the last reset
  logic seq_reset_pending;  // a supervisor reset is on its way, so the open sequence is dropped
  int seq_ref;
  logic [LANES-1:0] seq_active;
  logic [LANES-1:0] seq_reset;
  logic [LANES-1:0] seq_missed;  // lanes past the state-port answer limit
  logic [LANES-1:0] seq_flush_missed;
  logic [LANES-1:0] seq_rejoin;  // lanes out of the vote mask whose reset fell inside the sequence
  int unsigned seq_reset_fall[LANES];  // last fall of the lane's reset inside the sequence
  logic [LANES-1:0] seq_fell;  // the lane's reset fell inside the sequence
  int unsigned seq_halt;  // lane-relative
  int unsigned seq_flushes[LANES];
  int unsigned seq_reads[LANES];
  int unsigned seq_writes[LANES];
  int unsigned seq_load_writes[LANES];  // WRITEs of the load run under way
  int unsigned seq_opened;
  int unsigned seq_closed;
  int unsigned seq_commits;
  int unsigned seq_rollbacks;
  logic seq_last_rollback;
  logic seq_last_boot;
  logic [LANES-1:0] seq_last_reset;
  logic [LANES-1:0] seq_last_rejoin;
  int unsigned seq_last_flushes[LANES];
  int unsigned seq_last_reads[LANES];
  int unsigned seq_last_writes[LANES];
  int unsigned seq_last_halt;
  int unsigned seq_last_restart;
  int unsigned seq_restarts[$];  // lane-relative R of every restart
  state_pending_t state_pending[LANES][$];
  logic [STATE_DATA_W-1:0] state_read_value[LANES][STATE_WORDS];
  logic [STATE_WORDS-1:0] state_read_seen[LANES];
  logic [STATE_DATA_W-1:0] voted_word[STATE_WORDS];
  logic [STATE_WORDS-1:0] voted_known;
  logic [STATE_WORDS-1:0] vote_failed;
  logic [STATE_DATA_W-1:0] committed_word[STATE_WORDS];
  logic [STATE_DATA_W-1:0] slot_one_before[STATE_WORDS];  // slot 1 at the first READ of a boot
  logic slot_one_taken;
  logic committed_valid;
  int last_slot;

  function automatic int lowest_lane(input logic [LANES-1:0] mask);
    for (int lane = 0; lane < LANES; lane++) if (mask[lane]) return lane;
    return 0;
  endfunction

  function automatic void vote_state_word(input int unsigned index);
    logic [LANES-1:0] voting;
    int unsigned agree;
    voting = seq_active & ~seq_reset & ~seq_missed;
    for (int lane = 0; lane < LANES; lane++)
      if (voting[lane] && !state_read_seen[lane][index]) return;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!voting[lane]) continue;
      agree = 0;
      for (int other = 0; other < LANES; other++)
        if (voting[other] && state_read_value[other][index] == state_read_value[lane][index])
          agree++;
      if (agree >= 2 && (agree * 2 > $countones(voting) || $countones(voting) == 2)) begin
        voted_word[index] = state_read_value[lane][index];
        voted_known[index] = 1'b1;
        for (int other = 0; other < LANES; other++)
          if (voting[other] && state_read_value[other][index] != voted_word[index])
            u_scoreboard.strike_expect(other, STRIKE_CAUSE_STATE_ODD, 4,
                                       cv_ref_pkg::STRIKE_STATE_WINDOW, 1'b0,
                                       "state word outvoted");
        return;
      end
    end
    vote_failed[index] = 1'b1;
  endfunction

  // SEQUENCE OPEN
  // A sequence opens on the halt of the lowest lane of the vote mask that no outbound upset
  // drives. A lane's halt is remembered from its rise, so a halt that rose just before or
  // inside a port window is still taken when the lane becomes the reference.
  logic [LANES-1:0] halt_armed;  // halt rose outside a sequence and no sequence opened since
  logic [LANES-1:0] halt_from_reset;  // that halt was already high when the lane reset fell
  int unsigned halt_rise[LANES];

  always @(posedge clk) begin
    int ref_lane;
    ref_lane = ((vote_mask & ~port_upset) != '0) ? lowest_lane(vote_mask & ~port_upset) :
        lowest_lane(vote_mask);
    if (!rst_ni) begin
      seq_open = 1'b0;
      committed_valid = 1'b0;
      lane_image_valid = 1'b0;
      last_slot = -1;
      halt_armed = '0;
      for (int lane = 0; lane < LANES; lane++) state_pending[lane].delete();
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!lane_halt_o[lane] || lane_reset_o[lane]) begin
          halt_armed[lane] = 1'b0;
        end else if (!seq_open && (!halt_last[lane] || reset_last[lane])) begin
          halt_armed[lane] = 1'b1;
          halt_from_reset[lane] = reset_last[lane];
          halt_rise[lane] = cycle;
        end
      end

      // A supervisor reset keeps the SRAM, so its contents become the image a rollback returns to
      if (seq_reset_pending && lane_reset_o == '1 && lane_halt_o == '1) begin
        seq_open = 1'b0;
        seq_reset_pending = 1'b0;
        seq_abort_cycle = cycle;
        committed_valid = 1'b0;
        last_slot = -1;
        copy_lane_area();
        g_lane[0].u_core.keep_image();
        g_lane[1].u_core.keep_image();
        g_lane[2].u_core.keep_image();
        for (int lane = 0; lane < LANES; lane++) state_pending[lane].delete();
      end else if (!seq_open && halt_armed[ref_lane] && !port_upset[ref_lane]) begin
        seq_open = 1'b1;
        seq_all_halted = 1'b0;
        seq_boot = halt_from_reset[ref_lane];
        seq_ref = ref_lane;
        seq_active = vote_mask;
        seq_reset = '0;
        seq_missed = '0;
        seq_flush_missed = '0;
        seq_rejoin = '0;
        for (int lane = 0; lane < LANES; lane++) seq_reset_fall[lane] = cycle;
        seq_fell = '0;
        seq_halt = halt_rise[ref_lane] - active_offsets[ref_lane];
        halt_armed = '0;
        seq_opened++;
        for (int lane = 0; lane < LANES; lane++) begin
          seq_flushes[lane] = 0;
          seq_reads[lane] = 0;
          seq_writes[lane] = 0;
          seq_load_writes[lane] = 0;
          state_read_seen[lane] = '0;
        end
        voted_known = '0;
        vote_failed = '0;
        slot_one_taken = 1'b0;
      end
      if (seq_open) begin
        // A lane that software retires in the sequence leaves it, and its reset is not a step.
        // Words that waited only for its answer are voted without it.
        if ((seq_active & lane_reset_o & ~reset_last & ~vote_mask) != '0) begin
          seq_active = seq_active & ~(lane_reset_o & ~reset_last & ~vote_mask);
          for (int index = 0; index < STATE_WORDS; index++)
            if (!voted_known[index] && !vote_failed[index]) vote_state_word(index);
        end
        seq_reset = seq_reset | (lane_reset_o & ~reset_last & seq_active);

        // A lane that software enabled again has been in reset since its retirement. Its reset
        // falls inside the sequence, and it joins with the voted state.
        seq_rejoin = seq_rejoin |
            (~lane_reset_o & reset_last & lane_halt_o & ~seq_active & ~port_upset);
        lanetime_mask = vote_mask & ~seq_reset & ~lanetime_leaving;
        if ((lane_halt_o & seq_active) == seq_active) seq_all_halted = 1'b1;

        // A lane that does not report halted after the reset step of a rollback is left out,
        // and the block may hold it in reset again before the limit shows here
        for (int lane = 0; lane < LANES; lane++) begin
          if (seq_active[lane] && reset_last[lane] && !lane_reset_o[lane]) begin
            seq_reset_fall[lane] = cycle;
            seq_fell[lane] = 1'b1;
          end
          if (seq_active[lane] && !seq_missed[lane] && (seq_reset & seq_active) == seq_active &&
              ((!lane_reset_o[lane] && !lane_halted_i[lane] &&
                cycle > seq_reset_fall[lane] + ROLLBACK_HALT_LIMIT) ||
               (seq_fell[lane] && lane_reset_o[lane] && !reset_last[lane]))) begin
            seq_missed[lane] = 1'b1;

            // The block can count a load WRITE out and hold the lane in reset again a few
            // cycles before the answer limit below is reached at the lane port
            if (state_pending[lane].size() != 0 && state_pending[lane][0].op != STATE_FLUSH)
              u_scoreboard.strike_expect(lane, STRIKE_CAUSE_STEP, cv_ref_pkg::STRIKE_STEP_BEFORE,
                                         cv_ref_pkg::STRIKE_STEP_AFTER, 1'b1,
                                         "load answer missed");
            cv_ref_pkg::cv_ref_dpi_lane_left_out(u_scoreboard.model, lane, longint'(cycle));
          end
        end

        // A lane silent past the answer limit leaves the vote
        for (int lane = 0; lane < LANES; lane++) begin
          if (!seq_flush_missed[lane] && state_pending[lane].size() != 0 &&
              state_pending[lane][0].op == STATE_FLUSH &&
              cycle - state_pending[lane][0].issued > FLUSH_RSP_LIMIT) begin
            seq_flush_missed[lane] = 1'b1;
            u_scoreboard.strike_expect(lane, STRIKE_CAUSE_STEP, cv_ref_pkg::STRIKE_STEP_BEFORE,
                                       cv_ref_pkg::STRIKE_STEP_AFTER, 1'b1, "flush missed");
          end
          if (!seq_missed[lane] && state_pending[lane].size() != 0 &&
              state_pending[lane][0].op != STATE_FLUSH &&
              cycle - state_pending[lane][0].issued > STATE_RSP_LIMIT) begin
            seq_missed[lane] = 1'b1;
            u_scoreboard.strike_expect(lane, STRIKE_CAUSE_STEP, cv_ref_pkg::STRIKE_STEP_BEFORE,
                                       cv_ref_pkg::STRIKE_STEP_AFTER, 1'b1, "state answer missed");
            // Every active lane has been reset once a rollback reaches its load step, and a lane
            // lost there stays out of the vote until the next checkpoint.
            if ($countones(seq_active) == 2)
              cv_ref_pkg::cv_ref_dpi_lane_missed(u_scoreboard.model, lane, longint'(cycle));
            else if ((seq_reset & seq_active) == seq_active)
              cv_ref_pkg::cv_ref_dpi_lane_left_out(u_scoreboard.model, lane, longint'(cycle));
            for (int index = 0; index < STATE_WORDS; index++)
              if (!voted_known[index] && !vote_failed[index]) vote_state_word(index);
          end
        end
      end

`ifndef CV_TB_GLS
      // A load run again after a checkpoint-slot error writes every word again, so its WRITEs
      // count afresh. The event code is restated from the specification.
      if (u_dut.sequencer_events.valid[0] && u_dut.sequencer_events.event_rec[0].kind == 5'd28)
        for (int lane = 0; lane < LANES; lane++) seq_load_writes[lane] = 0;
`endif

      // State-port traffic; responses come back in request order
      for (int lane = 0; lane < LANES; lane++) begin
        // A request changed by an upset in the lane's outbound delay is kept, so the lane's
        // answer still pairs with it, and is not checked
        if (lane_state_req_valid_o[lane] && port_upset[lane]) begin
          state_pending[lane].push_back('{op: lane_state_req_op_o[lane],
                                          index: lane_state_req_index_o[lane],
                                          issued: cycle});
        end else if (lane_state_req_valid_o[lane]) begin
          expect_true($sformatf("lane %0d state request while halted", lane), lane_halted_i[lane]);
          state_pending[lane].push_back('{op: lane_state_req_op_o[lane],
                                          index: lane_state_req_index_o[lane],
                                          issued: cycle});
          case (lane_state_req_op_o[lane])
            STATE_FLUSH: seq_flushes[lane]++;
            STATE_READ: begin
              seq_reads[lane]++;

              // The power-on fill ends before the state step, and no slot is written before the
              // first READ, so slot 1 is taken here.
              if (seq_open && last_slot < 0 && !slot_one_taken) begin
                for (int index = 0; index < STATE_WORDS; index++)
                  slot_one_before[index] = slot_word(1, index);
                slot_one_taken = 1'b1;
              end
            end
            STATE_WRITE: begin
              seq_writes[lane]++;
              if (seq_open && (seq_reset & seq_active) == seq_active) begin
                seq_load_writes[lane]++;
                if (!committed_valid) load_unchecked++;
                else expect_equal($sformatf("lane %0d load WRITE %0d against the committed word", lane,
                                       lane_state_req_index_o[lane]),
                             lane_state_req_wdata_o[lane],
                             committed_word[lane_state_req_index_o[lane]]);
              end else begin
                expect_true($sformatf("lane %0d WRITE %0d after its voted READ", lane,
                                      lane_state_req_index_o[lane]),
                            voted_known[lane_state_req_index_o[lane]]);
                expect_equal($sformatf("lane %0d WRITE %0d against the voted word", lane,
                                       lane_state_req_index_o[lane]),
                             lane_state_req_wdata_o[lane],
                             voted_word[lane_state_req_index_o[lane]]);
              end
            end
            default: expect_true($sformatf("lane %0d state request op %0d", lane,
                                           lane_state_req_op_o[lane]), 1'b0);
          endcase
        end
        if (lane_state_rsp_valid_i[lane]) begin
          if (state_pending[lane].size() == 0) begin
            // A response already on its way when a supervisor reset began has lost its request
            if (cycle > seq_abort_cycle + 4)
              expect_true($sformatf("lane %0d state response with nothing pending", lane), 1'b0);
          end else begin
            state_pending_t head;
            head = state_pending[lane].pop_front();
            if (head.op == STATE_READ) begin
              state_read_value[lane][head.index] = lane_state_rsp_rdata_i[lane];
              state_read_seen[lane][head.index] = 1'b1;
              vote_state_word(head.index);
            end
          end
        end

        // A lane reset drops the lane's requests. The answer to one taken just before the reset
        // still shows in the first reset cycle, so the requests are dropped after it.
        if (seq_open && lane_reset_o[lane] && !reset_last[lane]) state_pending[lane].delete();
      end
    end
  end

  // SHARED SRAM IMAGE
  // The lane area is copied at every commit and compared after every rollback. Raw codewords are
  // compared, since replay writes whole old rows.
  sram_row_t lane_image[SRAM_BANKS][LANE_AREA_ROWS];
  logic lane_image_valid;
  int unsigned image_mismatches;

`ifndef CV_TB_GLS
  function automatic sram_row_t sram_row(input int unsigned bank, input int unsigned row);
    case (bank)
      0: return u_dut.u_sram_ctrl.g_bank[0].u_bank.u_ram.mem[row];
      1: return u_dut.u_sram_ctrl.g_bank[1].u_bank.u_ram.mem[row];
      2: return u_dut.u_sram_ctrl.g_bank[2].u_bank.u_ram.mem[row];
      3: return u_dut.u_sram_ctrl.g_bank[3].u_bank.u_ram.mem[row];
      4: return u_dut.u_sram_ctrl.g_bank[4].u_bank.u_ram.mem[row];
      5: return u_dut.u_sram_ctrl.g_bank[5].u_bank.u_ram.mem[row];
      6: return u_dut.u_sram_ctrl.g_bank[6].u_bank.u_ram.mem[row];
      default: return u_dut.u_sram_ctrl.g_bank[7].u_bank.u_ram.mem[row];
    endcase
  endfunction

  function automatic void copy_lane_area();
    for (int bank = 0; bank < SRAM_BANKS; bank++)
      for (int row = 0; row < LANE_AREA_ROWS; row++) lane_image[bank][row] = sram_row(bank, row);
    lane_image_valid = 1'b1;
  endfunction

  function automatic void compare_lane_area();
    int unsigned mismatches;
    mismatches = 0;
    for (int bank = 0; bank < SRAM_BANKS; bank++) begin
      for (int row = 0; row < LANE_AREA_ROWS; row++) begin
        if (sram_row(bank, row) != lane_image[bank][row]) begin
          mismatches++;
          if (mismatches <= 4)
            $display("IMAGE cycle=%0d lane-area row at offset %h differs from the last commit",
                     cycle, (row << ROW_SEL_LSB) | (bank << BANK_SEL_LSB));
        end
      end
    end
    image_mismatches += mismatches;
    expect_equal("lane-area rows unlike the last commit after rollback", 64'(mismatches), 0);
  endfunction

  // Word k of a checkpoint slot sits at byte offset 8k, in codeword bits 64(k mod 2) and up.
  function automatic logic [STATE_DATA_W-1:0] slot_word(input int unsigned slot,
                                                        input int unsigned index);
    int unsigned offset;
    sram_row_t row;
    logic [ECC_DATA_W-1:0] data;
    offset = SRAM_BYTES - SYS_AREA_BYTES + slot * CKPT_SLOT_BYTES + index * 8;
    row = sram_row((offset >> BANK_SEL_LSB) % SRAM_BANKS, offset >> ROW_SEL_LSB);
    for (int b = 0; b < ECC_DATA_W; b++) data[b] = row[b*ROW_WORDS+((offset>>WORD_SEL_LSB)%ROW_WORDS)];
    return (index % 2 == 1) ? data[127:64] : data[63:0];
  endfunction

  function automatic void check_slot();
    logic [CKPT_SLOTS-1:0] slot_matches;
    for (int slot = 0; slot < CKPT_SLOTS; slot++) begin
      slot_matches[slot] = 1'b1;
      for (int index = 0; index < STATE_WORDS; index++)
        if (slot_word(slot, index) != voted_word[index]) slot_matches[slot] = 1'b0;
    end
    expect_true("a checkpoint slot holds the voted state", slot_matches != '0);
    if (last_slot >= 0)
      expect_true($sformatf("slot %0d written, the one not committed last", 1 - last_slot),
                  slot_matches[1-last_slot]);

    // The first commit after either reset is the boot checkpoint, which writes slot 0 only
    if (last_slot < 0) begin
      logic slot_one_kept;
      slot_one_kept = slot_one_taken;
      for (int index = 0; index < STATE_WORDS; index++)
        if (slot_word(1, index) != slot_one_before[index]) slot_one_kept = 1'b0;
      expect_true("first commit after a reset writes slot 0", slot_matches[0]);
      expect_true("first commit after a reset leaves slot 1 alone", slot_one_kept);
    end
    last_slot = slot_matches[1] && (last_slot != 1 || !slot_matches[0]) ? 1 : 0;
  endfunction

`else
  // The gate-level bench reads no RAM contents. The lane-area image and the checkpoint slots
  // are not compared there, and every comparison left out is counted.
  int unsigned backdoor_skipped = 0;

  function automatic void copy_lane_area();
    lane_image_valid = 1'b1;
  endfunction

  function automatic void compare_lane_area();
    backdoor_skipped++;
  endfunction

  function automatic void check_slot();
    backdoor_skipped++;
  endfunction

  function automatic logic [STATE_DATA_W-1:0] slot_word(input int unsigned slot,
                                                        input int unsigned index);
    return '0;
  endfunction

  final $display("INFO gate-level bench left out %0d lane-area and slot comparisons",
                 backdoor_skipped);

`endif
  // LANE BOOKKEEPING AT A LANE RESET
  function automatic void copy_image_from_0(input int target);
    case (target)
      1: begin
        g_lane[1].u_core.shadow = g_lane[0].u_core.shadow;
        g_lane[1].u_core.unknown_beat = g_lane[0].u_core.unknown_beat;
        g_lane[1].u_core.versions = g_lane[0].u_core.versions;
        g_lane[1].u_core.version_count = g_lane[0].u_core.version_count;
      end
      2: begin
        g_lane[2].u_core.shadow = g_lane[0].u_core.shadow;
        g_lane[2].u_core.unknown_beat = g_lane[0].u_core.unknown_beat;
        g_lane[2].u_core.versions = g_lane[0].u_core.versions;
        g_lane[2].u_core.version_count = g_lane[0].u_core.version_count;
      end
      default: ;
    endcase
  endfunction

  function automatic void copy_image_from_1(input int target);
    case (target)
      0: begin
        g_lane[0].u_core.shadow = g_lane[1].u_core.shadow;
        g_lane[0].u_core.unknown_beat = g_lane[1].u_core.unknown_beat;
        g_lane[0].u_core.versions = g_lane[1].u_core.versions;
        g_lane[0].u_core.version_count = g_lane[1].u_core.version_count;
      end
      2: begin
        g_lane[2].u_core.shadow = g_lane[1].u_core.shadow;
        g_lane[2].u_core.unknown_beat = g_lane[1].u_core.unknown_beat;
        g_lane[2].u_core.versions = g_lane[1].u_core.versions;
        g_lane[2].u_core.version_count = g_lane[1].u_core.version_count;
      end
      default: ;
    endcase
  endfunction

  function automatic void copy_image_from_2(input int target);
    case (target)
      0: begin
        g_lane[0].u_core.shadow = g_lane[2].u_core.shadow;
        g_lane[0].u_core.unknown_beat = g_lane[2].u_core.unknown_beat;
        g_lane[0].u_core.versions = g_lane[2].u_core.versions;
        g_lane[0].u_core.version_count = g_lane[2].u_core.version_count;
      end
      1: begin
        g_lane[1].u_core.shadow = g_lane[2].u_core.shadow;
        g_lane[1].u_core.unknown_beat = g_lane[2].u_core.unknown_beat;
        g_lane[1].u_core.versions = g_lane[2].u_core.versions;
        g_lane[1].u_core.version_count = g_lane[2].u_core.version_count;
      end
      default: ;
    endcase
  endfunction

  // The shadow is the lane model's image of memory, not lane state. A lane reset inside a
  // checkpoint loses its L1 and is left out of the flush, so its image misses the lines the
  // other lanes wrote back. It takes the image of a lane that was flushed.
  function automatic void copy_shadow(input int source, input logic [LANES-1:0] targets);
    for (int lane = 0; lane < LANES; lane++) begin
      if (targets[lane] && lane != source) begin
        case (source)
          0: copy_image_from_0(lane);
          1: copy_image_from_1(lane);
          default: copy_image_from_2(lane);
        endcase
      end
    end
  endfunction

  // SEQUENCE CLOSE
  // Runs at the negative edge before the first lane of the vote mask sees halt low, so no lane
  // has run yet. A lane under an outbound upset shows halt edges that are not the block's, so only
  // the other lanes can close the sequence.
  always @(negedge clk) begin
    logic [LANES-1:0] closing;
    closing = seq_active & ~lane_reset_o & ~port_upset;
    if (rst_ni && seq_open && seq_all_halted && (lane_halt_o & closing) != closing) begin
      logic rollback;
      int first;
      int unsigned state_traffic;
      rollback = (seq_reset & seq_active) == seq_active;
      first = lowest_lane(closing & ~lane_halt_o);
      state_traffic = 0;
      for (int lane = 0; lane < LANES; lane++)
        state_traffic += seq_flushes[lane] + seq_reads[lane] + seq_writes[lane];
      seq_last_restart = cycle - lane_offset[first*2+:2];
      seq_last_halt = seq_halt;
      seq_last_rollback = rollback;
      seq_last_boot = seq_boot;
      seq_last_reset = seq_reset;
      seq_last_rejoin = seq_rejoin;
      for (int lane = 0; lane < LANES; lane++) begin
        seq_last_flushes[lane] = seq_flushes[lane];
        seq_last_reads[lane] = seq_reads[lane];
        seq_last_writes[lane] = seq_writes[lane];
      end
      seq_restarts.push_back(seq_last_restart);
      ladder_ref_restart(longint'(seq_last_restart), rollback ? (seq_active & seq_missed) : '0,
                         rollback);
      u_scoreboard.strike_sequence_end(rollback);

      // A restart with no state-port traffic is neither a checkpoint nor a rollback
      if (state_traffic != 0 && rollback) begin
        seq_rollbacks++;
        for (int lane = 0; lane < LANES; lane++)
          if (seq_active[lane] && !seq_missed[lane])
            expect_equal($sformatf("lane %0d WRITE requests of the rollback load", lane),
                         64'(seq_load_writes[lane]), 64'(STATE_WORDS));
        if (lane_image_valid) compare_lane_area();
        else expect_true("lane-area image taken before the rollback", 1'b0);
      end else if (state_traffic != 0) begin
        seq_commits++;
        expect_equal("state words voted before the commit", 64'($countones(voted_known)),
                     64'(STATE_WORDS));
        for (int index = 0; index < STATE_WORDS; index++) committed_word[index] = voted_word[index];
        committed_valid = 1'b1;
        check_slot();
        if (((seq_reset & seq_active) | seq_rejoin) != '0)
          copy_shadow(lowest_lane(seq_active & ~seq_reset),
                      (seq_reset & seq_active) | seq_rejoin);
        copy_lane_area();
        for (int lane = 0; lane < LANES; lane++) begin
          if (seq_rejoin[lane]) begin
            expect_equal($sformatf("FLUSH requests to rejoining lane %0d", lane),
                         64'(seq_flushes[lane]), 0);
            expect_equal($sformatf("READ requests to rejoining lane %0d", lane),
                         64'(seq_reads[lane]), 0);
            expect_equal($sformatf("WRITE requests to rejoining lane %0d", lane),
                         64'(seq_writes[lane]), 64'(STATE_WORDS));
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++)
        if (watchdog_leaving[lane])
          expect_true($sformatf("lane %0d that left at the halt is reset in the checkpoint", lane),
                      seq_reset[lane]);
      lanetime_leaving = lanetime_leaving & ~watchdog_leaving;
      watchdog_leaving = '0;
      lanetime_mask = vote_mask;
      seq_open = 1'b0;
      seq_closed++;
      if (trace_sequences)
        $display("SEQUENCE %0d %s halt=%0d restart=%0d reset=%b rejoin=%b flush=%0d/%0d/%0d read=%0d/%0d/%0d",
                 seq_closed, rollback ? "rollback" : (seq_boot ? "boot" : "checkpoint"), seq_halt,
                 seq_last_restart, seq_reset, seq_rejoin, seq_flushes[0], seq_flushes[1], seq_flushes[2],
                 seq_reads[0], seq_reads[1], seq_reads[2]);
    end
  end

  // LADDER REFERENCE
  // Every STRIKE record of the watchdog is replayed into the ladder model, which decides on its
  // own whether the strike opens an episode and at which rung, and the record must agree. The
  // model learns of restarts, resets and CTRL and RECOVERY_WINDOW writes at the ports.
  localparam int unsigned STRIKE_OPENED_BIT = 4;

  chandle ladder_ref;
  logic [LANES-1:0] ladder_enabled;  // CTRL.LANE_ENABLE as last written
  logic [LANES-1:0] ladder_rejoin;  // enabled again by software, back at the next restart
  logic [LANES-1:0] ladder_left;  // left out by a rollback, back at the next checkpoint
  logic ladder_sup_last;
  int unsigned ladder_strikes;

  initial begin
    ladder_ref = cv_ref_pkg::cv_ref_dpi_ladder_new(RECOVERY_WINDOW_RESET);
    ladder_enabled = '1;
    ladder_rejoin = '0;
    ladder_left = '0;
    ladder_sup_last = 1'b0;
    ladder_strikes = 0;
  end

  // The model takes every restart as that of a checkpoint, so lanes that a rollback left out are
  // kept out again after each rollback until a checkpoint ends.
  function automatic void ladder_ref_restart(input longint restart, input logic [LANES-1:0] left,
                                             input logic rollback);
    cv_ref_pkg::cv_ref_dpi_ladder_checkpoint(ladder_ref, restart);
    cv_ref_pkg::cv_ref_dpi_ladder_restart(ladder_ref, restart);
    for (int lane = 0; lane < LANES; lane++)
      if (ladder_rejoin[lane]) cv_ref_pkg::cv_ref_dpi_ladder_enable(ladder_ref, lane);
    ladder_rejoin = '0;
    ladder_left = rollback ? (ladder_left | left) & ladder_enabled : '0;
    for (int lane = 0; lane < LANES; lane++)
      if (ladder_left[lane]) cv_ref_pkg::cv_ref_dpi_ladder_left_out(ladder_ref, lane);
  endfunction

  always @(negedge clk) begin
    if (!rst_ni || (u_scoreboard.sup_reset_seen && !ladder_sup_last)) begin
      cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder_ref, RECOVERY_WINDOW_RESET);
      cv_ref_pkg::cv_ref_dpi_ladder_reset(ladder_ref, 32'(LANES'('1)));
      ladder_enabled = '1;
      ladder_rejoin = '0;
      ladder_left = '0;
`ifndef CV_TB_GLS
    end else if (u_dut.u_watchdog.u_cv_watchdog_sva.event_valid != '0) begin
      logic halted_before;

      // Two lanes struck in one cycle in DMR both show a record, and the model stops at the first
      halted_before = cv_ref_pkg::cv_ref_dpi_ladder_halted(ladder_ref) != 0;
      for (int lane = 0; lane < LANES; lane++) begin
        event_t record;
        int outcome;
        int unsigned rung;
        record = u_dut.u_watchdog.u_cv_watchdog_sva.event_rec[lane];
        if (u_dut.u_watchdog.u_cv_watchdog_sva.event_valid[lane] && record.kind == EVT_STRIKE) begin
          void'(cv_ref_pkg::cv_ref_dpi_ladder_strike(ladder_ref, lane, 32'(record.syndrome[3:0]),
                                                     longint'(cycle), outcome, rung));
          ladder_strikes++;
          u_scoreboard.strike_record(lane, 32'(record.syndrome[3:0]));
          if (outcome == cv_ref_pkg::LADDER_OPENED && rung == 3) u_scoreboard.strike_retire(lane);
          if (cv_ref_pkg::cv_ref_dpi_ladder_halted(ladder_ref) != 0) u_scoreboard.strike_stopped();
          if (outcome == cv_ref_pkg::LADDER_IGNORED &&
              !(cv_ref_pkg::cv_ref_dpi_ladder_halted(ladder_ref) != 0 && !halted_before)) begin
            expect_true($sformatf("lane %0d struck while the ladder model takes no strike", lane),
                        1'b0);
          end else if (outcome != cv_ref_pkg::LADDER_IGNORED) begin
            expect_equal($sformatf("lane %0d strike opens an episode as the ladder model", lane),
                         64'(record.syndrome[STRIKE_OPENED_BIT]),
                         64'(outcome == cv_ref_pkg::LADDER_OPENED));
            expect_equal($sformatf("lane %0d strike rung against the ladder model", lane),
                         64'(record.addr[1:0]), 64'(rung));
          end
        end
      end
`endif
    end
    ladder_sup_last = u_scoreboard.sup_reset_seen;
  end

  final $display("INFO ladder model strikes=%0d", ladder_strikes);

  // The APB master drives at the negative edge, so writes are taken where they complete
  always @(posedge clk) begin
    if (rst_ni && psel_i && penable_i && pready_o && pwrite_i && !pslverr_o) begin
      if (paddr_i == REG_RECOVERY_WINDOW)
        cv_ref_pkg::cv_ref_dpi_ladder_set_window(ladder_ref, pwdata_i);
      if (paddr_i == REG_CTRL) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (ladder_enabled[lane] && !pwdata_i[lane]) begin
            cv_ref_pkg::cv_ref_dpi_ladder_disable(ladder_ref, lane);
            ladder_rejoin[lane] = 1'b0;
          end
          if (!ladder_enabled[lane] && pwdata_i[lane]) ladder_rejoin[lane] = 1'b1;
        end
        ladder_enabled = pwdata_i[LANES-1:0];
      end
    end
  end

  // MISSED HALT STEP
  // A lane of the sequence that was outside reset when halt rose and has not reported halted
  // HALT_STEP_CYCLES later has missed the halt step. Whether the watchdog strikes it is known only
  // at the restart, because a rollback under HOLD does not wait for halted flags.
  logic [LANES-1:0] step_halted;  // reported halted since the sequence opened
  logic [LANES-1:0] step_reset_at_halt;
  logic step_halt_judged;

  always @(negedge clk) begin
    if (!rst_ni || !seq_open) begin
      step_halted = '0;
      step_reset_at_halt = lane_reset_o;
      step_halt_judged = 1'b0;
    end else begin
      step_halted = step_halted | lane_halted_i;
      if (!step_halt_judged && cycle >= seq_halt + HALT_STEP_CYCLES) begin
        logic [LANES-1:0] missing;
        step_halt_judged = 1'b1;
        missing = seq_active & ~step_halted & ~step_reset_at_halt & ~seq_reset & ~lanetime_leaving;
        if (missing != seq_active) begin
          for (int lane = 0; lane < LANES; lane++)
            if (missing[lane])
              u_scoreboard.strike_expect(lane, STRIKE_CAUSE_STEP, cv_ref_pkg::STRIKE_STEP_BEFORE,
                                         cv_ref_pkg::STRIKE_STEP_AFTER, 1'b1, "halt step missed");
        end
      end
    end
  end

  // WATCHDOG LANE RESET
  // A rung-2 episode that the ladder model holds open when the halt of a checkpoint rises is a
  // lane reset that the watchdog asked for while the lanes ran. The lane leaves the vote at that
  // halt, so the lane-time checker and the model leave it out from there, as the ladder tests do
  // for the lane resets they provoke. A rollback resets every lane and keeps the vote mask.
  logic watchdog_halt_last;

  always @(negedge clk) begin
    logic halted;
    int unsigned ladder_status;
    halted = (lane_halt_o & vote_mask) != '0;
    if (!rst_ni) begin
      watchdog_leaving = '0;
`ifndef CV_TB_GLS
    end else if (watchdog_follow && halted && !watchdog_halt_last && !seq_open &&
                 (lane_reset_o & vote_mask) == '0 &&
                 u_dut.u_sequencer.control_q.state == cv_seq_pkg::SEQ_HALT) begin
      ladder_status = cv_ref_pkg::cv_ref_dpi_ladder_status(ladder_ref, longint'(cycle));
      for (int lane = 0; lane < LANES; lane++) begin
        if (vote_mask[lane] && ladder_status[8+lane] && ladder_status[2*lane+:2] == 2'd2) begin
          $display("INFO cycle=%0d lane %0d leaves the vote at the halt for its watchdog lane reset",
                   cycle, lane);
          watchdog_leaving[lane] = 1'b1;
          lanetime_leaving[lane] = 1'b1;
          cv_ref_pkg::cv_ref_dpi_recovery_reset(u_scoreboard.model, lane, longint'(cycle));
        end
      end
`endif
    end
    watchdog_halt_last = halted;
  end

  // DEVICE WRITE ORDER
  // Every device beat carries its serial, which grows in program order, so the egress must show
  // serials in increasing order. W beats are matched with AW addresses in order.
  localparam int unsigned DEV_BYTES = 64 * 1024;

  logic [AXI_ADDR_W-1:0] order_aw[$];
  logic [AXI_LEN_W-1:0] order_len[$];
  logic [AXI_DATA_W+AXI_STRB_W:0] order_w[$];
  int unsigned order_beat;
  int unsigned order_last_serial;
  int unsigned order_errors;

  always @(posedge clk) begin
    if (!rst_ni) begin
      order_aw.delete();
      order_len.delete();
      order_w.delete();
      order_beat = 0;
    end else begin
      if (m_awvalid_o && m_awready_i) begin
        order_aw.push_back(m_awaddr_o);
        order_len.push_back(m_awlen_o);
      end
      if (m_wvalid_o && m_wready_i) order_w.push_back({m_wdata_o, m_wstrb_o, m_wlast_o});
      while (order_aw.size() != 0 && order_w.size() != 0) begin
        logic [AXI_DATA_W+AXI_STRB_W:0] beat;
        logic [AXI_ADDR_W-1:0] at;
        logic [AXI_DATA_W-1:0] data;
        logic [AXI_STRB_W-1:0] strb;
        int first;
        beat = order_w.pop_front();
        data = beat[AXI_STRB_W+1+:AXI_DATA_W];
        strb = beat[1+:AXI_STRB_W];
        at = order_aw[0] + AXI_ADDR_W'(order_beat * 16);
        if (strb != '0 && at >= DEV_BASE && at < DEV_BASE + AXI_ADDR_W'(DEV_BYTES)) begin
          int unsigned serial;
          first = 0;
          while (first < AXI_STRB_W && !strb[first]) first++;
          serial = data[first*8+:32];
          if (serial <= order_last_serial) begin
            order_errors++;
            expect_true($sformatf("device write serial %0d after %0d at %h", serial,
                                  order_last_serial, at), 1'b0);
          end
          order_last_serial = serial;
        end
        order_beat++;
        if (beat[0] || order_beat > int'(order_len[0])) begin
          void'(order_aw.pop_front());
          void'(order_len.pop_front());
          order_beat = 0;
        end
      end
    end
  end

  // LANE DIVERGENCE
  // The request ports of the lanes in the vote mask are compared at equal lane-relative cycles.
  // The first cycle in which one differs is where an upset becomes visible at the ports.
  localparam int unsigned PORT_SIGNATURE_W = 3 + 2 * (AXI_ID_W + AXI_ADDR_W + AXI_LEN_W) +
      AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned SIGNATURE_DEPTH = 8;

  logic [PORT_SIGNATURE_W-1:0] port_signature[LANES][SIGNATURE_DEPTH];
  int unsigned port_signature_at[LANES][SIGNATURE_DEPTH];
  logic divergence_on;
  int unsigned divergence_at;  // lane-relative, 0 until seen
  logic [LANES-1:0] divergence_lanes;

  always @(posedge clk) begin
    if (rst_ni && divergence_on && (lane_reset_o & vote_mask) == '0) begin
      int unsigned skew;
      int unsigned compare_at;
      int reference;
      skew = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned at;
        if (!vote_mask[lane]) continue;
        if (active_offsets[lane] > skew) skew = active_offsets[lane];
        at = cycle - active_offsets[lane];
        port_signature[lane][at%SIGNATURE_DEPTH] = {
          lane_awvalid_i[lane], lane_wvalid_i[lane], lane_arvalid_i[lane],
          lane_awvalid_i[lane] ? {lane_awid_i[lane], lane_awaddr_i[lane], lane_awlen_i[lane]} : '0,
          lane_arvalid_i[lane] ? {lane_arid_i[lane], lane_araddr_i[lane], lane_arlen_i[lane]} : '0,
          lane_wvalid_i[lane] ? {lane_wdata_i[lane], lane_wstrb_i[lane], lane_wlast_i[lane]} : '0
        };
        port_signature_at[lane][at%SIGNATURE_DEPTH] = at;
      end
      compare_at = cycle - skew;
      reference = lowest_lane(vote_mask);
      if (divergence_at == 0 && port_signature_at[reference][compare_at%SIGNATURE_DEPTH] == compare_at) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (vote_mask[lane] && lane != reference &&
              port_signature_at[lane][compare_at%SIGNATURE_DEPTH] == compare_at &&
              port_signature[lane][compare_at%SIGNATURE_DEPTH] !=
              port_signature[reference][compare_at%SIGNATURE_DEPTH]) begin
            divergence_at = compare_at;
            divergence_lanes = (LANES'(1) << lane) | (LANES'(1) << reference);
          end
        end
      end
    end
  end

  // CYCLE TRACE
  int unsigned trace_from;
  int unsigned trace_to;

  initial begin
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
  end

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display("TRACE %0d rst=%b sup=%b fault=%b halt=%b reset=%b awr=%b wr=%b arr=%b | AW %b%b %h %h | W %b%b %h %b | AR %b%b %h %h | B %b%b %h | R %b%b %h",
               cycle, rst_ni, sup_reset_req_i, sup_fault_o, lane_halt_o, lane_reset_o, lane_awready_o,
               lane_wready_o, lane_arready_o, m_awvalid_o, m_awready_i, m_awid_o, m_awaddr_o,
               m_wvalid_o, m_wready_i, m_wstrb_o, m_wlast_o, m_arvalid_o, m_arready_i, m_arid_o,
               m_araddr_o, m_bvalid_i, m_bready_o, m_bid_i, m_rvalid_i, m_rready_o, m_rid_i);
    end
  end

  // TEST HELPERS
  logic apb_error;
  logic [APB_DATA_W-1:0] apb_data;

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic slverr_expected = 1'b0);
    u_apb.write(addr, data, apb_error);
    expect_equal($sformatf("PSLVERR on write of %03h", addr), 64'(apb_error),
                 64'(slverr_expected));
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr,
                          output logic [APB_DATA_W-1:0] data);
    u_apb.read(addr, data, apb_error);
    expect_equal($sformatf("PSLVERR on read of %03h", addr), 64'(apb_error), 64'(0));
  endtask

  task automatic reg_expect(input string what, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] data;
    reg_read(addr, data);
    expect_equal(what, 64'(data), 64'(expected));
  endtask

  function automatic int unsigned skew_of(input logic [5:0] offsets, input logic [2:0] mask);
    int unsigned skew;
    skew = 0;
    for (int lane = 0; lane < LANES; lane++)
      if (mask[lane] && offsets[lane*2+:2] > skew) skew = offsets[lane*2+:2];
    return skew;
  endfunction

  task automatic power_on_reset(input int unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  // Offsets are taken at the restart that follows a reset, so they are written before the
  // SRAM fill ends.
  task automatic configure_after_reset();
    repeat (8) @(negedge clk);
    reg_expect("ID register", REG_ID, ID_VALUE);
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    for (int lane = 0; lane < LANES; lane++) offset_of[lane] = lane_offset[lane*2+:2];
  endtask

  task automatic wait_running(input logic [2:0] mask);
    logic [APB_DATA_W-1:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (64) @(negedge clk);
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[STATUS_RUNNING_BIT] && polls < 2000);
    expect_true("lanes running after reset", status[STATUS_RUNNING_BIT]);
    expect_true("SRAM ready after reset", status[STATUS_SRAM_READY_BIT]);
    expect_equal("STATUS vote mask", 64'(status[STATUS_ACTIVE_LSB+:3]), 64'(mask));
    expect_equal("STATUS skew", 64'(status[STATUS_SKEW_LSB+:2]), 64'(skew_of(lane_offset, mask)));
    expect_equal("two-rail fault indication healthy", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  task automatic wait_done(input logic [2:0] mask, input int unsigned drain);
    wait ((lane_done & mask) == mask);
    repeat (drain) @(negedge clk);
  endtask

  // No voting fault, no upset named, no hold and a healthy fault indication.
  task automatic expect_clean_counters();
    reg_expect("CNT_ODD_LANE0", REG_CNT_ODD_LANE0, 0);
    reg_expect("CNT_ODD_LANE1", REG_CNT_ODD_LANE1, 0);
    reg_expect("CNT_ODD_LANE2", REG_CNT_ODD_LANE2, 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    reg_expect("CNT_LANE_RSP", REG_CNT_LANE_RSP, 0);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

  // Every device write acknowledged to a checked lane arrived exactly once.
  task automatic expect_single_release();
    int reference;
    int unsigned missing;
    int unsigned acked;
    reference = -1;
    for (int lane = LANES - 1; lane >= 0; lane--) if (checked_lanes[lane]) reference = lane;
    missing = 0;
    case (reference)
      0: begin
        acked = g_lane[0].u_core.acked_serial.num();
        foreach (g_lane[0].u_core.acked_serial[serial])
          if (!u_fabric.serial_seen.exists(serial)) missing++;
      end
      1: begin
        acked = g_lane[1].u_core.acked_serial.num();
        foreach (g_lane[1].u_core.acked_serial[serial])
          if (!u_fabric.serial_seen.exists(serial)) missing++;
      end
      default: begin
        acked = g_lane[2].u_core.acked_serial.num();
        foreach (g_lane[2].u_core.acked_serial[serial])
          if (!u_fabric.serial_seen.exists(serial)) missing++;
      end
    endcase
    expect_equal("device writes acknowledged but lost", 64'(missing), 0);
    // The lanes run again from the commit after a rollback and issue the discarded writes anew
    // with the same serials, so a discarded serial may land only once it has been acknowledged
    // again.
    missing = 0;
    case (reference)
      0: foreach (g_lane[0].u_core.discarded_serial[serial])
          if (u_fabric.serial_seen.exists(serial) && !g_lane[0].u_core.acked_serial.exists(serial))
            missing++;
      1: foreach (g_lane[1].u_core.discarded_serial[serial])
          if (u_fabric.serial_seen.exists(serial) && !g_lane[1].u_core.acked_serial.exists(serial))
            missing++;
      default: foreach (g_lane[2].u_core.discarded_serial[serial])
          if (u_fabric.serial_seen.exists(serial) && !g_lane[2].u_core.acked_serial.exists(serial))
            missing++;
    endcase
    expect_equal("device writes discarded by a rollback that reached the device", 64'(missing), 0);
    expect_true("device writes were acknowledged", profile == PROFILE_SCRIPT || acked != 0);
  endtask

  // LANE BOOKKEEPING
  function automatic int unsigned lane_errors(input int lane);
    case (lane)
      0: return g_lane[0].u_core.errors;
      1: return g_lane[1].u_core.errors;
      default: return g_lane[2].u_core.errors;
    endcase
  endfunction

  function automatic int unsigned lane_checks(input int lane);
    case (lane)
      0: return g_lane[0].u_core.checks;
      1: return g_lane[1].u_core.checks;
      default: return g_lane[2].u_core.checks;
    endcase
  endfunction

  function automatic int unsigned lane_strays(input int lane);
    case (lane)
      0: return g_lane[0].u_core.stray_responses;
      1: return g_lane[1].u_core.stray_responses;
      default: return g_lane[2].u_core.stray_responses;
    endcase
  endfunction

  function automatic int unsigned lane_slverrs(input int lane);
    case (lane)
      0: return g_lane[0].u_core.slverr_reads + g_lane[0].u_core.slverr_writes;
      1: return g_lane[1].u_core.slverr_reads + g_lane[1].u_core.slverr_writes;
      default: return g_lane[2].u_core.slverr_reads + g_lane[2].u_core.slverr_writes;
    endcase
  endfunction

  // Lanes that run the same program must agree on what they saw.
  task automatic expect_lanes_agree();
    for (int lane = 1; lane < LANES; lane++) begin
      if (checked_lanes[0] && checked_lanes[lane]) begin
        expect_equal($sformatf("lane %0d retired count against lane 0", lane),
                     64'(lane_heartbeat_i[lane]), 64'(lane_heartbeat_i[0]));
      end
    end
  endtask

  // BEAT UPSETS IN ONE LANE
  task automatic upset_beat(input int lane, input int unsigned kind, input channel_e channel,
                            input int unsigned start, input logic [AXI_DATA_W-1:0] mask);
    case (lane)
      0: g_lane[0].u_upset.beat_upset(kind, channel, start, mask);
      1: g_lane[1].u_upset.beat_upset(kind, channel, start, mask);
      default: g_lane[2].u_upset.beat_upset(kind, channel, start, mask);
    endcase
  endtask

  function automatic int unsigned upsets_fired(input int lane);
    case (lane)
      0: return g_lane[0].u_upset.fired;
      1: return g_lane[1].u_upset.fired;
      default: return g_lane[2].u_upset.fired;
    endcase
  endfunction

  function automatic logic [APB_ADDR_W-1:0] odd_counter(input int lane);
    return REG_CNT_ODD_LANE0 + APB_ADDR_W'(lane * 4);
  endfunction

  // A single upset in one lane is outvoted and named, and the other lanes finish their program.
  task automatic expect_masked(input int lane, input logic exactly_one);
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] info;
    expect_equal("upset applied", 64'(upsets_fired(lane)), 1);
    reg_read(odd_counter(lane), count);
    if (exactly_one) expect_equal($sformatf("CNT_ODD_LANE%0d", lane), 64'(count), 1);
    else expect_true($sformatf("CNT_ODD_LANE%0d counts the upset lane", lane), count != 0);
    for (int other = 0; other < LANES; other++)
      if (other != lane) reg_expect($sformatf("CNT_ODD_LANE%0d", other), odd_counter(other), 0);
    reg_expect("CNT_NO_MAJORITY", REG_CNT_NO_MAJORITY, 0);
    reg_read(REG_IRQ_STATUS, info);
    expect_true("IRQ_STATUS ODD_LANE set", info[IRQ_ODD_LANE]);
    expect_true("IRQ_STATUS recovery event set", info[IRQ_RECOVERY]);

    // The odd vote asks for a resync of the odd lane, after which the lanes run in lockstep
    reg_read(REG_CNT_RESYNC, count);
    expect_true("CNT_RESYNC counts the resync of the odd lane", count != 0);
    reg_expect("CNT_ROLLBACK", REG_CNT_ROLLBACK, 0);
    expect_true("a commit after the boot checkpoint", seq_commits >= 2);
    expect_equal("rollbacks seen at the lane ports", 64'(seq_rollbacks), 0);
    expect_lockstep(3'b111);
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_HEALTHY));
  endtask

`ifndef CV_TB_GLS
  // SRAM ROW UPSETS
  // Physical bit 4b + k of a row is bit b of codeword k, so one flip lands in one codeword.
  // The row is changed in place and the scoreboard is told, so the model knows the error
  // pattern of every codeword.
  function automatic int unsigned sram_phys_bit(input logic [AXI_ADDR_W-1:0] addr,
                                                input int unsigned code_bit);
    logic [AXI_ADDR_W-1:0] offset;
    offset = addr - SRAM_BASE;
    return code_bit * ROW_WORDS + int'(offset[5:4]);
  endfunction

  function automatic logic sram_bit(input logic [AXI_ADDR_W-1:0] addr,
                                    input int unsigned code_bit);
    logic [AXI_ADDR_W-1:0] offset;
    int unsigned row;
    int unsigned phys;
    offset = addr - SRAM_BASE;
    row = int'(offset >> ROW_SEL_LSB);
    phys = sram_phys_bit(addr, code_bit);
    case (offset[ROW_SEL_LSB-1:BANK_SEL_LSB])
      3'd0: return u_dut.u_sram_ctrl.g_bank[0].u_bank.u_ram.mem[row][phys];
      3'd1: return u_dut.u_sram_ctrl.g_bank[1].u_bank.u_ram.mem[row][phys];
      3'd2: return u_dut.u_sram_ctrl.g_bank[2].u_bank.u_ram.mem[row][phys];
      3'd3: return u_dut.u_sram_ctrl.g_bank[3].u_bank.u_ram.mem[row][phys];
      3'd4: return u_dut.u_sram_ctrl.g_bank[4].u_bank.u_ram.mem[row][phys];
      3'd5: return u_dut.u_sram_ctrl.g_bank[5].u_bank.u_ram.mem[row][phys];
      3'd6: return u_dut.u_sram_ctrl.g_bank[6].u_bank.u_ram.mem[row][phys];
      default: return u_dut.u_sram_ctrl.g_bank[7].u_bank.u_ram.mem[row][phys];
    endcase
  endfunction

  task automatic sram_flip(input logic [AXI_ADDR_W-1:0] addr, input int unsigned code_bit);
    logic [AXI_ADDR_W-1:0] offset;
    int unsigned row;
    int unsigned phys;
    logic flipped;
    offset = addr - SRAM_BASE;
    row = int'(offset >> ROW_SEL_LSB);
    phys = sram_phys_bit(addr, code_bit);
    flipped = !sram_bit(addr, code_bit);
    case (offset[ROW_SEL_LSB-1:BANK_SEL_LSB])
      3'd0: u_dut.u_sram_ctrl.g_bank[0].u_bank.u_ram.mem[row][phys] = flipped;
      3'd1: u_dut.u_sram_ctrl.g_bank[1].u_bank.u_ram.mem[row][phys] = flipped;
      3'd2: u_dut.u_sram_ctrl.g_bank[2].u_bank.u_ram.mem[row][phys] = flipped;
      3'd3: u_dut.u_sram_ctrl.g_bank[3].u_bank.u_ram.mem[row][phys] = flipped;
      3'd4: u_dut.u_sram_ctrl.g_bank[4].u_bank.u_ram.mem[row][phys] = flipped;
      3'd5: u_dut.u_sram_ctrl.g_bank[5].u_bank.u_ram.mem[row][phys] = flipped;
      3'd6: u_dut.u_sram_ctrl.g_bank[6].u_bank.u_ram.mem[row][phys] = flipped;
      default: u_dut.u_sram_ctrl.g_bank[7].u_bank.u_ram.mem[row][phys] = flipped;
    endcase
    expect_equal($sformatf("SRAM bit %0d of codeword at %h flipped", code_bit, addr),
                 64'(sram_bit(addr, code_bit)), 64'(flipped));
    u_scoreboard.sram_upset(64'(offset), phys);
  endtask

`endif

  // Hamming position of data bit j: the j-th position from 3 on that is not a power of two
  function automatic int unsigned data_position(input int unsigned data_bit);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    forever begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (count == data_bit) return position;
        count++;
      end
    end
  endfunction

  // SELF-PROTECTION UPSETS
  // The output stage of one rst_ni synchronizer copy is found by watching which stage rises
  // last after rst_ni, so no assumption is made about the stage order.
  logic [3:0] sync_stages_q;
  int sync_output_bit;
  int unsigned lane_reset_rises;

  initial sync_output_bit = -1;

  always @(posedge clk) begin
`ifndef CV_TB_GLS
    logic [3:0] stages;
    stages = u_dut.u_reset_ctrl.g_copy[1].u_sync.stage_q;
    if (rst_ni && stages != sync_stages_q && $countones(stages ^ sync_stages_q) == 1)
      for (int stage = 0; stage < 4; stage++)
        if (stages[stage] != sync_stages_q[stage]) sync_output_bit <= stage;
    sync_stages_q <= stages;
`endif
    if (rst_ni && (lane_reset_o & ~reset_last) != '0) lane_reset_rises <= lane_reset_rises + 1;
    reset_last <= lane_reset_o;
  end

  // RESET EXIT
  // Lane 0's reset falls 16 cycles after either reset ends, at the reset value of its offset
  // (0), so its fall gives the first cycle after the reset. The settle times are the cycles from
  // the release of rst_ni or of the supervisor request to that cycle.
  int unsigned por_release;  // first cycle with rst_ni high
  int unsigned sup_release;  // first cycle with the request low again
  int unsigned reset_exit;  // first cycle after the last reset
  int unsigned por_exit;  // first cycle after the last power-on reset
  int unsigned por_settle;
  int unsigned sup_settle;
  logic reset_exit_por;
  logic reset_exit_open;
  logic rst_seen;
  logic sup_seen;
  logic lane0_reset_seen;
  int unsigned apb_setup_cycle;
  int unsigned apb_done_cycle;

  initial begin
    por_release = 0;
    sup_release = 0;
    reset_exit = 0;
    por_exit = 0;
    por_settle = 0;
    sup_settle = 0;
    reset_exit_por = 1'b0;
    reset_exit_open = 1'b0;
    rst_seen = 1'b0;
    sup_seen = 1'b0;
    lane0_reset_seen = 1'b0;
    apb_setup_cycle = 0;
    apb_done_cycle = 0;
  end

  always @(posedge clk) begin
    if (rst_ni && !rst_seen) begin
      por_release <= cycle;
      reset_exit_por <= 1'b1;
      reset_exit_open <= 1'b1;
    end else if (rst_ni && !sup_reset_req_i && sup_seen) begin
      sup_release <= cycle;
      reset_exit_por <= 1'b0;
      reset_exit_open <= 1'b1;
    end else if (rst_ni && reset_exit_open && lane0_reset_seen && !lane_reset_o[0]) begin
      reset_exit <= cycle - LANE_RESET_CYCLES;
      if (reset_exit_por) begin
        por_exit <= cycle - LANE_RESET_CYCLES;
        por_settle <= cycle - LANE_RESET_CYCLES - por_release;
      end else begin
        sup_settle <= cycle - LANE_RESET_CYCLES - sup_release;
      end
      reset_exit_open <= 1'b0;
    end
    rst_seen <= rst_ni;
    sup_seen <= sup_reset_req_i;
    lane0_reset_seen <= lane_reset_o[0];
    if (psel_i && !penable_i) apb_setup_cycle <= cycle;
    if (psel_i && penable_i && pready_o) apb_done_cycle <= cycle;
  end

  // The reset under test is applied with the settle time of an earlier reset of the same kind in
  // hand, so the setup phase of one APB read falls in the first cycle after the reset. The read
  // must complete in the next cycle, and lane 0's reset confirms afterwards which cycle was the
  // first. After rst_ni, RREADY must also rise exactly in that cycle.
  task automatic access_after_reset(input logic power_on, input int unsigned length,
                                    input logic [APB_ADDR_W-1:0] addr,
                                    output logic [APB_DATA_W-1:0] data, output logic slverr);
    int unsigned settle;
    int unsigned first;
    int unsigned timeouts;
    logic rready_before;
    logic rready_first;
    settle = power_on ? por_settle : sup_settle;
    $display("INFO %s reset ends %0d cycles after its release", power_on ? "power-on" : "supervisor",
             settle);
    expect_true($sformatf("%s settle time known from an earlier reset (%0d)",
                          power_on ? "power-on" : "supervisor", settle), settle >= 2);
    timeouts = u_apb.timeouts;
    @(negedge clk);
    if (power_on) begin
      rst_ni = 1'b0;
    end else begin
      seq_reset_pending = 1'b1;
      sup_reset_req_i = 1'b1;
    end
    repeat (length) @(negedge clk);
    if (power_on) begin
      for (int lane = 0; lane < LANES; lane++) irq_due[lane].delete();
      g_lane[0].u_core.forget_sram();
      g_lane[1].u_core.forget_sram();
      g_lane[2].u_core.forget_sram();
      rst_ni = 1'b1;
    end else begin
      sup_reset_req_i = 1'b0;
    end
    first = cycle + settle;
    while (cycle + 1 < first) @(negedge clk);
    rready_before = m_rready_o;
    rready_first = 1'b0;
    fork
      u_apb.read(addr, data, slverr);
      begin
        @(negedge clk);
        rready_first = m_rready_o;
      end
    join
    while (reset_exit_open && cycle < first + 200) @(negedge clk);
    expect_equal("first cycle after the reset, from lane 0's reset", 64'(reset_exit), 64'(first));
    expect_equal("APB setup phase in the first cycle after the reset", 64'(apb_setup_cycle),
                 64'(first));
    expect_equal("APB access completes in the next cycle", 64'(apb_done_cycle), 64'(first + 1));
    expect_equal("APB access served without a wait", 64'(u_apb.timeouts), 64'(timeouts));
    if (power_on) begin
      expect_true("m_rready_o low in the last cycle of rst_ni", !rready_before);
      expect_true("m_rready_o high in the first cycle after rst_ni", rready_first);
    end
  endtask

  // A supervisor reset while the lanes run, followed by the restart, measures its settle time.
  task automatic measure_supervisor_settle();
    lanetime_enable = 1'b0;
    supervisor_reset(12);

    // The monitor takes the release at the next edge
    @(negedge clk);
    expect_true("supervisor request release seen", reset_exit_open);
    while (reset_exit_open && cycle < sup_release + 200) @(negedge clk);
    expect_true("supervisor reset exit seen", !reset_exit_open);
    $display("INFO supervisor reset ends %0d cycles after the request falls", sup_settle);
    repeat (40) @(negedge clk);
    lanetime_enable = 1'b1;
    restart_checked = 1'b0;
    reg_write(REG_LANE_OFFSET, 32'(lane_offset));
    wait_running(3'b111);
  endtask

  // COMMON TEST STEPS
  task automatic start_system(input logic [2:0] mask);
    power_on_reset(10);
    configure_after_reset();
    wait_running(mask);
  endtask

  task automatic finish_traffic(input logic [2:0] mask);
    wait_done(mask, 200);
    expect_single_release();
    expect_lanes_agree();
  endtask

  // RECOVERY STEPS
  task automatic request_sequence(input int unsigned command_bit);
    reg_write(REG_SEQ_CMD, APB_DATA_W'(1) << command_bit);
  endtask

  // Printed when a wait for the sequencer runs out, to show where it stopped
  task automatic show_sequencer();
    logic [APB_DATA_W-1:0] seq_status;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] irq;
    u_apb.read(REG_SEQ_STATUS, seq_status, apb_error);
    u_apb.read(REG_STATUS, status, apb_error);
    u_apb.read(REG_LAST_EVENT_INFO, info, apb_error);
    u_apb.read(REG_IRQ_STATUS, irq, apb_error);
    $display("INFO cycle=%0d SEQ_STATUS=%h STATUS=%h LAST_EVENT_INFO=%h IRQ_STATUS=%h halt=%b reset=%b halted=%b",
             cycle, seq_status, status, info, irq, lane_halt_o, lane_reset_o, lane_halted_i);
  endtask

  task automatic wait_sequences(input int unsigned count, input int unsigned limit);
    int unsigned target;
    int unsigned start;
    target = seq_closed + count;
    start = cycle;
    while (seq_closed < target && cycle < start + limit) @(negedge clk);
    expect_true($sformatf("%0d sequence(s) ended within %0d cycles", count, limit),
                seq_closed >= target);
    if (seq_closed < target) show_sequencer();
  endtask

  // Waits for the first state-port request of one kind inside an open sequence.
  task automatic wait_state_request(input state_op_e op, input int unsigned limit);
    int unsigned start;
    logic seen;
    start = cycle;
    seen  = 1'b0;
    while (!seen && cycle < start + limit) begin
      @(negedge clk);
      for (int lane = 0; lane < LANES; lane++)
        if (seq_open && ((op == STATE_FLUSH && seq_flushes[lane] != 0) ||
                         (op == STATE_READ && seq_reads[lane] != 0) ||
                         (op == STATE_WRITE && seq_writes[lane] != 0)))
          seen = 1'b1;
    end
    expect_true($sformatf("state-port %s request within %0d cycles", op.name(), limit), seen);
  endtask

  task automatic wait_phase(input seq_phase_e phase, input int unsigned limit);
    logic [APB_DATA_W-1:0] value;
    int unsigned start;
    start = cycle;
    do begin
      repeat (4) @(negedge clk);
      reg_read(REG_SEQ_STATUS, value);
    end while (value[SEQ_STATUS_PHASE_LSB+:4] != phase && cycle < start + limit);
    expect_equal($sformatf("SEQ_STATUS phase %s reached", phase.name()),
                 64'(value[SEQ_STATUS_PHASE_LSB+:4]), 64'(phase));
    if (value[SEQ_STATUS_PHASE_LSB+:4] != phase) show_sequencer();
  endtask

  function automatic logic [STATE_DATA_W-1:0] lane_state_word(input int lane,
                                                             input int unsigned index);
    case (lane)
      0: return g_lane[0].u_core.state_read(STATE_INDEX_W'(index));
      1: return g_lane[1].u_core.state_read(STATE_INDEX_W'(index));
      default: return g_lane[2].u_core.state_read(STATE_INDEX_W'(index));
    endcase
  endfunction

  // A state upset in one lane model, applied between two clock edges
  task automatic flip_state_word(input int lane, input int unsigned index,
                                 input logic [STATE_DATA_W-1:0] mask);
    @(negedge clk);
    case (lane)
      0: g_lane[0].u_core.state_write(STATE_INDEX_W'(index), lane_state_word(0, index) ^ mask);
      1: g_lane[1].u_core.state_write(STATE_INDEX_W'(index), lane_state_word(1, index) ^ mask);
      default: g_lane[2].u_core.state_write(STATE_INDEX_W'(index), lane_state_word(2, index) ^ mask);
    endcase
  endtask

  // Every state word agrees across the lanes of the mask.
  task automatic expect_lockstep(input logic [2:0] mask);
    int reference;
    int unsigned differing;
    reference = lowest_lane(mask);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!mask[lane] || lane == reference) continue;
      differing = 0;
      for (int index = 0; index < STATE_WORDS; index++)
        if (lane_state_word(lane, index) != lane_state_word(reference, index)) differing++;
      expect_equal($sformatf("lane %0d state words unlike lane %0d", lane, reference),
                   64'(differing), 0);
      expect_equal($sformatf("lane %0d retired count against lane %0d", lane, reference),
                   64'(lane_heartbeat_i[lane]), 64'(lane_heartbeat_i[reference]));
    end
  endtask

  // The full-reset request: both rails, the status bit and every lane of the mask halted.
  task automatic expect_full_reset_stop(input logic [2:0] mask);
    logic [APB_DATA_W-1:0] value;
    expect_equal("two-rail fault indication", 64'(sup_fault_o), 64'(RAIL_FAULT));
    reg_read(REG_STATUS, value);
    expect_true("STATUS full-reset request", value[STATUS_FULL_RESET_BIT]);
    expect_true("STATUS not running", !value[STATUS_RUNNING_BIT]);
    reg_read(REG_SEQ_STATUS, value);
    expect_equal("SEQ_STATUS phase stopped", 64'(value[SEQ_STATUS_PHASE_LSB+:4]),
                 64'(PHASE_STOPPED));
    reg_read(REG_IRQ_STATUS, value);
    expect_true("IRQ_STATUS full-reset request", value[IRQ_FULL_RESET]);
    expect_equal("lanes halted", 64'(lane_halt_o & mask), 64'(mask));
    repeat (200) @(negedge clk);
    expect_equal("lanes still halted", 64'(lane_halt_o & mask), 64'(mask));
  endtask

  // Supervisor request held long enough to be honored.
  task automatic supervisor_reset(input int unsigned cycles);
    @(negedge clk);
    seq_reset_pending = 1'b1;
    sup_reset_req_i = 1'b1;
    repeat (cycles) @(negedge clk);
    sup_reset_req_i = 1'b0;
  endtask

  // SCRIPTS
  task automatic script_op(input int unsigned index, input logic [3:0] kind,
                           input logic [AXI_ID_W-1:0] id, input logic [AXI_ADDR_W-1:0] addr,
                           input logic [AXI_LEN_W-1:0] len, input logic [AXI_SIZE_W-1:0] size,
                           input logic [15:0] imm);
    script_access(index, kind, id, addr, len, size, BURST_INCR, 1'b0, imm);
  endtask

  // An uncached access with its own burst kind, and exclusive when lock is set
  task automatic script_access(input int unsigned index, input logic [3:0] kind,
                               input logic [AXI_ID_W-1:0] id, input logic [AXI_ADDR_W-1:0] addr,
                               input logic [AXI_LEN_W-1:0] len, input logic [AXI_SIZE_W-1:0] size,
                               input axi_burst_e burst, input logic lock,
                               input logic [15:0] imm);
    for (int lane = 0; lane < LANES; lane++) begin
      case (lane)
        0: begin
          g_lane[0].u_core.script[index] = {kind, id, addr, len, size, burst, 12'h0, imm, lock};
          g_lane[0].u_core.script_length = index + 1;
        end
        1: begin
          g_lane[1].u_core.script[index] = g_lane[0].u_core.script[index];
          g_lane[1].u_core.script_length = index + 1;
        end
        default: begin
          g_lane[2].u_core.script[index] = g_lane[0].u_core.script[index];
          g_lane[2].u_core.script_length = index + 1;
        end
      endcase
    end
  endtask

  localparam logic [3:0] OP_LOAD = 4'd2;
  localparam logic [3:0] OP_STORE = 4'd3;
  localparam logic [3:0] OP_DEV_LOAD = 4'd4;
  localparam logic [3:0] OP_DEV_STORE = 4'd5;
  localparam logic [3:0] OP_DEV_BURST_RD = 4'd6;
  localparam logic [3:0] OP_DEV_BURST_WR = 4'd7;
  localparam logic [3:0] OP_NC_LOAD = 4'd8;
  localparam logic [3:0] OP_NC_STORE = 4'd9;
  localparam logic [3:0] OP_FENCE = 4'd10;
  localparam logic [3:0] OP_DELAY = 4'd11;

  // TESTS
  // The gate-level bench takes the traffic and interrupt areas only, without the tests that read
  // or write RTL internals.
`ifdef CV_TB_GLS
  `include "cv_tests_traffic.svh"
  `include "cv_tests_irq.svh"
`else
  `include "cv_tests_traffic.svh"
  `include "cv_tests_upset.svh"
  `include "cv_tests_irq.svh"
  `include "cv_tests_reset.svh"
  `include "cv_tests_sram.svh"
  `include "cv_tests_recovery.svh"
  `include "cv_tests_ladder.svh"
  `include "cv_tests_sequence.svh"
  `include "cv_tests_classify.svh"
  `include "cv_tests_evlog.svh"
  `include "cv_tests_mixed.svh"
`endif

  // STIMULUS DEFAULTS AND TEST TABLE
  // Every test area looks up the test name in a process of its own. Verilator inlines a task into
  // each process that calls it, and a single process that held every test took a quarter of an
  // hour to build.
  localparam int unsigned TEST_AREAS = 11;

  // A build defined with CV_TB_ONLY holds only the areas it also defines as CV_TB_AREA_<NAME>:
  // the mutant runs and the 32 KiB list need one area, and most of the build is test code.
`ifndef CV_TB_ONLY
`define CV_TB_AREA_TRAFFIC
`define CV_TB_AREA_UPSET
`define CV_TB_AREA_IRQ
`define CV_TB_AREA_RESET
`define CV_TB_AREA_SRAM
`define CV_TB_AREA_RECOVERY
`define CV_TB_AREA_LADDER
`define CV_TB_AREA_CLASSIFY
`define CV_TB_AREA_MIXED
`define CV_TB_AREA_EVLOG
`define CV_TB_AREA_SEQUENCE
`endif

  logic test_start = 1'b0;  // static, so no area starts before the main process
  logic [TEST_AREAS-1:0] area_found;
  logic [TEST_AREAS-1:0] area_done;

  task automatic run_test();
    lane_offset = 6'h24;
    area_found = '0;
    area_done = '0;
    test_start = 1'b1;
    wait (&area_done);
    if (area_found == '0) expect_true($sformatf("unknown test %s", test_name), 1'b0);
  endtask

  initial begin : g_area_traffic
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_TRAFFIC
    run_traffic_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[0] = found;
    area_done[0] = 1'b1;
  end

  initial begin : g_area_upset
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_UPSET
    run_upset_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[1] = found;
    area_done[1] = 1'b1;
  end

  initial begin : g_area_irq
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_IRQ
    run_irq_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[2] = found;
    area_done[2] = 1'b1;
  end

  initial begin : g_area_reset
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_RESET
    run_reset_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[3] = found;
    area_done[3] = 1'b1;
  end

  initial begin : g_area_sram
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_SRAM
    run_sram_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[4] = found;
    area_done[4] = 1'b1;
  end

  initial begin : g_area_recovery
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_RECOVERY
    run_recovery_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[5] = found;
    area_done[5] = 1'b1;
  end

  initial begin : g_area_ladder
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_LADDER
    run_ladder_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[6] = found;
    area_done[6] = 1'b1;
  end

  initial begin : g_area_sequence
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_SEQUENCE
    run_sequence_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[10] = found;
    area_done[10] = 1'b1;
  end

  initial begin : g_area_classify
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_CLASSIFY
    run_classify_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[7] = found;
    area_done[7] = 1'b1;
  end

  initial begin : g_area_mixed
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_MIXED
    run_mixed_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[8] = found;
    area_done[8] = 1'b1;
  end

  initial begin : g_area_evlog
    logic found;
    wait (test_start);
`ifdef CV_TB_AREA_EVLOG
    run_evlog_test(test_name, found);
`else
    found = 1'b0;
`endif
    area_found[9] = found;
    area_done[9] = 1'b1;
  end

  // VERDICT
  logic reported;

  function automatic int unsigned assertion_failures();
    return $c32("Verilated::threadContextp()->errorCount()");
  endfunction

  task automatic report(input string reason);
    if (reported) return;
    reported = 1'b1;
    if (reason == "") $display("TEST %s seed=%0d PASS", test_name, seed);
    else $display("TEST %s seed=%0d FAIL %s", test_name, seed, reason);
    $finish;
  endtask

  function automatic string verdict();
    int unsigned own_errors;
    int unsigned own_checks;

    // The model's end-of-run checks (beats and responses still owed) must count before the verdict
    u_scoreboard.report();
    own_errors = errors;
    own_checks = checks;
    for (int lane = 0; lane < LANES; lane++) begin
      if (checked_lanes[lane]) begin
        own_errors += lane_errors(lane) + lane_strays(lane);
        own_checks += lane_checks(lane);
      end
    end
    own_errors += fabric_errors;
    own_checks += fabric_checks;
    own_errors += step_order_errors;
    own_checks += step_order_checks;
    own_errors += step_time_errors;
    own_checks += step_time_checks;
    if (assertion_failures() != 0) return $sformatf("%0d assertion(s) fired", assertion_failures());
    if (u_scoreboard.error_count != 0) begin
      return $sformatf("reference model errors=%0d", u_scoreboard.error_count);
    end
    if (own_errors != 0) return $sformatf("testbench errors=%0d", own_errors);
    if (model_checks == 0) return "reference model made no checks";
    if (own_checks == 0) return "testbench made no checks";
    return "";
  endfunction

  // Assertion failures are counted and reported here instead of stopping the run. Assertions
  // start once rst_ni has been low long enough to pass the reset synchronizers, because the
  // random initial state means nothing before that.
  initial begin
    $c("Verilated::threadContextp()->errorLimit(1000000);");
    $assertoff;
    lanes_enabled = 1'b0;
    repeat (6) @(posedge clk);
    $asserton;
    lanes_enabled = 1'b1;
  end

  initial begin
    reported = 1'b0;
    checks = 0;
    errors = 0;
    cycle = 0;
    rst_ni = 1'b0;
    sup_reset_req_i = 1'b0;
    sys_irq_i = '0;
    fabric_freeze = '0;
    fabric_b_hold = 1'b0;
    fabric_stray_b = 1'b0;
    lane_reset_rises = 0;
    irq_timing_on = 1'b0;
    probe_on = 1'b0;
    probe_handshake = 0;
    probe_presented = 0;
    egress_aw_count = 0;
    egress_ar_count = 0;
    egress_w_count = 0;
    for (int lane = 0; lane < LANES; lane++) irq_pulses_seen[lane] = 0;
    seq_open = 1'b0;
    seq_all_halted = 1'b0;
    seq_reset_pending = 1'b0;
    seq_abort_cycle = 0;
    seq_opened = 0;
    seq_closed = 0;
    seq_commits = 0;
    seq_rollbacks = 0;
    load_unchecked = 0;
    image_mismatches = 0;
    lane_image_valid = 1'b0;
    committed_valid = 1'b0;
    last_slot = -1;
    order_last_serial = 0;
    order_errors = 0;
    divergence_on = 1'b0;
    divergence_at = 0;
    divergence_lanes = '0;
    trace_sequences = $test$plusargs("trace_sequences");
    stream_on = 1'b0;
    stream_skew = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      stream_limit[channel] = 0;
      stream_misplaced[channel] = 0;
      stream_stalled[channel] = 0;
      egress_stream[channel] = '{0, 0, 0, 0};
      for (int lane = 0; lane < LANES; lane++) lane_stream[lane][channel] = '{0, 0, 0, 0};
    end
    checked_lanes = '1;
    lane_unchecked = '0;
    port_upset = '0;
    vote_mask = '1;
    lanetime_mask = '1;
    lanetime_leaving = '0;
    watchdog_leaving = '0;
    watchdog_follow = 1'b1;
    watchdog_halt_last = 1'b0;
    lanetime_enable = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic_s2";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400_000;
    lane_seed = {32'h6c61_6e65, seed};
    profile = PROFILE_MIXED;
    w_before_aw = 1'b0;
    gap_percent = 20;
    insn_limit = 6000;
    fabric_latency = 12;
    fabric_jitter = 20;
    device_latency = 0;
    stall_percent = 30;
    slverr_percent = 0;
    if ($test$plusargs("w_before_aw")) w_before_aw = 1'b1;
    if (!$value$plusargs("insns=%d", insn_limit)) insn_limit = insn_limit;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = stall_percent;
    run_test();
    $display("INFO cycles=%0d egress AR=%0d AW=%0d W=%0d lane0 retired=%0d checks=%0d device writes=%0d fabric checks=%0d model checks=%0d own checks=%0d",
             cycle, egress_ar_count, egress_aw_count, egress_w_count, lane_heartbeat_i[0],
             lane_checks(0), g_lane[0].u_core.device_writes, fabric_checks, model_checks, checks);
    report(verdict());
  end

  // WATCHDOG
  always @(posedge clk) if (cycle >= cycle_limit) report($sformatf("WATCHDOG at cycle %0d", cycle));

  final if (!reported) $display("TEST %s seed=%0d FAIL ended without a verdict", test_name, seed);

endmodule
