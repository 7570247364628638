// Programmable delay of zero to MAX_DELAY cycles, one per lane offset.
module cv_lane_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned MAX_DELAY = cv_pkg::MAX_OFFSET,
    parameter int unsigned DELAY_W = cv_pkg::OFFSET_W,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic [DELAY_W-1:0] delay_i,
    input  logic [  WIDTH-1:0] d_i,
    output logic [  WIDTH-1:0] q_o
);

  logic [MAX_DELAY:0][WIDTH-1:0] tap;

  assign tap[0] = d_i;

  for (genvar stage = 1; stage <= MAX_DELAY; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_ni) begin
        tap[stage] <= RESET_VALUE;
      end else begin
        tap[stage] <= tap[stage-1];
      end
    end
  end

  assign q_o = tap[delay_i];

endmodule
