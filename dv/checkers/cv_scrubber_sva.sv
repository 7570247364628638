// Assertions on the patrol scrubber's due grid, backlog and row pointers.
module cv_scrubber_sva
  import cv_pkg::*;
#(
    parameter  int unsigned ROWS  = 2048,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic                                   clk,
    input logic                                   rst_ni,
    input logic                                   enable,
    input logic [SCRUB_INTERVAL_W-1:0]            interval,
    input logic [SCRUB_INTERVAL_W-1:0]            timer,
    input logic                                   due,
    input logic [      SRAM_BANKS-1:0][      1:0] pending,
    input logic [      SRAM_BANKS-1:0][ROW_W-1:0] row_ptr,
    input logic [     SRAM_BANK_W-1:0]            pick,
    input logic                                   req_valid,
    input logic                                   req_overdue,
    input logic                                   req_take
);

  localparam logic [1:0] OVERDUE = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  // DUE GRID
  assert property (disable iff (!rst_ni) interval >= SCRUB_INTERVAL_W'(SCRUB_INTERVAL_MIN));
  assert property (disable iff (!rst_ni) due |=> timer == '0);
  // An interval written at the clock edge can reach the design one sample early.
  assert property (disable iff (!rst_ni) enable && !due && $past(
      enable
  ) |=> (timer == $past(
      timer
  ) + 1'b1) || (interval != $past(
      interval
  )));
  assert property (disable iff (!rst_ni) enable && (timer >= interval - 1'b1) |-> due);

  // BACKLOG
  // A bank is never two intervals behind, because an overdue row outranks lane traffic.
  for (genvar bank = 0; bank < SRAM_BANKS; bank++) begin : g_bank
    assert property (disable iff (!rst_ni) pending[bank] <= OVERDUE);
    assert property (disable iff (!rst_ni)
        req_take && (pick == SRAM_BANK_W'(bank)) |=>
        row_ptr[bank] == $past(
        row_ptr[bank]
    ) + 1'b1);
    assert property (disable iff (!rst_ni)
        !(req_take && (pick == SRAM_BANK_W'(bank))) |=> row_ptr[bank] == $past(
        row_ptr[bank]
    ));
  end

  // REQUESTS
  assert property (disable iff (!rst_ni) req_take |-> req_valid && (pending[pick] != '0));
  assert property (disable iff (!rst_ni) req_overdue |-> pending[pick] >= OVERDUE);
  assert property (disable iff (!rst_ni) !enable |-> !req_valid);

endmodule

bind cv_scrubber cv_scrubber_sva #(
    .ROWS(ROWS)
) u_scrubber_sva (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .enable     (enable_i),
    .interval   (interval),
    .timer      (patrol_q.timer),
    .due        (due),
    .pending    (patrol_q.pending),
    .row_ptr    (patrol_q.row_ptr),
    .pick       (pick),
    .req_valid  (req_valid_o),
    .req_overdue(req_overdue_o),
    .req_take   (req_take_i)
);
