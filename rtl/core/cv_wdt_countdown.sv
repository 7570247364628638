// Triplicated 32-bit down counter of the watchdog, split into two 16-bit halves for timing.
module cv_wdt_countdown (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        load_i,
    input  logic [31:0] value_i,
    input  logic        count_i,
    output logic        zero_o,
    output logic        last_o,
    output logic        tmr_corrected_o
);

  localparam int unsigned HALF_W = 16;

  logic [1:0][HALF_W-1:0] remaining_q;
  logic [1:0][HALF_W-1:0] remaining_d;

  assign zero_o = (remaining_q == '0);
  assign last_o = (remaining_q == 32'd1);

  // The upper half steps on an all-zero lower half, so no borrow runs through 32 bits.
  always_comb begin
    remaining_d = remaining_q;
    if (load_i) begin
      remaining_d = value_i;
    end else if (count_i && !zero_o) begin
      remaining_d[0] = remaining_q[0] - 1'b1;
      if (remaining_q[0] == '0) begin
        remaining_d[1] = remaining_q[1] - 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH(2 * HALF_W)
  ) u_remaining (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (remaining_d),
      .q_o        (remaining_q),
      .corrected_o(tmr_corrected_o)
  );

endmodule
