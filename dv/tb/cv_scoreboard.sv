// Scoreboard that checks every port of cv_top against the C reference model.
module cv_scoreboard
  import cv_pkg::*;
  import cv_ref_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = 1 << 20
) (
    input logic clk,
    input logic rst_ni,
    input logic [LANES-1:0] lane_awvalid_i,
    input logic [LANES-1:0] lane_awready_o,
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
    input logic [LANES-1:0] lane_wready_o,
    input logic [LANES-1:0][AXI_DATA_W-1:0] lane_wdata_i,
    input logic [LANES-1:0][AXI_STRB_W-1:0] lane_wstrb_i,
    input logic [LANES-1:0] lane_wlast_i,
    input logic [LANES-1:0] lane_bvalid_o,
    input logic [LANES-1:0] lane_bready_i,
    input logic [LANES-1:0][AXI_ID_W-1:0] lane_bid_o,
    input logic [LANES-1:0][AXI_RESP_W-1:0] lane_bresp_o,
    input logic [LANES-1:0] lane_arvalid_i,
    input logic [LANES-1:0] lane_arready_o,
    input logic [LANES-1:0][AXI_ID_W-1:0] lane_arid_i,
    input logic [LANES-1:0][AXI_ADDR_W-1:0] lane_araddr_i,
    input logic [LANES-1:0][AXI_LEN_W-1:0] lane_arlen_i,
    input logic [LANES-1:0][AXI_SIZE_W-1:0] lane_arsize_i,
    input logic [LANES-1:0][AXI_BURST_W-1:0] lane_arburst_i,
    input logic [LANES-1:0] lane_arlock_i,
    input logic [LANES-1:0][AXI_CACHE_W-1:0] lane_arcache_i,
    input logic [LANES-1:0][AXI_PROT_W-1:0] lane_arprot_i,
    input logic [LANES-1:0][AXI_QOS_W-1:0] lane_arqos_i,
    input logic [LANES-1:0] lane_rvalid_o,
    input logic [LANES-1:0] lane_rready_i,
    input logic [LANES-1:0][AXI_ID_W-1:0] lane_rid_o,
    input logic [LANES-1:0][AXI_DATA_W-1:0] lane_rdata_o,
    input logic [LANES-1:0][AXI_RESP_W-1:0] lane_rresp_o,
    input logic [LANES-1:0] lane_rlast_o,
    input logic [LANES-1:0][HEARTBEAT_W-1:0] lane_heartbeat_i,
    input logic [LANES-1:0] lane_state_req_valid_o,
    input logic [LANES-1:0][1:0] lane_state_req_op_o,
    input logic [LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o,
    input logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_req_wdata_o,
    input logic [LANES-1:0] lane_state_rsp_valid_i,
    input logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_rsp_rdata_i,
    input logic [LANES-1:0] lane_halted_i,
    input logic [LANES-1:0][IRQ_W-1:0] lane_irq_o,
    input logic [LANES-1:0] lane_halt_o,
    input logic [LANES-1:0] lane_reset_o,
    input logic m_awvalid_o,
    input logic m_awready_i,
    input logic [EGRESS_ID_W-1:0] m_awid_o,
    input logic [AXI_ADDR_W-1:0] m_awaddr_o,
    input logic [AXI_LEN_W-1:0] m_awlen_o,
    input logic [AXI_SIZE_W-1:0] m_awsize_o,
    input logic [AXI_BURST_W-1:0] m_awburst_o,
    input logic m_awlock_o,
    input logic [AXI_CACHE_W-1:0] m_awcache_o,
    input logic [AXI_PROT_W-1:0] m_awprot_o,
    input logic [AXI_QOS_W-1:0] m_awqos_o,
    input logic m_wvalid_o,
    input logic m_wready_i,
    input logic [AXI_DATA_W-1:0] m_wdata_o,
    input logic [AXI_STRB_W-1:0] m_wstrb_o,
    input logic m_wlast_o,
    input logic m_bvalid_i,
    input logic m_bready_o,
    input logic [EGRESS_ID_W-1:0] m_bid_i,
    input logic [AXI_RESP_W-1:0] m_bresp_i,
    input logic m_arvalid_o,
    input logic m_arready_i,
    input logic [EGRESS_ID_W-1:0] m_arid_o,
    input logic [AXI_ADDR_W-1:0] m_araddr_o,
    input logic [AXI_LEN_W-1:0] m_arlen_o,
    input logic [AXI_SIZE_W-1:0] m_arsize_o,
    input logic [AXI_BURST_W-1:0] m_arburst_o,
    input logic m_arlock_o,
    input logic [AXI_CACHE_W-1:0] m_arcache_o,
    input logic [AXI_PROT_W-1:0] m_arprot_o,
    input logic [AXI_QOS_W-1:0] m_arqos_o,
    input logic m_rvalid_i,
    input logic m_rready_o,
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
    input logic pready_o,
    input logic [APB_DATA_W-1:0] prdata_o,
    input logic pslverr_o,
    input logic [SYS_IRQ_W-1:0] sys_irq_i,
    input logic irq_error_o,
    input logic sup_reset_req_i,
    input logic [1:0] sup_fault_o,
    output logic [31:0] errors_o,
    output logic [31:0] checks_o
);

  // Heartbeats and PPROT carry nothing the model checks yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE PORT AND RECOVERY
  cv_recovery_check #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_recovery (
      .lane_state_req_valid_o(lane_state_req_valid_o),
      .lane_state_req_op_o   (lane_state_req_op_o),
      .lane_state_req_index_o(lane_state_req_index_o),
      .lane_state_req_wdata_o(lane_state_req_wdata_o),
      .lane_state_rsp_valid_i(lane_state_rsp_valid_i),
      .lane_state_rsp_rdata_i(lane_state_rsp_rdata_i),
      .lane_halted_i         (lane_halted_i)
  );

  // LANE HISTORY
  localparam int unsigned HISTORY = 16;
  localparam int unsigned LOOKBACK = MAX_OFFSET;

  typedef struct packed {
    logic                   rvalid;
    logic                   rready;
    logic [AXI_ID_W-1:0]    rid;
    logic [AXI_DATA_W-1:0]  rdata;
    logic [AXI_RESP_W-1:0]  rresp;
    logic                   rlast;
    logic                   bvalid;
    logic                   bready;
    logic [AXI_ID_W-1:0]    bid;
    logic [AXI_RESP_W-1:0]  bresp;
    logic [IRQ_W-1:0]       irq;
    logic                   halt;
    logic                   reset;
  } lane_out_t;

  lane_out_t history[LANES][HISTORY];
  logic [HEARTBEAT_W-1:0] heartbeat_history[LANES][HISTORY];

  // MODEL STATE MIRRORED FOR THE CHECKERS
  chandle model;
  chandle strike;  // watchdog strikes predicted by the model against the STRIKE records
  logic strike_reset_last = 1'b0;
  longint cycle;
  logic [LANES-1:0][OFFSET_W-1:0] active_offset;  // offsets of lane-relative cycles from switch_cycle on
  logic [LANES-1:0][OFFSET_W-1:0] previous_offset;
  logic [LANES-1:0] vote_mask;
  longint switch_cycle = 0;
  int unsigned skew = 2;
  logic [LANES-1:0] halt_q;
  logic [LANES-1:0] reset_q;
  logic sup_reset_seen = 1'b0;
  logic [LANES-1:0] recovery_rise;
  logic [LANES-1:0] retired_rise;
  logic [LANES-1:0] leaving_rise;  // lanes retired through CTRL while halted
  longint port_upset_until[LANES];  // last cycle in which an upset drives the lane's own outputs
  logic por_seen;  // the state port means nothing before the first rst_ni
  longint unsigned error_count = 0;
  longint unsigned check_count = 0;
  longint unsigned local_errors = 0;
  longint unsigned local_checks = 0;
  bit reported = 1'b0;

  assign errors_o = error_count[31:0];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] unused_error_high;
  assign unused_error_high = error_count[63:32];
  /* verilator lint_on UNUSEDSIGNAL */
  assign checks_o = check_count[31:0];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] unused_check_high;
  assign unused_check_high = check_count[63:32];
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    model  = cv_ref_dpi_new(64'(SRAM_BYTES), 0);
    strike = cv_ref_dpi_strike_new();
`ifndef CV_TB_GLS
    cv_ref_dpi_strike_attach(model, strike);
`endif
    cycle = 0;
    por_seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) port_upset_until[lane] = -1;
  end

  function automatic void sync_offsets(longint from);
    logic [LANES-1:0][OFFSET_W-1:0] next;
    for (int lane = 0; lane < LANES; lane++) begin
      next[lane] = OFFSET_W'(cv_ref_dpi_active_offset(model, lane));
    end
    if (next != active_offset) begin
      previous_offset = active_offset;
      active_offset = next;
      switch_cycle = from;
    end
    skew = cv_ref_dpi_skew(model);
    vote_mask = LANES'(cv_ref_dpi_vote_mask(model));
  endfunction

  function automatic void print_errors();
    string text;
    forever begin
      text = cv_ref_dpi_next_error(model);
      if (text.len() == 0) break;
      $display("SB-ERROR %s", text);
    end
    forever begin
      text = cv_ref_dpi_strike_next_error(strike);
      if (text.len() == 0) break;
      $display("SB-ERROR %s", text);
    end
    error_count = cv_ref_dpi_errors(model) + cv_ref_dpi_strike_errors(strike) + local_errors +
        u_recovery.errors;
    check_count = cv_ref_dpi_checks(model) + cv_ref_dpi_strike_checks(strike) + local_checks +
        u_recovery.checks;
  endfunction

  // RESET AND SYSTEM EVENTS
  task automatic sample_system();
    logic [LANES-1:0] upset_lanes;
    logic [LANES-1:0] lane_halt;
    logic [LANES-1:0] lane_reset;
    logic [LANES-1:0] run_mask;
    cv_ref_dpi_cycle(model, cycle);
    cv_ref_dpi_por(model, cycle, int'(!rst_ni));
    cv_ref_dpi_sup_request(model, cycle, int'(sup_reset_req_i));
    cv_ref_dpi_fault(model, cycle, int'(sup_fault_o), int'(u_recovery.open));
    if (rst_ni && psel_i && penable_i && pready_o) begin
      cv_ref_dpi_apb(model, cycle, int'(pwrite_i), int'(paddr_i), pwdata_i, int'(pstrb_i), prdata_o,
                     int'(pslverr_o));
      if (pwrite_i)
        cv_ref_dpi_strike_apb_write(strike, cycle, int'(paddr_i), pwdata_i, int'(pslverr_o));
    end
    cv_ref_dpi_sys_irq(model, cycle, int'(sys_irq_i));
    cv_ref_dpi_irq_error(model, cycle, int'(irq_error_o));

    // A lane whose own outbound delay is upset shows halt and reset edges that are not the
    // block's, so its last values are held while the upset passes through.
    for (int lane = 0; lane < LANES; lane++) upset_lanes[lane] = cycle <= port_upset_until[lane];
    lane_halt = (lane_halt_o & ~upset_lanes) | (halt_q & upset_lanes);
    lane_reset = (lane_reset_o & ~upset_lanes) | (reset_q & upset_lanes);

    if (!rst_ni) begin
      u_recovery.power_on();
      u_recovery.power_reset(LANES'(cv_ref_dpi_vote_mask(model)));
    end

    // A lane reset that rises while the lane is halted and no supervisor request is pending
    // belongs to a recovery sequence. Any other shows a supervisor reset. A lane that software
    // retired during the sequence has already left the model's run mask, so its rise is the
    // retirement and not a lane reset of the sequence.
    recovery_rise = '0;
    leaving_rise = '0;
    run_mask = LANES'(cv_ref_dpi_run_mask(model));
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_ni && lane_reset[lane] && !reset_q[lane] && halt_q[lane] &&
          cv_ref_dpi_sup_suspect(model) == 0) begin
        if (run_mask[lane]) begin
          recovery_rise[lane] = 1'b1;
          cv_ref_dpi_recovery_reset(model, lane, cycle);
          u_recovery.lane_reset(lane);
        end else begin
          leaving_rise[lane] = 1'b1;
          u_recovery.lane_retired(lane);
        end
      end
    end

    // A lane reset that rises alone on a lane of the vote mask while the lane runs is a
    // retirement by the watchdog. Entry to either reset raises every lane reset in one cycle, and a
    // retirement through CTRL has already left the model's vote mask.
    retired_rise = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_ni && lane_reset[lane] && !reset_q[lane] && !halt_q[lane] && !lane_halt[lane] &&
          (lane_reset & ~reset_q & vote_mask) == LANES'(1 << lane) && !sup_reset_req_i &&
          cv_ref_dpi_sup_suspect(model) == 0) begin
        retired_rise[lane] = 1'b1;
        $display("SB-SEQUENCE cycle=%0d lane %0d retired by the watchdog", cycle, lane);
        cv_ref_dpi_lane_retired(model, lane, cycle);
      end
    end
    if (rst_ni && !sup_reset_seen &&
        |(lane_reset & ~reset_q & vote_mask & ~(recovery_rise | retired_rise | leaving_rise))) begin
      cv_ref_dpi_lane_reset_rise(model, cycle);
      u_recovery.power_reset(vote_mask);
      sup_reset_seen = 1'b1;
    end

    // A supervisor reset honored while every voting lane is already in reset, as in the reset
    // step of a rollback, shows no rise. It is taken when the request is honored, a few cycles
    // before the reset itself, which is safe because the lanes are halted and drained then.
    if (rst_ni && !sup_reset_seen && recovery_rise == '0 && cv_ref_dpi_sup_honored(model) != 0 &&
        vote_mask != '0 && (lane_reset & vote_mask) == vote_mask) begin
      cv_ref_dpi_lane_reset_rise(model, cycle);
      u_recovery.power_reset(vote_mask);
      sup_reset_seen = 1'b1;
    end
    if (!rst_ni || !(|(lane_reset & vote_mask & ~recovery_rise))) sup_reset_seen = 1'b0;

    // halt rising at one common cycle opens a sequence
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_ni && vote_mask[lane] && lane_halt[lane] && !halt_q[lane] && !lane_reset[lane]) begin
        if (!u_recovery.open) $display("SB-SEQUENCE cycle=%0d halt", cycle);
        cv_ref_dpi_halt_rise(model, cycle - longint'(active_offset[lane]));
        cv_ref_dpi_strike_halt(strike, cycle - longint'(active_offset[lane]));
        u_recovery.sequence_start(vote_mask);
      end
    end
    sync_offsets(cycle - longint'(LOOKBACK));

    // restart
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_ni && halt_q[lane] && !lane_halt[lane]) begin
        longint restart;
        if (u_recovery.open)
          $display("SB-SEQUENCE cycle=%0d restart after commits=%0d rollbacks=%0d", cycle,
                   u_recovery.commits, u_recovery.rollbacks);
        u_recovery.restart(model, cycle);
        restart = cv_ref_dpi_halt_fall(model, lane, cycle);
        if (restart >= 0) begin
          sync_offsets(restart);
          cv_ref_dpi_strike_restart(strike, restart);
        end
      end
    end
    halt_q = lane_halt;
    reset_q = lane_reset;

    // Either reset stops the lanes and drops the strikes still expected
    if ((!rst_ni || sup_reset_seen) && !strike_reset_last) cv_ref_dpi_strike_reset(strike, cycle);
    strike_reset_last = !rst_ni || sup_reset_seen;
  endtask

  // HEARTBEATS AT COMMON CYCLE c
  // Lane-relative cycle c - S of every lane meets at common cycle c, where the watchdog compares.
  task automatic sample_heartbeats();
    longint common;
    logic [LANES-1:0][HEARTBEAT_W-1:0] aligned;
    logic [LANES-1:0][OFFSET_W-1:0] offset;
    int unsigned common_skew;
    common = cycle - longint'(LOOKBACK);
    common_skew = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      heartbeat_history[lane][4'(cycle)] = lane_heartbeat_i[lane];
      offset[lane] = common >= switch_cycle ? active_offset[lane] : previous_offset[lane];
      if (vote_mask[lane] && int'(offset[lane]) > common_skew) common_skew = int'(offset[lane]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [3:0] seen_at;
      seen_at = 4'(common - longint'(common_skew) + longint'(offset[lane]));
      aligned[lane] = heartbeat_history[lane][seen_at];
    end
    if (rst_ni) begin
      cv_ref_dpi_strike_heartbeat(strike, common, int'(vote_mask), aligned[0], aligned[1],
                                  aligned[2]);
    end
    cv_ref_dpi_strike_settle(strike, cycle);
  endtask

  // LANE REQUESTS AT LANE-RELATIVE t
  task automatic sample_lane_requests();
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned beats;
      int unsigned ready;
      beats = 32'({
        lane_arvalid_i[lane] & lane_arready_o[lane],
        lane_wvalid_i[lane] & lane_wready_o[lane],
        lane_awvalid_i[lane] & lane_awready_o[lane]
      });
      ready = 32'({lane_arready_o[lane], lane_wready_o[lane], lane_awready_o[lane]});
      cv_ref_dpi_lane_req(
          model, lane, cycle - longint'(active_offset[lane]), beats, ready, int'(lane_halt_o[lane]),
          int'(lane_reset_o[lane]), int'(lane_awid_i[lane]), 64'(lane_awaddr_i[lane]),
          pack_ax(lane_awlen_i[lane], lane_awsize_i[lane], lane_awburst_i[lane], lane_awlock_i[lane],
                  lane_awcache_i[lane], lane_awprot_i[lane], lane_awqos_i[lane]),
          lane_wdata_i[lane][63:0], lane_wdata_i[lane][127:64], int'(lane_wstrb_i[lane]),
          int'(lane_wlast_i[lane]), int'(lane_arid_i[lane]), 64'(lane_araddr_i[lane]),
          pack_ax(lane_arlen_i[lane], lane_arsize_i[lane], lane_arburst_i[lane], lane_arlock_i[lane],
                  lane_arcache_i[lane], lane_arprot_i[lane], lane_arqos_i[lane]));
    end
    cv_ref_dpi_align(model, cycle - longint'(skew));
  endtask

  // EGRESS PORT
  task automatic sample_egress();
    cv_ref_dpi_egress_req(model, cycle, 0, int'(m_awvalid_o), int'(m_awready_i), int'(m_awid_o),
                          64'(m_awaddr_o),
                          pack_ax(m_awlen_o, m_awsize_o, m_awburst_o, m_awlock_o, m_awcache_o,
                                  m_awprot_o, m_awqos_o), 64'd0, 64'd0, 0, 0);
    cv_ref_dpi_egress_req(model, cycle, 1, int'(m_wvalid_o), int'(m_wready_i), 0, 64'd0, 0,
                          m_wdata_o[63:0], m_wdata_o[127:64], int'(m_wstrb_o), int'(m_wlast_o));
    cv_ref_dpi_egress_req(model, cycle, 2, int'(m_arvalid_o), int'(m_arready_i), int'(m_arid_o),
                          64'(m_araddr_o),
                          pack_ax(m_arlen_o, m_arsize_o, m_arburst_o, m_arlock_o, m_arcache_o,
                                  m_arprot_o, m_arqos_o), 64'd0, 64'd0, 0, 0);
    cv_ref_dpi_egress_r(model, cycle, int'(32'(m_rvalid_i & m_rready_o)), int'(m_rid_i), m_rdata_i[63:0],
                        m_rdata_i[127:64], int'(m_rresp_i), int'(m_rlast_i));
    cv_ref_dpi_egress_b(model, cycle, int'(32'(m_bvalid_i & m_bready_o)), int'(m_bid_i), int'(m_bresp_i));
    cv_ref_dpi_egress_ready(model, cycle, int'(m_rready_o), int'(m_bready_o));
  endtask

  // LANE OUTPUTS AT COMMON CYCLE c
  task automatic sample_lane_outputs();
    longint common;
    common = cycle - longint'(LOOKBACK);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_out_t sample;
      sample.rvalid = lane_rvalid_o[lane];
      sample.rready = lane_rready_i[lane];
      sample.rid = lane_rid_o[lane];
      sample.rdata = lane_rdata_o[lane];
      sample.rresp = lane_rresp_o[lane];
      sample.rlast = lane_rlast_o[lane];
      sample.bvalid = lane_bvalid_o[lane];
      sample.bready = lane_bready_i[lane];
      sample.bid = lane_bid_o[lane];
      sample.bresp = lane_bresp_o[lane];
      sample.irq = lane_irq_o[lane];
      sample.halt = lane_halt_o[lane];
      sample.reset = lane_reset_o[lane];
      history[lane][4'(cycle)] = sample;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      longint seen_at;
      lane_out_t sample;
      seen_at = common + longint'(64'(common >= switch_cycle ? active_offset[lane] : previous_offset[lane]));
      if (seen_at > cycle || seen_at <= cycle - longint'(HISTORY)) continue;

      // A lane whose offset shrank at the restart already shows the new lane time here
      if (common < switch_cycle && seen_at >= switch_cycle + longint'(active_offset[lane])) continue;
      sample = history[lane][4'(seen_at)];
      cv_ref_dpi_lane_rsp(model, lane, common, int'(sample.rvalid), int'(sample.rready),
                          int'(sample.rid), sample.rdata[63:0], sample.rdata[127:64],
                          int'(sample.rresp), int'(sample.rlast), int'(sample.bvalid),
                          int'(sample.bready), int'(sample.bid), int'(sample.bresp),
                          int'(sample.irq), int'(sample.halt), int'(sample.reset));
    end
    cv_ref_dpi_common_end(model, common);
  endtask

  // EVERY CYCLE
  // The monitor uses blocking assignments on purpose, so the model sees events in sampling order.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle == 1) begin
      halt_q = lane_halt_o;
      reset_q = lane_reset_o;
      for (int lane = 0; lane < LANES; lane++) begin
        active_offset[lane] = OFFSET_W'(cv_ref_dpi_active_offset(model, lane));
      end
      previous_offset = active_offset;
      sync_offsets(0);
    end
    sample_system();
    sample_heartbeats();
    sample_lane_requests();
    sample_egress();
    sample_lane_outputs();
    if (!rst_ni) por_seen = 1'b1;
    else if (por_seen) begin
      for (int lane = 0; lane < LANES; lane++)
        u_recovery.exempt[lane] = cycle <= port_upset_until[lane];
      u_recovery.sample(cycle, active_offset);
    end
    print_errors();
  end
  /* verilator lint_on BLKSEQ */

  // UPSET BOOKKEEPING FOR THE TESTBENCH
  function automatic void sram_upset(longint unsigned offset, int unsigned phys_bit);
    cv_ref_dpi_sram_flip(model, cycle, offset, phys_bit);
  endfunction

  function automatic void sram_queue_upset(int unsigned queue, logic [AXI_DATA_W-1:0] w_data);
    cv_ref_dpi_sram_queue_upset(model, cycle, queue, w_data[63:0], w_data[127:64]);
  endfunction

  function automatic void lane_upset(int lane);
    cv_ref_dpi_lane_upset(model, cycle, lane);
  endfunction

  // An upset in the lane's own outbound or READY delay reaches its outputs within the given
  // cycles, so they are not compared then.
  function automatic void port_upset(int lane, int unsigned cycles);
    port_upset_until[lane] = cycle + longint'(cycles);
    cv_ref_dpi_lane_port_upset(model, lane, cycle - longint'(MAX_OFFSET) - 1,
                               cycle + longint'(cycles));
  endfunction

  // WATCHDOG STRIKES SEEN AND EXPECTED BY THE TESTBENCH
  // The testbench calls these at the negative edge of the cycle that the scoreboard samples next.
  function automatic void strike_record(int lane, int unsigned cause);
    cv_ref_dpi_strike_record(strike, lane, cause, cycle + 1);
  endfunction

  function automatic void strike_expect(int lane, int unsigned cause, int unsigned early,
                                        int unsigned late, logic pending, string label);
    cv_ref_dpi_strike_expect(strike, lane, cause, cycle + 1 - longint'(early),
                             cycle + 1 + longint'(late), int'(pending), label);
  endfunction

  function automatic void strike_monitor_upset(int lane);
    cv_ref_dpi_strike_excuse_monitor(strike, lane, cycle);
  endfunction

  function automatic void strike_sequence_end(logic rollback);
    cv_ref_dpi_strike_sequence_end(strike, int'(rollback));
  endfunction

  function automatic void strike_retire(int lane);
    cv_ref_dpi_strike_retire(strike, lane, cycle + 2);
  endfunction

  function automatic void strike_stopped();
    cv_ref_dpi_strike_stopped(strike, cycle + 1);
  endfunction

  function automatic longint unsigned device_writes(longint unsigned addr);
    return cv_ref_dpi_device_writes(model, addr);
  endfunction

  // RECOVERY HOOKS FOR THE TESTBENCH
  function automatic void check_rollback_image(output int unsigned mismatches,
                                               output int unsigned uncorrectable);
    u_recovery.check_image(model, cycle, mismatches, uncorrectable);
    print_errors();
  endfunction

  function automatic void check_slot(input int slot, output int unsigned mismatches);
    u_recovery.check_slot(cycle, slot, mismatches);
    print_errors();
  endfunction

  function automatic int unsigned commits_seen();
    return u_recovery.commits;
  endfunction

  function automatic int unsigned rollbacks_seen();
    return u_recovery.rollbacks;
  endfunction

  function automatic int unsigned undo_entries();
    return cv_ref_dpi_undo_entries(model);
  endfunction

  function automatic logic undo_unrecoverable();
    return cv_ref_dpi_undo_unrecoverable(model) != 0;
  endfunction

  // END OF TEST
  function automatic void report();
    longint beats;
    longint dev_max;
    longint dev_min;
    longint excused;
    longint idle_beats;
    longint idle_max;
    longint idle_min;
    longint unsigned strike_records;
    longint unsigned strike_explained;
    longint unsigned strike_excused;
    longint unsigned strike_matched;
    longint unsigned strike_waived;
    longint unsigned strike_unjudged;
    if (reported) return;
    reported = 1'b1;
    cv_ref_dpi_finish(model, cycle);
    cv_ref_dpi_strike_finish(strike, cycle);
    print_errors();
    cv_ref_dpi_latency(model, beats, dev_max, dev_min, excused, idle_beats, idle_max, idle_min);

    // no measured beat prints no number, so a parser of the figure fails
    if (beats == 0) begin
      $display("EGRESS-LATENCY beats=0 deviation_max=none deviation_min=none");
    end else begin
      $display("EGRESS-LATENCY beats=%0d deviation_max=%0d deviation_min=%0d", beats, dev_max,
               dev_min);
    end
    if (idle_beats == 0) begin
      $display("EGRESS-IDLE-LATENCY beats=0 over_s3_max=none over_s3_min=none excused=%0d", excused);
    end else begin
      $display("EGRESS-IDLE-LATENCY beats=%0d over_s3_max=%0d over_s3_min=%0d excused=%0d",
               idle_beats, idle_max, idle_min, excused);
    end
    $display("SB-RECOVERY commits=%0d rollbacks=%0d state-port checks=%0d", u_recovery.commits,
             u_recovery.rollbacks, u_recovery.checks);
    cv_ref_dpi_strike_counts(strike, strike_records, strike_explained, strike_excused,
                             strike_matched, strike_waived, strike_unjudged);
    $display("SB-STRIKES records=%0d explained=%0d excused=%0d matched=%0d waived=%0d open=%0d",
             strike_records, strike_explained, strike_excused, strike_matched, strike_waived,
             strike_unjudged);
    $display("SB-SUMMARY errors=%0d checks=%0d", error_count, check_count);
  endfunction

  final begin
    report();
  end

endmodule
