// Triplicated queue of voted AW destinations that steers the W beats of each burst.
module cv_router_steer
  import cv_pkg::*;
#(
    localparam int unsigned DEPTH   = ORDER_ENTRIES,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic  clk,
    input  logic  rst_ni,
    input  logic  push_i,
    input  dest_e push_dest_i,
    input  logic  pop_i,
    output logic  valid_o,
    output dest_e head_o,
    output logic  full_o,
    output logic  corrected_o
);

  typedef struct packed {
    logic [DEPTH-1:0]   dest;
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } steer_state_t;

  steer_state_t state_q;
  steer_state_t state_d;
  logic push_ok;
  logic pop_ok;

  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("cv_router_steer needs a power-of-two depth");
  end

  assign valid_o = (state_q.count != '0);
  assign full_o  = (state_q.count == COUNT_W'(DEPTH));
  assign head_o  = dest_e'(state_q.dest[state_q.read_ptr]);
  assign push_ok = push_i && !full_o;
  assign pop_ok  = pop_i && valid_o;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    if (push_ok) begin
      state_d.dest[state_q.write_ptr] = push_dest_i;
      state_d.write_ptr = state_q.write_ptr + 1'b1;
    end
    if (pop_ok) begin
      state_d.read_ptr = state_q.read_ptr + 1'b1;
    end
    state_d.count = state_q.count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
  end

  cv_tmr_reg #(
      .WIDTH($bits(steer_state_t))
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected_o)
  );

endmodule
