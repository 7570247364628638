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
    input logic [COUNT_W-1:0] count_o,
    input logic               head_load,
    input logic               slot_uncorrectable,
    input logic               uncorrectable_o,
    input logic               uncorrectable_new_o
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

  // POISONED HEAD
  // The decoder's verdict moves into the head with its entry and leaves with it.
  assert property (disable iff (!rst_ni) uncorrectable_o |-> !empty_o);
  assert property (disable iff (!rst_ni) uncorrectable_new_o |-> uncorrectable_o);
  assert property (disable iff (!rst_ni) head_load |=> uncorrectable_o == $past(
      slot_uncorrectable
  ));
  assert property (disable iff (!rst_ni) head_load |=> uncorrectable_new_o == $past(
      slot_uncorrectable
  ));
  assert property (disable iff (!rst_ni)
      uncorrectable_o && !head_load && !pop_i |=> uncorrectable_o && !uncorrectable_new_o);
  if (CHECKED_W == 0 || DEPTH < 2) begin : g_never
    assert property (disable iff (!rst_ni) !uncorrectable_o);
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
    .count_o(count_o),
    .head_load(head_load),
    .slot_uncorrectable(slot_uncorrectable),
    .uncorrectable_o(uncorrectable_o),
    .uncorrectable_new_o(uncorrectable_new_o)
);
