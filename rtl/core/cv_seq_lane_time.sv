// Active lane offsets and skew, loaded at every restart from the members of the new vote.
module cv_seq_lane_time
  import cv_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              load_i,
    input  logic [   LANES-1:0]               members_i,
    input  logic [   LANES-1:0][OFFSET_W-1:0] lane_offset_i,
    output logic [   LANES-1:0][OFFSET_W-1:0] offset_o,
    output logic [OFFSET_W-1:0]               skew_o,
    output logic                              tmr_corrected_o
);

  localparam logic [LANES-1:0][OFFSET_W-1:0] OFFSET_RESET = {2'd2, 2'd1, 2'd0};
  localparam logic [OFFSET_W-1:0] SKEW_RESET = 2'd2;

  typedef struct packed {
    logic [LANES-1:0][OFFSET_W-1:0] offset;
    logic [OFFSET_W-1:0]            skew;
  } lane_time_t;

  lane_time_t lane_time_q;
  lane_time_t lane_time_d;

  always_comb begin
    lane_time_d.offset = lane_offset_i;
    lane_time_d.skew   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (members_i[lane] && (lane_offset_i[lane] > lane_time_d.skew)) begin
        lane_time_d.skew = lane_offset_i[lane];
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH      ($bits(lane_time_t)),
      .RESET_VALUE({OFFSET_RESET, SKEW_RESET})
  ) u_lane_time (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (load_i),
      .d_i        (lane_time_d),
      .q_o        (lane_time_q),
      .corrected_o(tmr_corrected_o)
  );

  assign offset_o = lane_time_q.offset;
  assign skew_o   = lane_time_q.skew;

endmodule
