// Power-on fill of every bank with zero rows and the SRAM ready flag.
module cv_sram_fill #(
    parameter  int unsigned ROWS  = 2048,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic             clk,
    input  logic             rst_por_ni,
    input  logic             rst_ni,
    output logic             fill_o,
    output logic [ROW_W-1:0] fill_row_o,
    output logic             ready_o,
    output logic             tmr_corrected_o
);

  typedef struct packed {
    logic             active;
    logic [ROW_W-1:0] row;
  } fill_t;

  localparam fill_t FILL_RESET = '{active: 1'b1, row: '0};

  fill_t fill_q;
  fill_t fill_d;
  logic ready_q;
  logic [1:0] corrected;

  // FILL COUNTER
  // Reset only at power-on, so a supervisor reset neither restarts nor cuts the fill.
  always_comb begin
    fill_d = fill_q;
    if (fill_q.active) begin
      fill_d.row = fill_q.row + 1'b1;
      if (fill_q.row == ROW_W'(ROWS - 1)) begin
        fill_d.active = 1'b0;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH      ($bits(fill_t)),
      .RESET_VALUE(FILL_RESET)
  ) u_fill (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (fill_d),
      .q_o        (fill_q),
      .corrected_o(corrected[0])
  );

  // READY FLAG
  cv_tmr_reg #(
      .WIDTH(1)
  ) u_ready (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (!fill_q.active),
      .q_o        (ready_q),
      .corrected_o(corrected[1])
  );

  assign fill_o = fill_q.active;
  assign fill_row_o = fill_q.row;
  assign ready_o = ready_q;
  assign tmr_corrected_o = |corrected;

endmodule
