// Small queue whose entries, pointers and count are triplicated registers.
module cv_voter_queue #(
    parameter  int unsigned WIDTH   = 3,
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
    output logic [COUNT_W-1:0] count_o,
    output logic               corrected_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [DEPTH-1:0] entry_corrected;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] read_ptr_d;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] write_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic read_corrected;
  logic write_corrected;
  logic count_corrected;
  logic push_ok;
  logic pop_ok;

  assign push_ok = push_i && (count_q != COUNT_W'(DEPTH));
  assign pop_ok  = pop_i && (count_q != '0);

  // POINTERS AND COUNT
  always_comb begin
    read_ptr_d = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d = count_q + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    if (push_ok) begin
      write_ptr_d = (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop_ok) begin
      read_ptr_d = (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
    end
    if (clear_i) begin
      read_ptr_d = '0;
      write_ptr_d = '0;
      count_d = '0;
    end
  end

  cv_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_read_ptr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (read_ptr_d),
      .q_o        (read_ptr_q),
      .corrected_o(read_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_write_ptr (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (write_ptr_d),
      .q_o        (write_ptr_q),
      .corrected_o(write_corrected)
  );

  cv_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (count_d),
      .q_o        (count_q),
      .corrected_o(count_corrected)
  );

  // ENTRIES
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    cv_tmr_reg #(
        .WIDTH(WIDTH)
    ) u_entry (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .en_i       (push_ok && (write_ptr_q == PTR_W'(entry))),
        .d_i        (push_data_i),
        .q_o        (entry_q[entry]),
        .corrected_o(entry_corrected[entry])
    );
  end

  assign head_o = entry_q[read_ptr_q];
  assign count_o = count_q;
  assign corrected_o = read_corrected || write_corrected || count_corrected || (|entry_corrected);

endmodule
