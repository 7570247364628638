// Device-bound queue of voted beats in three plain copies between the vote and the egress.
module cv_router_queue
  import cv_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = DEVICE_QUEUE_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  logic [  LANES-1:0][WIDTH-1:0] in_copy_i,
    input  logic                          out_ready_i,
    output logic                          out_take_o,
    output logic                          empty_o,
    output logic [  LANES-1:0][WIDTH-1:0] head_copy_o,
    output logic [COUNT_W-1:0]            count_o,
    output logic                          corrected_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef struct packed {
    logic               empty;
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } queue_state_t;

  queue_state_t state_q;
  queue_state_t state_d;
  logic [DEPTH-1:0][LANES-1:0][WIDTH-1:0] slot_q;
  logic full;
  logic take;
  logic pass;
  logic push;
  logic pop;

  // HANDSHAKES
  // The beat that passes an empty queue is selected outside (cv_router_pass), so apart from the
  // take flag every input here ends in a register and every output starts from one.
  assign full = (state_q.count == COUNT_W'(DEPTH));
  assign take = in_valid_i && !full;
  assign pass = state_q.empty && out_ready_i;
  assign push = take && !pass;
  assign pop = !state_q.empty && out_ready_i;

  assign in_ready_o = !full;
  assign out_take_o = (!state_q.empty || in_valid_i) && out_ready_i;

  // POINTERS, COUNT AND EMPTY FLAG
  always_comb begin
    state_d = state_q;
    if (push) begin
      state_d.write_ptr = (state_q.write_ptr == PTR_W'(DEPTH - 1)) ? '0 : state_q.write_ptr + 1'b1;
    end
    if (pop) begin
      state_d.read_ptr = (state_q.read_ptr == PTR_W'(DEPTH - 1)) ? '0 : state_q.read_ptr + 1'b1;
    end
    state_d.count = state_q.count + COUNT_W'(push) - COUNT_W'(pop);
    state_d.empty = (state_d.count == '0);
  end

  cv_tmr_reg #(
      .WIDTH($bits(queue_state_t)),
      .RESET_VALUE({1'b1, {($bits(queue_state_t) - 1) {1'b0}}})
  ) u_state (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected_o)
  );

  // SLOTS
  // The voted beat is written on every take, whether or not it also passes straight through, so
  // that the READY of the egress stays off the slot enables.
  always_ff @(posedge clk) begin
    if (take) begin
      slot_q[state_q.write_ptr] <= in_copy_i;
    end
  end

  assign head_copy_o = slot_q[state_q.read_ptr];
  assign empty_o = state_q.empty;
  assign count_o = state_q.count;

endmodule
