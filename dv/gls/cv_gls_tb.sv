// Gate-level reset check of the synthesized cv_top from unknown flop and RAM contents.
module cv_gls_tb;
  import cv_pkg::*;

  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 4000;
  localparam int unsigned REPORT_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // CONTROL OUTPUTS
  logic [LANES-1:0] lane_awready;
  logic [LANES-1:0] lane_wready;
  logic [LANES-1:0] lane_arready;
  logic [LANES-1:0] lane_bvalid;
  logic [LANES-1:0] lane_rvalid;
  logic [LANES-1:0] lane_state_req_valid;
  logic [LANES-1:0][IRQ_W-1:0] lane_irq;
  logic [LANES-1:0] lane_halt;
  logic [LANES-1:0] lane_reset;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic pready;
  logic pslverr;
  logic irq_error;
  logic [1:0] sup_fault;

  // Every input is held at zero: idle lanes, a stalled manager port and no APB access.
  cv_top u_dut (
      .clk                   (clk),
      .rst_ni                (rst_n),
      .lane_awvalid_i        ('0),
      .lane_awready_o        (lane_awready),
      .lane_awid_i           ('0),
      .lane_awaddr_i         ('0),
      .lane_awlen_i          ('0),
      .lane_awsize_i         ('0),
      .lane_awburst_i        ('0),
      .lane_awlock_i         ('0),
      .lane_awcache_i        ('0),
      .lane_awprot_i         ('0),
      .lane_awqos_i          ('0),
      .lane_wvalid_i         ('0),
      .lane_wready_o         (lane_wready),
      .lane_wdata_i          ('0),
      .lane_wstrb_i          ('0),
      .lane_wlast_i          ('0),
      .lane_bvalid_o         (lane_bvalid),
      .lane_bready_i         ('0),
      .lane_bid_o            (),
      .lane_bresp_o          (),
      .lane_arvalid_i        ('0),
      .lane_arready_o        (lane_arready),
      .lane_arid_i           ('0),
      .lane_araddr_i         ('0),
      .lane_arlen_i          ('0),
      .lane_arsize_i         ('0),
      .lane_arburst_i        ('0),
      .lane_arlock_i         ('0),
      .lane_arcache_i        ('0),
      .lane_arprot_i         ('0),
      .lane_arqos_i          ('0),
      .lane_rvalid_o         (lane_rvalid),
      .lane_rready_i         ('0),
      .lane_rid_o            (),
      .lane_rdata_o          (),
      .lane_rresp_o          (),
      .lane_rlast_o          (),
      .lane_heartbeat_i      ('0),
      .lane_state_req_valid_o(lane_state_req_valid),
      .lane_state_req_op_o   (),
      .lane_state_req_index_o(),
      .lane_state_req_wdata_o(),
      .lane_state_rsp_valid_i('0),
      .lane_state_rsp_rdata_i('0),
      .lane_halted_i         ('0),
      .lane_irq_o            (lane_irq),
      .lane_halt_o           (lane_halt),
      .lane_reset_o          (lane_reset),
      .m_awvalid_o           (m_awvalid),
      .m_awready_i           ('0),
      .m_awid_o              (),
      .m_awaddr_o            (),
      .m_awlen_o             (),
      .m_awsize_o            (),
      .m_awburst_o           (),
      .m_awlock_o            (),
      .m_awcache_o           (),
      .m_awprot_o            (),
      .m_awqos_o             (),
      .m_wvalid_o            (m_wvalid),
      .m_wready_i            ('0),
      .m_wdata_o             (),
      .m_wstrb_o             (),
      .m_wlast_o             (),
      .m_bvalid_i            ('0),
      .m_bready_o            (m_bready),
      .m_bid_i               ('0),
      .m_bresp_i             ('0),
      .m_arvalid_o           (m_arvalid),
      .m_arready_i           ('0),
      .m_arid_o              (),
      .m_araddr_o            (),
      .m_arlen_o             (),
      .m_arsize_o            (),
      .m_arburst_o           (),
      .m_arlock_o            (),
      .m_arcache_o           (),
      .m_arprot_o            (),
      .m_arqos_o             (),
      .m_rvalid_i            ('0),
      .m_rready_o            (m_rready),
      .m_rid_i               ('0),
      .m_rdata_i             ('0),
      .m_rresp_i             ('0),
      .m_rlast_i             ('0),
      .psel_i                ('0),
      .penable_i             ('0),
      .pwrite_i              ('0),
      .paddr_i               ('0),
      .pwdata_i              ('0),
      .pstrb_i               ('0),
      .pprot_i               ('0),
      .pready_o              (pready),
      .prdata_o              (),
      .pslverr_o             (pslverr),
      .sys_irq_i             ('0),
      .irq_error_o           (irq_error),
      .sup_reset_req_i       ('0),
      .sup_fault_o           (sup_fault)
  );

  always #1110 clk = ~clk;

  // UNKNOWN CHECK
  task automatic check(input string name, input logic [63:0] value, input int unsigned width,
                       input int unsigned cycle);
    logic [63:0] mask;
    mask = (64'd1 << width) - 64'd1;
    checks++;
    if ($isunknown(value & mask)) begin
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("cycle %0d after reset: %s is 'h%h", cycle, name, value & mask);
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check("lane_awready_o", 64'(lane_awready), LANES, cycle);
      check("lane_wready_o", 64'(lane_wready), LANES, cycle);
      check("lane_arready_o", 64'(lane_arready), LANES, cycle);
      check("lane_bvalid_o", 64'(lane_bvalid), LANES, cycle);
      check("lane_rvalid_o", 64'(lane_rvalid), LANES, cycle);
      check("lane_state_req_valid_o", 64'(lane_state_req_valid), LANES, cycle);
      check("lane_irq_o", 64'(lane_irq), LANES * IRQ_W, cycle);
      check("lane_halt_o", 64'(lane_halt), LANES, cycle);
      check("lane_reset_o", 64'(lane_reset), LANES, cycle);
      check("m_awvalid_o", 64'(m_awvalid), 1, cycle);
      check("m_wvalid_o", 64'(m_wvalid), 1, cycle);
      check("m_bready_o", 64'(m_bready), 1, cycle);
      check("m_arvalid_o", 64'(m_arvalid), 1, cycle);
      check("m_rready_o", 64'(m_rready), 1, cycle);
      check("pready_o", 64'(pready), 1, cycle);
      check("pslverr_o", 64'(pslverr), 1, cycle);
      check("irq_error_o", 64'(irq_error), 1, cycle);
      check("sup_fault_o", 64'(sup_fault), 2, cycle);
    end

    $display("%0d checks over %0d cycles, %0d unknown", checks, CHECK_CYCLES, errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end

endmodule
