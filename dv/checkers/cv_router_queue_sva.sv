// Assertions on a router device queue: bounds, empty flag, head stability and full refusal.
module cv_router_queue_sva
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = 4
) (
    input logic                          clk,
    input logic                          rst_ni,
    input logic                          in_valid,
    input logic                          in_ready,
    input logic [  LANES-1:0][WIDTH-1:0] in_copy,
    input logic                          out_ready,
    input logic [  LANES-1:0][WIDTH-1:0] head_copy,
    input logic [COUNT_W-1:0]            count,
    input logic                          empty
);

  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(count) <= DEPTH);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_ni) empty == (count == '0));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_ni) in_ready == (32'(count) < DEPTH));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !empty && !out_ready |=> !empty && head_copy == $past(
      head_copy
  ));

  // A beat offered to an empty queue that the egress refuses becomes its head
  a_refused_pass_queued :
  assert property (@(posedge clk) disable iff (!rst_ni)
      empty && in_valid && !out_ready |=> !empty && head_copy == $past(
      in_copy
  ));

endmodule

bind cv_router_queue cv_router_queue_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_router_queue_sva (
    .clk      (clk),
    .rst_ni   (rst_ni),
    .in_valid (in_valid_i),
    .in_ready (in_ready_o),
    .in_copy  (in_copy_i),
    .out_ready(out_ready_i),
    .head_copy(head_copy_o),
    .count    (state_q.count),
    .empty    (state_q.empty)
);
