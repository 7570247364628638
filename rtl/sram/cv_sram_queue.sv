// First-in first-out queue whose pointers and count are triplicated.
module cv_sram_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] head_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               tmr_corrected_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef struct packed {
    logic [PTR_W-1:0]   read_ptr;
    logic [PTR_W-1:0]   write_ptr;
    logic [COUNT_W-1:0] count;
  } pointers_t;

  pointers_t pointers_q;
  pointers_t pointers_d;
  logic [DEPTH-1:0][WIDTH-1:0] slot_q;
  logic push_ok;
  logic pop_ok;

  assign push_ok = push_i && (pointers_q.count != COUNT_W'(DEPTH));
  assign pop_ok  = pop_i && (pointers_q.count != '0);

  // POINTERS
  always_comb begin
    pointers_d = pointers_q;
    if (push_ok) begin
      pointers_d.write_ptr = (pointers_q.write_ptr == PTR_W'(DEPTH - 1)) ? '0 :
          pointers_q.write_ptr + 1'b1;
    end
    if (pop_ok) begin
      pointers_d.read_ptr = (pointers_q.read_ptr == PTR_W'(DEPTH - 1)) ? '0 :
          pointers_q.read_ptr + 1'b1;
    end
    pointers_d.count = pointers_q.count + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
  end

  cv_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointers (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pointers_d),
      .q_o        (pointers_q),
      .corrected_o(tmr_corrected_o)
  );

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_ok) begin
      slot_q[pointers_q.write_ptr] <= push_data_i;
    end
  end

  assign head_o  = slot_q[pointers_q.read_ptr];
  assign empty_o = (pointers_q.count == '0);
  assign full_o  = (pointers_q.count == COUNT_W'(DEPTH));
  assign count_o = pointers_q.count;

endmodule
