// Device writes taken by the hold buffer are placed before they are answered, and answered once.
module cv_hold_answered_sva
  import cv_pkg::*;
#(
    localparam int unsigned COUNT_W = HOLD_WRITE_IDX_W + 3
) (
    input logic                   clk,
    input logic                   rst_ni,
    input logic                   aw_valid,
    input logic                   aw_ready,
    input axi_ax_t [   LANES-1:0] aw_copy,
    input logic                   w_valid,
    input logic                   w_ready,
    input axi_w_t  [   LANES-1:0] w_copy,
    input logic                   b_valid,
    input logic                   b_ready,
    input logic    [AXI_ID_W-1:0] b_id,
    input logic                   resp_idle
);

  // The rollback's discard relies on this together with the order tables: every write the buffer
  // took since the last supervisor reset holds its order-table entry until its B has reached the
  // merge, and it is wholly placed by then. A supervisor reset drops what is owed on both sides.
  logic [AXI_IDS-1:0][COUNT_W-1:0] unanswered_q;  // writes taken without a B to the merge, per ID
  logic [COUNT_W-1:0] unanswered_all;
  logic [COUNT_W-1:0] unplaced_q;  // writes taken whose last W beat has not come
  axi_ax_t aw_voted;
  logic w_last;
  logic aw_take;
  logic last_take;
  logic b_take;

  assign aw_voted = (aw_copy[0] & aw_copy[1]) | (aw_copy[0] & aw_copy[2])
      | (aw_copy[1] & aw_copy[2]);
  assign w_last = (w_copy[0].last && w_copy[1].last) || (w_copy[0].last && w_copy[2].last)
      || (w_copy[1].last && w_copy[2].last);
  assign aw_take = aw_valid && aw_ready;
  assign last_take = w_valid && w_ready && w_last;
  assign b_take = b_valid && b_ready;

  always_comb begin
    unanswered_all = '0;
    for (int unsigned id = 0; id < AXI_IDS; id++) begin
      unanswered_all = unanswered_all + unanswered_q[id];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
      unplaced_q   <= '0;
    end else begin
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        unanswered_q[id] <= unanswered_q[id] + COUNT_W'(aw_take && aw_voted.id == AXI_ID_W'(id))
            - COUNT_W'(b_take && b_id == AXI_ID_W'(id));
      end
      unplaced_q <= unplaced_q + COUNT_W'(aw_take) - COUNT_W'(last_take);
    end
  end


  answer_owed :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !(b_take && unanswered_q[b_id] == '0) && !(last_take && unplaced_q == '0));

  // Writes are placed in the order they are taken, so this says every answered write is placed.
  answer_after_place :
  assert property (@(posedge clk) disable iff (!rst_ni) unplaced_q <= unanswered_all);

  // The step the discard takes from the sequencer's drain flags
  answered_when_idle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !resp_idle || (unanswered_all == '0 && unplaced_q == '0));

endmodule

`ifndef FORMAL
bind cv_top cv_hold_answered_sva u_cv_hold_answered_sva (
    .clk      (clk),
    .rst_ni   (rst_sys_n),
    .aw_valid (device_voted.aw_valid),
    .aw_ready (device_voted.aw_ready),
    .aw_copy  (device_voted.aw_copy),
    .w_valid  (device_voted.w_valid),
    .w_ready  (device_voted.w_ready),
    .w_copy   (device_voted.w_copy),
    .b_valid  (held_rsp.b_valid),
    .b_ready  (held_rsp.b_ready),
    .b_id     (held_rsp.b.id),
    .resp_idle(drain.resp_idle)
);
`endif
