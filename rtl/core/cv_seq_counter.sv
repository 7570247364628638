// Triplicated 32-bit cycle counter split into two 16-bit halves for timing.
module cv_seq_counter (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        count_i,
    output logic [31:0] value_o,
    output logic        tmr_corrected_o
);

  localparam int unsigned HALF_W = 16;

  logic [1:0][HALF_W-1:0] value_q;
  logic [1:0][HALF_W-1:0] value_d;

  // The upper half steps on an all-ones lower half, so no carry runs through 32 bits.
  always_comb begin
    value_d = value_q;
    if (clear_i) begin
      value_d = '0;
    end else if (count_i) begin
      value_d[0] = value_q[0] + 1'b1;
      if (value_q[0] == '1) begin
        value_d[1] = value_q[1] + 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH(2 * HALF_W)
  ) u_value (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (value_d),
      .q_o        (value_q),
      .corrected_o(tmr_corrected_o)
  );

  assign value_o = value_q;

endmodule
