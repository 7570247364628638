// Two-of-three release rule of one voter channel, in a form both Verilator and SymbiYosys take.
module cv_voter_channel_sva
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_ni,
    input logic [LANES-1:0]            vote_mask,
    input logic                        hold,
    input logic                        token_valid,
    input logic [LANES-1:0]            token,
    input logic [LANES-1:0]            head_valid,
    input logic [LANES-1:0][WIDTH-1:0] head,
    input logic [LANES-1:0]            pop,
    input logic                        release_valid,
    input logic                        accept,
    input logic [LANES-1:0][WIDTH-1:0] copy,
    input logic                        error,
    input logic                        grant
);

  // Every property is one expression, because the SymbiYosys front end takes no implication. The
  // rule binds with two or three lanes in the mask. A lone lane's beat is passed on by design.

  logic [1:0] mask_lanes;
  logic full_vote;
  logic [LANES-1:0] voting;  // named by the token, active and holding a beat
  logic [LANES-1:0] match;  // voting with the released value
  logic [1:0] match_lanes;
  logic [1:0] silent_lanes;
  logic [LANES-1:0][LANES-1:0] same_beat;
  logic majority;
  logic two_lanes;

  assign mask_lanes = 2'(vote_mask[0]) + 2'(vote_mask[1]) + 2'(vote_mask[2]);
  assign full_vote  = (mask_lanes == 2'd3);

  // VOTE SEEN FROM THE LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign voting[lane] = token[lane] && vote_mask[lane] && head_valid[lane];
    assign match[lane]  = voting[lane] && (head[lane] == copy[0]);
    for (genvar other = 0; other < LANES; other++) begin : g_other
      assign same_beat[lane][other] = voting[lane] && voting[other] && (head[lane] == head[other]);
    end
  end

  assign match_lanes = 2'(match[0]) + 2'(match[1]) + 2'(match[2]);
  assign silent_lanes = 2'(vote_mask[0] && !voting[0]) + 2'(vote_mask[1] && !voting[1]) +
      2'(vote_mask[2] && !voting[2]);

  // Two active lanes agree on a beat, or two active lanes agree that the slot has none.
  assign majority = same_beat[0][1] || same_beat[0][2] || same_beat[1][2] || (silent_lanes >= 2'd2);

  assign two_lanes = (mask_lanes >= 2'd2);

  // RELEASE
  release_two_agree :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !release_valid || (match_lanes >= 2'd2 && copy[1] == copy[0] && copy[2] == copy[0]));

  release_dmr_both_agree :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !release_valid || full_vote || match == vote_mask);

  release_pops_agreeing_lanes :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !(release_valid && accept) || (pop & match) == match);

  pop_only_valid_heads :
  assert property (@(posedge clk) disable iff (!rst_ni) (pop & ~head_valid) == '0);

  // NO MAJORITY
  no_majority_no_release :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !token_valid || majority || (!release_valid && pop == '0));

  no_majority_reported :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !token_valid || hold || majority || error);

  error_only_without_majority :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !two_lanes || !error || (token_valid && !majority && !release_valid && pop == '0));

  // HOLD
  hold_stops_channel :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !hold || (!release_valid && !error && pop == '0 && !grant));

endmodule

bind cv_voter_channel cv_voter_channel_sva #(
    .WIDTH(WIDTH)
) u_cv_voter_channel_sva (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .vote_mask    (vote_mask_i),
    .hold         (hold_i),
    .token_valid  (head_token_valid),
    .token        (head_token),
    .head_valid   (head_valid_i),
    .head         (head_i),
    .pop          (pop_o),
    .release_valid(release_o),
    .accept       (accept_i),
    .copy         (copy_o),
    .error        (error_o),
    .grant        (grant_o)
);
