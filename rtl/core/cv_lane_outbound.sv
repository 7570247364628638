// Outbound delay, R decode and response-ready check of one lane.
module cv_lane_outbound
  import cv_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          rst_gate_ni,
    input  logic      [     OFFSET_W-1:0] offset_i,
    input  logic      [     OFFSET_W-1:0] skew_i,
    input  logic                          enable_i,
    input  logic                          r_valid_i,
    input  rsp_r_t                        r_i,
    input  logic                          b_valid_i,
    input  rsp_b_t                        b_i,
    input  logic      [        IRQ_W-1:0] irq_i,
    input  logic                          halt_i,
    input  logic                          reset_i,
    input  logic                          state_req_valid_i,
    input  state_op_e                     state_req_op_i,
    input  logic      [STATE_INDEX_W-1:0] state_req_index_i,
    input  logic      [ STATE_DATA_W-1:0] state_req_wdata_i,
    input  logic                          rready_i,
    input  logic                          bready_i,
    output logic                          rvalid_o,
    output logic      [     AXI_ID_W-1:0] rid_o,
    output logic      [   AXI_DATA_W-1:0] rdata_o,
    output logic      [   AXI_RESP_W-1:0] rresp_o,
    output logic                          rlast_o,
    output logic                          bvalid_o,
    output logic      [     AXI_ID_W-1:0] bid_o,
    output logic      [   AXI_RESP_W-1:0] bresp_o,
    output logic      [        IRQ_W-1:0] irq_o,
    output logic                          halt_o,
    output logic                          reset_o,
    output logic                          state_req_valid_o,
    output logic      [              1:0] state_req_op_o,
    output logic      [STATE_INDEX_W-1:0] state_req_index_o,
    output logic      [ STATE_DATA_W-1:0] state_req_wdata_o,
    output logic                          rsp_low_o
);

  typedef struct packed {
    logic                     r_valid;
    rsp_r_t                   r;
    logic                     b_valid;
    rsp_b_t                   b;
    logic [IRQ_W-1:0]         irq;
    logic                     state_valid;
    state_op_e                state_op;
    logic [STATE_INDEX_W-1:0] state_index;
    logic [STATE_DATA_W-1:0]  state_wdata;
  } traffic_t;

  typedef struct packed {
    logic halt;
    logic reset;
  } control_t;

  traffic_t traffic_in;
  traffic_t traffic_out;
  control_t control_in;
  control_t control_out;

  // COMMON-CYCLE INPUTS
  always_comb begin
    traffic_in.r_valid     = r_valid_i && enable_i;
    traffic_in.r           = r_i;
    traffic_in.b_valid     = b_valid_i && enable_i;
    traffic_in.b           = b_i;
    traffic_in.irq         = enable_i ? irq_i : '0;
    traffic_in.state_valid = state_req_valid_i;
    traffic_in.state_op    = state_req_op_i;
    traffic_in.state_index = state_req_index_i;
    traffic_in.state_wdata = state_req_wdata_i;
    control_in.halt        = halt_i;
    control_in.reset       = reset_i;
  end

  // OUTBOUND DELAYS
  cv_lane_delay #(
      .WIDTH($bits(traffic_t))
  ) u_traffic_delay (
      .clk    (clk),
      .rst_ni (rst_ni),
      .delay_i(offset_i),
      .d_i    (traffic_in),
      .q_o    (traffic_out)
  );

  // Halt and reset taps reset high, so every lane is held from the second reset cycle on.
  cv_lane_delay #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE('1)
  ) u_control_delay (
      .clk    (clk),
      .rst_ni (rst_ni),
      .delay_i(offset_i),
      .d_i    (control_in),
      .q_o    (control_out)
  );

  // R DECODE
  logic [ECC_SYND_W-1:0] unused_syndrome;
  logic unused_corrected;
  logic unused_uncorrectable;

  cv_secded_dec u_r_decode (
      .word_i         (traffic_out.r.word),
      .data_o         (rdata_o),
      .syndrome_o     (unused_syndrome),
      .corrected_o    (unused_corrected),
      .uncorrectable_o(unused_uncorrectable)
  );

  // LANE OUTPUTS
  assign rvalid_o          = traffic_out.r_valid;
  assign rid_o             = traffic_out.r.id;
  assign rresp_o           = traffic_out.r.resp;
  assign rlast_o           = traffic_out.r.last;
  assign bvalid_o          = traffic_out.b_valid;
  assign bid_o             = traffic_out.b.id;
  assign bresp_o           = traffic_out.b.resp;
  assign irq_o             = traffic_out.irq;
  // In the first reset cycle the taps still hold old values, so halt and reset are forced here to
  // rise in the same absolute cycle in every lane, and no state request reaches a lane in reset.
  assign halt_o            = control_out.halt || !rst_gate_ni;
  assign reset_o           = control_out.reset || !rst_gate_ni;
  assign state_req_valid_o = traffic_out.state_valid && rst_gate_ni;
  assign state_req_op_o    = traffic_out.state_op;
  assign state_req_index_o = traffic_out.state_index;
  assign state_req_wdata_o = traffic_out.state_wdata;

  // READY CHECK
  // The lane's RREADY and BREADY for lane-relative c arrive at common c + S, so the presented
  // valids are delayed by S to meet them.
  logic [1:0] presented;
  logic rsp_low_q;

  cv_lane_delay #(
      .WIDTH(2)
  ) u_presented_delay (
      .clk    (clk),
      .rst_ni (rst_ni),
      .delay_i(skew_i),
      .d_i    ({traffic_in.r_valid, traffic_in.b_valid}),
      .q_o    (presented)
  );

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      rsp_low_q <= 1'b0;
    end else begin
      rsp_low_q <= enable_i && ((presented[1] && !rready_i) || (presented[0] && !bready_i));
    end
  end

  assign rsp_low_o = rsp_low_q;

endmodule
