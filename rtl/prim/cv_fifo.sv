// Flop-based first-in first-out queue with a registered head.
module cv_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] head_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push_ok;
  logic pop_ok;

  assign push_ok = push_i && (count_q != COUNT_W'(DEPTH));
  assign pop_ok  = pop_i && (count_q != '0);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_ni || clear_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_ok) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_ok) begin
      slot_q[write_ptr_q] <= push_data_i;
    end
  end

  assign head_o  = slot_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

endmodule
