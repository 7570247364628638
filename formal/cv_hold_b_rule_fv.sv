// Rules of the hold buffer's neighbours, for its formal harnesses.
module cv_hold_b_rule_fv
  import cv_pkg::*;
#(
    localparam int unsigned DEPTH  = 1 << $clog2(HOLD_WRITES + MAX_OUTSTANDING),
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned OPEN_W = $clog2(MAX_OUTSTANDING + 1) + 1
) (
    input logic                clk,
    input logic                rst_por_ni,
    input logic                rst_ni,
    input logic                voted_aw_valid,
    input logic                voted_aw_ready,
    input logic                merge_b_valid,
    input logic                merge_b_ready,
    input logic                aw_valid,
    input logic                aw_ready,
    input logic                aw_held,
    input logic [AXI_ID_W-1:0] aw_id,
    input logic                w_valid,
    input logic                w_ready,
    input logic                w_last,
    input logic                b_valid,
    input logic                b_ready,
    input logic                b_held,
    input logic [AXI_ID_W-1:0] b_id
);

  // Every device write holds an order-table entry from its vote until its B reaches the merge, so
  // at most MAX_OUTSTANDING of them are open at the buffer. Without this rule the buffer's count of
  // open direct writes could wrap.
  logic [OPEN_W:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_por_ni || !rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + (OPEN_W + 1)'(voted_aw_valid && voted_aw_ready)
          - (OPEN_W + 1)'(merge_b_valid && merge_b_ready);
    end
  end

  always_comb begin
    if (rst_por_ni && voted_aw_valid) begin
      assume (open_q < (OPEN_W + 1)'(MAX_OUTSTANDING));
    end
  end

  // The device answers a write after its last beat, and the egress drops a B whose ID has no
  // write open and every direct B in a supervisor reset and its drain, so the hold buffer never
  // sees such a B. Without this rule the buffer's count of open direct writes could wrap, and a
  // serviced cycle, which needs that count at zero, would never come. Bursts leave the device
  // side in AW order, so a list of the AWs sent tells which write a last beat ends. Held and
  // direct bursts are never owed together, so a supervisor reset clears a list of direct ones.
  typedef struct packed {
    logic                held;
    logic [AXI_ID_W-1:0] id;
  } sent_t;

  sent_t [DEPTH-1:0] sent_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [PTR_W:0] count_q;
  logic [1:0][AXI_IDS-1:0][OPEN_W-1:0] owed_q;  // writes whose last beat has left, direct and held
  logic aw_take;
  logic last_take;
  logic cut;
  logic direct_b;
  logic held_b;
  logic direct_done;
  logic held_done;

  assign aw_take = aw_valid && aw_ready;
  assign last_take = w_valid && w_ready && w_last;
  assign cut = !rst_ni && (read_q != write_q) && !sent_q[read_q].held;
  assign direct_b = b_valid && b_ready && !b_held;
  assign held_b = b_valid && b_ready && b_held;
  assign direct_done = last_take && !sent_q[read_q].held;
  assign held_done = last_take && !cut && sent_q[read_q].held;

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      sent_q  <= '0;
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= cut ? (PTR_W + 1)'(aw_take)
          : count_q + (PTR_W + 1)'(aw_take) - (PTR_W + 1)'(last_take);
      if (aw_take) begin
        sent_q[write_q] <= '{held: aw_held, id: aw_id};
        write_q <= write_q + 1'b1;
      end
      if (cut) begin
        read_q <= write_q;
      end else if (last_take) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        owed_q[0][id] <= !rst_ni ? '0 : owed_q[0][id]
            + OPEN_W'(direct_done && sent_q[read_q].id == AXI_ID_W'(id))
            - OPEN_W'(direct_b && b_id == AXI_ID_W'(id));
        owed_q[1][id] <= owed_q[1][id]
            + OPEN_W'(held_done && sent_q[read_q].id == AXI_ID_W'(id))
            - OPEN_W'(held_b && b_id == AXI_ID_W'(id));
      end
    end
  end

  always_comb begin
    if (rst_por_ni && b_valid) begin
      assume ((rst_ni || b_held) && owed_q[b_held][b_id] != '0);
    end
  end

  // The list never overflows, so the rule never drops a write it should know.
  rule_list_fits :
  assert property (@(posedge clk) disable iff (!rst_por_ni)
      count_q <= (PTR_W + 1)'(DEPTH) && !(last_take && !cut && count_q == '0));

endmodule
