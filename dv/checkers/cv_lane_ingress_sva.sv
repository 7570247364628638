// Assertions on one lane's ingress: READY timing, arrival alignment and channel FIFOs.
module cv_lane_ingress_sva
  import cv_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                              clk,
    input logic                              rst_ni,
    input logic [   LANES-1:0][OFFSET_W-1:0] offset,
    input logic [OFFSET_W-1:0]               skew,
    input logic [   LANES-1:0]               vote_mask,
    input logic                              restart,
    input logic [         2:0]               grant,       // AR, W, AW
    input logic [         2:0]               ready,
    input logic [         2:0]               handshake,
    input logic [         2:0]               arrive,
    input logic [         2:0]               pop,
    input logic [         2:0]               head_valid,
    input logic [         2:0]               full
);

  localparam int unsigned HISTORY = 2 * MAX_OFFSET + 2;

  logic [HISTORY-1:0][2:0] grant_history;  // entry k is the grant of k + 1 cycles ago
  logic [HISTORY-1:0][2:0] handshake_history;
  logic [2:0] expected_ready;
  logic [2:0] expected_arrive;
  logic [OFFSET_W-1:0] own_offset;
  logic [OFFSET_W:0] align;
  logic upset_exempt;  // set by the testbench while an upset in this lane's own flops lasts

  initial upset_exempt = 1'b0;

  // REFERENCE DELAY LINES
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      grant_history <= '0;
      handshake_history <= '0;
    end else begin
      grant_history <= {grant_history[HISTORY-2:0], grant};
      handshake_history <= {handshake_history[HISTORY-2:0], handshake};
    end
  end

  assign own_offset = offset[LANE];
  assign align = (skew >= own_offset) ? (OFFSET_W + 1)'(skew - own_offset) : '0;
  assign expected_ready = (own_offset == '0) ? grant : grant_history[own_offset-1];
  assign expected_arrive = handshake_history[align];

  // READY AND ARRIVALS
  ready_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt) ready == expected_ready);

  arrive_is_realigned :
  assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt)
      arrive == expected_arrive);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_ni |-> ready == '0);

  no_handshake_in_reset :
  assert property (@(posedge clk) !rst_ni |-> handshake == '0);

  // CHANNEL FIFOS
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt)
      vote_mask[LANE] && !restart |-> (handshake & full) == '0);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_ni || upset_exempt)
      (pop & ~head_valid) == '0);

  restart_empties_fifos :
  assert property (@(posedge clk) disable iff (!rst_ni) restart |=> head_valid == '0);

endmodule

bind cv_lane_ingress cv_lane_ingress_sva #(
    .LANE(LANE)
) u_cv_lane_ingress_sva (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .offset    (lanetime.offset),
    .skew      (lanetime.skew),
    .vote_mask (lanetime.vote_mask),
    .restart   (lanetime.restart),
    .grant     ({req.grant_ar, req.grant_w, req.grant_aw}),
    .ready     ({arready_o, wready_o, awready_o}),
    .handshake ({ar_handshake, w_handshake, aw_handshake}),
    .arrive    ({req.arrive_ar, req.arrive_w, req.arrive_aw}),
    .pop       ({req.ar_pop, req.w_pop, req.aw_pop}),
    .head_valid({req.ar_head_valid, req.w_head_valid, req.aw_head_valid}),
    .full      ({u_ar_fifo.full_o, u_w_fifo.full_o, u_aw_fifo.full_o})
);
