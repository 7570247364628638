// Assertions on the replicator: every lane output is the issued value after its offset.
module cv_replicator_sva
  import cv_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_ni,
    input logic      [        LANES-1:0][     OFFSET_W-1:0] offset,
    input logic      [     OFFSET_W-1:0]                    skew,
    input logic      [        LANES-1:0]                    vote_mask,
    input logic                                             running,
    input logic                                             r_valid,
    input rsp_r_t                                           r,
    input logic                                             b_valid,
    input rsp_b_t                                           b,
    input logic                                             halt,
    input logic      [        LANES-1:0]                    lane_reset,
    input logic                                             state_req_valid,
    input logic      [        LANES-1:0]                    state_req_lanes,
    input state_op_e                                        state_req_op,
    input logic      [STATE_INDEX_W-1:0]                    state_req_index,
    input logic      [ STATE_DATA_W-1:0]                    state_req_wdata,
    input logic      [    SYS_IRQ_W-1:0]                    sys_irq_i,
    input logic                                             irq_error_i,
    input logic      [        IRQ_W-1:0]                    irq_issue,
    input logic                                             irq_commit,
    input logic                                             irq_replay,
    input logic      [        LANES-1:0]                    rready,
    input logic      [        LANES-1:0]                    bready,
    input logic      [        LANES-1:0]                    event_valid,
    input logic      [        LANES-1:0]                    lane_rvalid_o,
    input logic      [        LANES-1:0][     AXI_ID_W-1:0] lane_rid_o,
    input logic      [        LANES-1:0][   AXI_DATA_W-1:0] lane_rdata_o,
    input logic      [        LANES-1:0][   AXI_RESP_W-1:0] lane_rresp_o,
    input logic      [        LANES-1:0]                    lane_rlast_o,
    input logic      [        LANES-1:0]                    lane_bvalid_o,
    input logic      [        LANES-1:0][     AXI_ID_W-1:0] lane_bid_o,
    input logic      [        LANES-1:0][   AXI_RESP_W-1:0] lane_bresp_o,
    input logic      [        LANES-1:0][        IRQ_W-1:0] lane_irq_o,
    input logic      [        LANES-1:0]                    lane_halt_o,
    input logic      [        LANES-1:0]                    lane_reset_o,
    input logic      [        LANES-1:0]                    lane_state_req_valid_o,
    input logic      [        LANES-1:0][              1:0] lane_state_req_op_o,
    input logic      [        LANES-1:0][STATE_INDEX_W-1:0] lane_state_req_index_o,
    input logic      [        LANES-1:0][ STATE_DATA_W-1:0] lane_state_req_wdata_o
);

  typedef struct packed {
    logic                     r_valid;
    rsp_r_t                   r;
    logic                     b_valid;
    rsp_b_t                   b;
    logic [IRQ_W-1:0]         irq;
    logic [LANES-1:0]         mask;
    logic                     halt;
    logic [LANES-1:0]         lane_reset;
    logic                     state_valid;
    logic [LANES-1:0]         state_lanes;
    state_op_e                state_op;
    logic [STATE_INDEX_W-1:0] state_index;
    logic [STATE_DATA_W-1:0]  state_wdata;
  } issued_t;

  // ISSUE HISTORY
  issued_t now;
  issued_t [MAX_OFFSET-1:0] history_q;
  logic [MAX_OFFSET:0][LANES-1:0] presented_r;
  logic [MAX_OFFSET:0][LANES-1:0] presented_b;
  logic [3:0] settled_q;
  logic [SYS_IRQ_W-1:0] sys_irq_prev_q;
  logic irq_error_prev_q;
  logic settled;
  logic [LANES-1:0] upset_exempt;  // set by the testbench while an upset in a lane's delays passes

  initial upset_exempt = '0;

  always_comb begin
    now = '0;
    now.r_valid = r_valid;
    now.r = r;
    now.b_valid = b_valid;
    now.b = b;
    now.irq = irq_issue;
    now.mask = vote_mask;
    now.halt = halt || !rst_ni;
    now.lane_reset = lane_reset | {LANES{!rst_ni}};
    now.state_valid = state_req_valid;
    now.state_lanes = state_req_lanes;
    now.state_op = state_req_op;
    now.state_index = state_req_index;
    now.state_wdata = state_req_wdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < MAX_OFFSET; stage++) begin
        history_q[stage] <= '0;
        history_q[stage].halt <= 1'b1;
        history_q[stage].lane_reset <= '1;
      end
      settled_q <= '0;
    end else begin
      history_q[0] <= now;
      for (int stage = 1; stage < MAX_OFFSET; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
      if (settled_q != '1) settled_q <= settled_q + 1'b1;
    end
    sys_irq_prev_q   <= sys_irq_i;
    irq_error_prev_q <= irq_error_i;
  end

  assign settled = (settled_q >= 4'd4);

  always_comb begin
    presented_r[0] = (r_valid ? vote_mask : '0);
    presented_b[0] = (b_valid ? vote_mask : '0);
    for (int stage = 1; stage <= MAX_OFFSET; stage++) begin
      presented_r[stage] = history_q[stage-1].r_valid ? history_q[stage-1].mask : '0;
      presented_b[stage] = history_q[stage-1].b_valid ? history_q[stage-1].mask : '0;
    end
  end

  // LANE OUTPUTS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    issued_t expected;
    logic [ECC_CHECK_W-1:0] expected_check;
    logic expected_low;
    logic expected_low_q;

    assign expected = (offset[lane] == '0) ? now : history_q[offset[lane]-1];

    cv_secded_enc u_enc (
        .data_i (expected.r.word.data),
        .check_o(expected_check)
    );

    assign expected_low = vote_mask[lane] &&
        ((presented_r[skew][lane] && !rready[lane]) || (presented_b[skew][lane] && !bready[lane]));

    always_ff @(posedge clk) begin
      expected_low_q <= expected_low;
    end

    a_rvalid :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_rvalid_o[lane] == (expected.r_valid && expected.mask[lane]));
    a_r_fields :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_rvalid_o[lane] |-> lane_rid_o[lane] == expected.r.id &&
          lane_rresp_o[lane] == expected.r.resp && lane_rlast_o[lane] == expected.r.last);
    a_r_data :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_rvalid_o[lane] && (expected_check == expected.r.word.check) |->
          lane_rdata_o[lane] == expected.r.word.data);
    a_bvalid :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_bvalid_o[lane] == (expected.b_valid && expected.mask[lane]));
    a_b_fields :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_bvalid_o[lane] |-> lane_bid_o[lane] == expected.b.id &&
          lane_bresp_o[lane] == expected.b.resp);
    a_irq :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_irq_o[lane] == (expected.mask[lane] ? expected.irq : '0));
    a_control :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_halt_o[lane] == expected.halt && lane_reset_o[lane] == expected.lane_reset[lane]);
    a_state_req :
    assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt[lane])
      lane_state_req_valid_o[lane] == (expected.state_valid && expected.state_lanes[lane] &&
          !expected.lane_reset[lane]) &&
          (!lane_state_req_valid_o[lane] || (lane_state_req_op_o[lane] == expected.state_op &&
          lane_state_req_index_o[lane] == expected.state_index &&
          lane_state_req_wdata_o[lane] == expected.state_wdata)));
    // Halt and reset rise in the first reset cycle in every lane, whatever its offset.
    a_held_in_reset :
    assert property (@(posedge clk) !rst_ni |-> lane_halt_o[lane] && lane_reset_o[lane]);
    a_rsp_low :
    assert property (@(posedge clk) disable iff (!rst_ni || !settled || upset_exempt[lane])
      event_valid[lane] == expected_low_q);
  end

  // INTERRUPT TIMING
  a_error_edge :
  assert property (@(posedge clk) disable iff (!rst_ni || !settled)
    irq_error_i && !irq_error_prev_q ##1 running |=> irq_issue[IRQ_ERROR_LINE]);

  for (genvar line = 0; line < SYS_IRQ_W; line++) begin : g_line
    a_sys_edge :
    assert property (@(posedge clk) disable iff (!rst_ni || !settled)
      sys_irq_i[line] && !sys_irq_prev_q[line] ##3 running |=> irq_issue[line]);
  end

  // INTERRUPT RECORD AND REPLAY
  // The record is rebuilt here from the issued pulses. Every line delivered since the last commit
  // is owed after a replay and must be issued in the first running cycle.
  logic [IRQ_W-1:0] record_q;
  logic [IRQ_W-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      record_q <= '0;
      owed_q   <= '0;
    end else begin
      record_q <= (irq_commit ? '0 : record_q) | irq_issue;
      if (irq_replay) begin
        owed_q <= owed_q | record_q;
      end else if (running) begin
        owed_q <= '0;
      end
    end
  end

  a_replay_delivered :
  assert property (@(posedge clk) disable iff (!rst_ni)
    running && (owed_q != '0) |=> (irq_issue & $past(
      owed_q
  )) == $past(
      owed_q
  ));
  a_replay_halted :
  assert property (@(posedge clk) disable iff (!rst_ni) irq_replay |-> !running);

  a_irq_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) (irq_issue & $past(irq_issue)) == '0);
  a_irq_running :
  assert property (@(posedge clk) disable iff (!rst_ni || !settled) irq_issue != '0 |-> $past(
      running
  ));

endmodule

bind cv_replicator cv_replicator_sva u_replicator_sva (
    .clk                   (clk),
    .rst_ni                (rst_ni),
    .offset                (lanetime.offset),
    .skew                  (lanetime.skew),
    .vote_mask             (lanetime.vote_mask),
    .running               (lanetime.running),
    .r_valid               (resp.r_valid),
    .r                     (resp.r),
    .b_valid               (resp.b_valid),
    .b                     (resp.b),
    .halt                  (seq_ctl.halt),
    .lane_reset            (seq_ctl.lane_reset),
    .state_req_valid       (seq_ctl.state_req_valid),
    .state_req_lanes       (seq_ctl.state_req_lanes),
    .state_req_op          (seq_ctl.state_req_op),
    .state_req_index       (seq_ctl.state_req_index),
    .state_req_wdata       (seq_ctl.state_req_wdata),
    .sys_irq_i             (sys_irq_i),
    .irq_error_i           (irq_error_i),
    .irq_issue             (irq_issue_q),
    .irq_commit            (seq_ctl.irq_commit),
    .irq_replay            (seq_ctl.irq_replay),
    .rready                ({lane_mon[2].rready, lane_mon[1].rready, lane_mon[0].rready}),
    .bready                ({lane_mon[2].bready, lane_mon[1].bready, lane_mon[0].bready}),
    .event_valid           (events.valid),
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
    .lane_state_req_wdata_o(lane_state_req_wdata_o)
);
