// One release of every beat taken by an egress stage, in a form both Verilator and SymbiYosys take.
module cv_egress_stage_sva
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_por_ni,
    input logic                        watch,        // watch the next beat taken
    input logic                        in_valid,
    input logic                        in_ready,
    input logic [LANES-1:0][WIDTH-1:0] in_copy,
    input logic                        port_valid,
    input logic                        port_ready,
    input logic [WIDTH-1:0]            port_payload
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned WAIT_W = 3;

  logic taken;
  logic given;
  logic [WIDTH-1:0] in_voted;
  logic [HELD_W-1:0] held_q;  // beats taken and not yet given

  logic watching_q;
  logic [WIDTH-1:0] beat_q;
  logic [HELD_W-1:0] ahead_q;
  logic [WAIT_W-1:0] waited_q;  // cycles with port READY since the beat was taken
  logic [WAIT_W-1:0] bound_q;
  logic own_given;

  assign taken = in_valid && in_ready;
  assign given = port_valid && port_ready;
  assign in_voted = (in_copy[0] & in_copy[1]) | (in_copy[0] & in_copy[2]) |
      (in_copy[1] & in_copy[2]);
  assign own_given = watching_q && given && (ahead_q == '0);

  // BEATS IN THE STAGE
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(taken) - HELD_W'(given);
    end
  end

  // WATCHED BEAT
  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      watching_q <= 1'b0;
      beat_q <= '0;
      ahead_q <= '0;
      waited_q <= '0;
      bound_q <= '0;
    end else if (!watching_q || own_given) begin
      watching_q <= watch && taken;
      beat_q <= in_voted;
      ahead_q <= held_q - HELD_W'(given);
      waited_q <= '0;
      bound_q <= WAIT_W'(held_q - HELD_W'(given)) + 1'b1;
    end else begin
      if (given) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (port_ready && (waited_q != '1)) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  nothing_given_unless_taken :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !port_valid || held_q != '0);

  never_over_full :
  assert property (@(posedge clk) disable iff (!rst_por_ni) held_q <= HELD_W'(SLOTS));

  watched_beat_intact :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !own_given || port_payload == beat_q);

  // Each cycle with READY moves the oldest beat out, so the watched beat leaves within one
  // READY cycle per beat ahead of it and one more for its own move.
  watched_beat_in_bound :
  assert property (@(posedge clk) disable iff (!rst_por_ni) !watching_q || waited_q <= bound_q);

endmodule

`ifndef FORMAL
bind cv_egress_stage cv_egress_stage_sva #(
    .WIDTH(WIDTH)
) u_cv_egress_stage_sva (
    .clk         (clk),
    .rst_por_ni  (rst_por_ni),
    .watch       (1'b1),
    .in_valid    (in_valid_i),
    .in_ready    (in_ready_o),
    .in_copy     (in_copy_i),
    .port_valid  (port_valid_o),
    .port_ready  (port_ready_i),
    .port_payload(port_payload_o)
);
`endif
