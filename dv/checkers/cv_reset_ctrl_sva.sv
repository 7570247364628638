// Assertions on the reset controller's correction flag and port gate.
module cv_reset_ctrl_sva
  import cv_pkg::*;
#(
    parameter int unsigned COPIES = 3
) (
    input logic              clk,
    input logic              por_voted_n,
    input logic [COPIES-1:0] request,
    input logic [COPIES-1:0] honored,
    input logic              tmr_corrected,
    input logic              rst_sys_n,
    input logic              rst_gate_n
);

  // QUIET HISTORY
  // Bit k is set when cycle k + 1 back was out of reset with every request copy equal. A pin edge
  // that the copies resolved a cycle apart can part the filter copies for SUP_FILTER_CYCLES
  // cycles after it, so the flag reports them only after that many quiet cycles.
  logic [SUP_FILTER_CYCLES-1:0] quiet_q;
  logic started_q;  // a reset has been seen, so the unit's state is known
  logic request_apart;
  logic honored_apart;
  logic settled;

  initial begin
    quiet_q   = '0;
    started_q = 1'b0;
  end

  assign request_apart = request != {COPIES{request[0]}};
  assign honored_apart = honored != {COPIES{honored[0]}};
  assign settled = &quiet_q;

  always @(posedge clk) begin
    quiet_q <= {quiet_q[SUP_FILTER_CYCLES-2:0], por_voted_n && !request_apart};
    if (!por_voted_n) started_q <= 1'b1;
  end

  flag_only_on_settled_filters :
  assert property (@(posedge clk) disable iff (!started_q)
      tmr_corrected |-> settled && honored_apart);

  flag_on_filter_upset :
  assert property (@(posedge clk) disable iff (!started_q)
      settled && honored_apart |-> tmr_corrected);

  // PORT GATE
  gate_equals_system_reset :
  assert property (@(posedge clk) rst_gate_n == rst_sys_n);

endmodule

bind cv_reset_ctrl cv_reset_ctrl_sva u_reset_ctrl_sva (
    .clk          (clk),
    .por_voted_n  (por_voted_n),
    .request      (request),
    .honored      (honored),
    .tmr_corrected(tmr_corrected_o),
    .rst_sys_n    (rst_sys_no),
    .rst_gate_n   (rst_gate_no)
);
