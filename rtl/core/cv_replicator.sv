// Replicates responses, interrupts and sequencer controls into every lane.
module cv_replicator
  import cv_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic rst_gate_ni,
    cv_lanetime_if.unit lanetime,
    cv_resp_if.replicator resp,
    cv_seq_ctl_if.replicator seq_ctl,
    cv_lane_mon_if.monitor lane_mon[LANES],
    cv_event_if.source events,
    input logic [SYS_IRQ_W-1:0] sys_irq_i,
    input logic irq_error_i,
    output logic [LANES-1:0] lane_rvalid_o,
    output logic [LANES-1:0][AXI_ID_W-1:0] lane_rid_o,
    output logic [LANES-1:0][AXI_DATA_W-1:0] lane_rdata_o,
    output logic [LANES-1:0][AXI_RESP_W-1:0] lane_rresp_o,
    output logic [LANES-1:0] lane_rlast_o,
    output logic [LANES-1:0] lane_bvalid_o,
    output logic [LANES-1:0][AXI_ID_W-1:0] lane_bid_o,
    output logic [LANES-1:0][AXI_RESP_W-1:0] lane_bresp_o,
    output logic [LANES-1:0][IRQ_W-1:0] lane_irq_o,
    output logic [LANES-1:0] lane_halt_o,
    output logic [LANES-1:0] lane_reset_o,
    output logic [LANES-1:0] lane_state_req_valid_o,
    output logic [LANES-1:0][1:0] lane_state_req_op_o,
    output logic [LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o,
    output logic [LANES-1:0][STATE_DATA_W-1:0] lane_state_req_wdata_o,
    output logic tmr_corrected_o
);

  localparam int unsigned SYNC_COPIES = 3;

  // INTERRUPT SYNCHRONIZERS
  // Each copy samples the pins on its own, so an upset in one synchronizer flop is outvoted
  // instead of reaching every lane alike.
  logic [SYNC_COPIES-1:0][SYS_IRQ_W-1:0] sys_irq_copy;
  logic [SYS_IRQ_W-1:0] sys_irq_sync;

  for (genvar copy = 0; copy < SYNC_COPIES; copy++) begin : g_irq_sync
    cv_sync #(
        .WIDTH(SYS_IRQ_W)
    ) u_irq_sync (
        .clk(clk),
        .d_i(sys_irq_i),
        .q_o(sys_irq_copy[copy])
    );
  end

  cv_vote3 #(
      .WIDTH(SYS_IRQ_W)
  ) u_irq_vote (
      .a_i(sys_irq_copy[0]),
      .b_i(sys_irq_copy[1]),
      .c_i(sys_irq_copy[2]),
      .y_o(sys_irq_sync)
  );

  // INTERRUPT EDGES
  logic [IRQ_W-1:0] line_level;
  logic [IRQ_W-1:0] line_prev_q;
  logic [IRQ_W-1:0] line_edge;
  logic prev_corrected;

  // The error line comes from the register file on this clock and skips the synchronizer.
  assign line_level = {irq_error_i, sys_irq_sync};

  // Previous levels reset high, so a line already high when reset ends gives no edge.
  cv_tmr_reg #(
      .WIDTH      (IRQ_W),
      .RESET_VALUE('1)
  ) u_line_prev (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (line_level),
      .q_o        (line_prev_q),
      .corrected_o(prev_corrected)
  );

  assign line_edge = line_level & ~line_prev_q;

  // PENDING SET AND ISSUE
  logic [IRQ_W-1:0] pending_q;
  logic [IRQ_W-1:0] pending_d;
  logic [IRQ_W-1:0] issue;
  logic [IRQ_W-1:0] irq_issue_q;
  logic pending_corrected;
  logic issue_corrected;

  logic [IRQ_W-1:0] record_q;
  logic [IRQ_W-1:0] replayed;

  assign issue = lanetime.running ? pending_q : '0;
  assign replayed = seq_ctl.irq_replay ? record_q : '0;
  assign pending_d = line_edge | replayed | (pending_q & ~issue);

  cv_tmr_reg #(
      .WIDTH(IRQ_W)
  ) u_pending (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pending_d),
      .q_o        (pending_q),
      .corrected_o(pending_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(IRQ_W)
  ) u_irq_issue (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (issue),
      .q_o        (irq_issue_q),
      .corrected_o(issue_corrected)
  );

  // DELIVERED SINCE THE LAST COMMIT
  // The record takes the issued lines, so a line issued in the commit cycle itself is kept for a
  // later replay rather than lost.
  logic [IRQ_W-1:0] record_d;
  logic record_corrected;

  assign record_d = (seq_ctl.irq_commit ? '0 : record_q) | irq_issue_q;

  cv_tmr_reg #(
      .WIDTH(IRQ_W)
  ) u_record (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (record_d),
      .q_o        (record_q),
      .corrected_o(record_corrected)
  );

  // PER-LANE OUTBOUND
  logic [LANES-1:0] rsp_low;
  logic [LANES-1:0] state_req_valid;

  // The state engine stops naming a retired lane only two cycles after the lane's reset rises, so
  // those requests are masked here. A lane in reset must get no state-port request.
  assign state_req_valid = seq_ctl.state_req_valid ?
      (seq_ctl.state_req_lanes & ~seq_ctl.lane_reset) : '0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    cv_lane_outbound u_outbound (
        .clk              (clk),
        .rst_ni           (rst_ni),
        .rst_gate_ni      (rst_gate_ni),
        .offset_i         (lanetime.offset[lane]),
        .skew_i           (lanetime.skew),
        .enable_i         (lanetime.vote_mask[lane]),
        .r_valid_i        (resp.r_valid),
        .r_i              (resp.r),
        .b_valid_i        (resp.b_valid),
        .b_i              (resp.b),
        .irq_i            (irq_issue_q),
        .halt_i           (seq_ctl.halt),
        .reset_i          (seq_ctl.lane_reset[lane]),
        .state_req_valid_i(state_req_valid[lane]),
        .state_req_op_i   (seq_ctl.state_req_op),
        .state_req_index_i(seq_ctl.state_req_index),
        .state_req_wdata_i(seq_ctl.state_req_wdata),
        .rready_i         (lane_mon[lane].rready),
        .bready_i         (lane_mon[lane].bready),
        .rvalid_o         (lane_rvalid_o[lane]),
        .rid_o            (lane_rid_o[lane]),
        .rdata_o          (lane_rdata_o[lane]),
        .rresp_o          (lane_rresp_o[lane]),
        .rlast_o          (lane_rlast_o[lane]),
        .bvalid_o         (lane_bvalid_o[lane]),
        .bid_o            (lane_bid_o[lane]),
        .bresp_o          (lane_bresp_o[lane]),
        .irq_o            (lane_irq_o[lane]),
        .halt_o           (lane_halt_o[lane]),
        .reset_o          (lane_reset_o[lane]),
        .state_req_valid_o(lane_state_req_valid_o[lane]),
        .state_req_op_o   (lane_state_req_op_o[lane]),
        .state_req_index_o(lane_state_req_index_o[lane]),
        .state_req_wdata_o(lane_state_req_wdata_o[lane]),
        .rsp_low_o        (rsp_low[lane])
    );

    assign events.valid[lane] = rsp_low[lane];
    assign events.event_rec[lane] = '{
            kind: EVT_LANE_RSP_LOW,
            lane: LANE_W'(lane),
            addr: '0,
            syndrome: '0
        };
  end

  // The synchronizer copies are left out because they may resolve a pin edge one cycle apart,
  // which is not an upset.
  assign tmr_corrected_o = prev_corrected || pending_corrected || issue_corrected ||
      record_corrected;

endmodule
