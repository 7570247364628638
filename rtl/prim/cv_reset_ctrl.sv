// Triplicated reset synchronizers and supervisor request filter.
module cv_reset_ctrl
  import cv_pkg::*;
(
    input  logic clk,
    input  logic rst_ni,
    input  logic sup_reset_req_i,
    output logic rst_por_no,
    output logic rst_sys_no,
    output logic rst_gate_no,
    output logic supervisor_reset_o,
    output logic tmr_corrected_o
);

  localparam int unsigned COPIES = 3;
  localparam int unsigned FILTER_W = $clog2(SUP_FILTER_CYCLES + 1);

  logic [COPIES-1:0] por_n;
  logic [COPIES-1:0] request;
  logic [COPIES-1:0] honored;
  logic [COPIES-1:0][FILTER_W-1:0] filter_q;
  logic por_voted_n;
  logic honored_voted;
  logic gate_por_n;
  logic gate_honored;

  // SYNCHRONIZERS AND FILTERS, ONE PER COPY
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    cv_sync #(
        .WIDTH(2)
    ) u_sync (
        .clk(clk),
        .d_i({sup_reset_req_i, rst_ni}),
        .q_o({request[copy], por_n[copy]})
    );

    always_ff @(posedge clk) begin
      if (!por_voted_n || !request[copy]) begin
        filter_q[copy] <= '0;
      end else if (filter_q[copy] != FILTER_W'(SUP_FILTER_CYCLES)) begin
        filter_q[copy] <= filter_q[copy] + 1'b1;
      end
    end

    assign honored[copy] = (filter_q[copy] == FILTER_W'(SUP_FILTER_CYCLES));
  end

  // MAJORITY RESETS
  cv_vote3 u_vote_por (
      .a_i(por_n[0]),
      .b_i(por_n[1]),
      .c_i(por_n[2]),
      .y_o(por_voted_n)
  );

  cv_vote3 u_vote_sup (
      .a_i(honored[0]),
      .b_i(honored[1]),
      .c_i(honored[2]),
      .y_o(honored_voted)
  );

  assign rst_por_no = por_voted_n;
  assign rst_sys_no = por_voted_n && !honored_voted;
  assign supervisor_reset_o = honored_voted;

  // PORT GATE
  // The units gate their READY and VALID outputs with the system reset in the cycle it is
  // asserted. They take it from this copy, voted on its own from the same flops, so that the gate
  // is a short net timed as data while the reset nets are left to layout.
  cv_vote3 #(
      .WIDTH(2)
  ) u_vote_gate (
      .a_i({por_n[0], honored[0]}),
      .b_i({por_n[1], honored[1]}),
      .c_i({por_n[2], honored[2]}),
      .y_o({gate_por_n, gate_honored})
  );

  assign rst_gate_no = gate_por_n && !gate_honored;

  // CORRECTED COPIES
  // A pin edge can resolve one cycle apart in the synchronizer copies, which is not an upset, so
  // the synchronized values are left out of the flag. A filter copy that followed such an edge
  // honors or drops the request one cycle apart from the others, up to SUP_FILTER_CYCLES cycles
  // after it, so the filters are compared only once the requests have agreed that long.
  logic request_differ;
  logic [FILTER_W-1:0] settle_q;
  logic settled;

  assign request_differ = request != {COPIES{request[0]}};

  always_ff @(posedge clk) begin
    if (!por_voted_n || request_differ) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == FILTER_W'(SUP_FILTER_CYCLES));
  assign tmr_corrected_o = settled && (honored != {COPIES{honored[0]}});

endmodule
