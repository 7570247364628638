// Formal harness of one voter channel with narrow payloads and a shallow token queue.
module cv_voter_channel_fv
  import cv_pkg::*;
#(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                           clk,
    input logic                           rst_ni,
    input logic                           restart,
    input logic [   LANES-1:0]            vote_mask,
    input logic [OFFSET_W-1:0]            skew,
    input logic                           hold,
    input logic                           grant_allow,
    input logic [   LANES-1:0]            arrive,
    input logic [   LANES-1:0]            head_valid,
    input logic [   LANES-1:0][WIDTH-1:0] head,
    input logic                           accept
);

  logic first_cycle = 1'b1;

  logic grant;
  logic [COUNT_W:0] pending;
  logic slot_granted;
  logic slot_beat;
  logic [LANES-1:0] pop;
  logic release_valid;
  logic [LANES-1:0][WIDTH-1:0] copy;
  logic error;
  logic odd;
  logic [LANE_W-1:0] odd_lane;
  logic odd_stray;
  logic corrected;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

  cv_voter_channel #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_channel (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .vote_mask_i   (vote_mask),
      .skew_i        (skew),
      .hold_i        (hold),
      .grant_allow_i (grant_allow),
      .grant_o       (grant),
      .pending_o     (pending),
      .slot_granted_o(slot_granted),
      .slot_beat_o   (slot_beat),
      .arrive_i      (arrive),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .pop_o         (pop),
      .release_o     (release_valid),
      .accept_i      (accept),
      .copy_o        (copy),
      .error_o       (error),
      .odd_o         (odd),
      .odd_lane_o    (odd_lane),
      .odd_stray_o   (odd_stray),
      .corrected_o   (corrected)
  );

endmodule
