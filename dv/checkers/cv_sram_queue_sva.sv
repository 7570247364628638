// Assertions on an SRAM queue's count, flags and waiting head.
module cv_sram_queue_sva #(
    parameter  int unsigned WIDTH     = 8,
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned CHECKED_W = 0,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_ni,
    input logic               push_i,
    input logic               pop_i,
    input logic [  WIDTH-1:0] head_o,
    input logic               empty_o,
    input logic               full_o,
    input logic [COUNT_W-1:0] count_o
);

  default clocking cb @(posedge clk);
  endclocking

  // FLAGS
  assert property (disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));
  assert property (disable iff (!rst_ni) empty_o == (count_o == '0));
  assert property (disable iff (!rst_ni) full_o == (count_o == COUNT_W'(DEPTH)));

  // COUNT
  assert property (disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) + COUNT_W'($past(
      push_i && !full_o
  )) - COUNT_W'($past(
      pop_i && !empty_o
  )));

  // WAITING HEAD
  // The checked field sits in three copies, so a single upset never moves it while it waits.
  if (CHECKED_W > 0) begin : g_checked
    assert property (disable iff (!rst_ni) !empty_o && !pop_i |=> head_o[CHECKED_W-1:0] == $past(
        head_o[CHECKED_W-1:0]
    ));
  end

endmodule

bind cv_sram_queue cv_sram_queue_sva #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .CHECKED_W(CHECKED_W)
) u_sva (
    .clk    (clk),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .pop_i  (pop_i),
    .head_o (head_o),
    .empty_o(empty_o),
    .full_o (full_o),
    .count_o(count_o)
);
