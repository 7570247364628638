// Test plan cover point of the R correction in each lane's outbound register.

module cv_cover_points_outbound (
    input logic clk,
    input logic rst_ni,
    input logic rvalid,
    input logic r_corrected
);

  cp_outbound_r_corrected :
  cover property (@(posedge clk) disable iff (!rst_ni) rvalid && r_corrected);

endmodule

bind cv_lane_outbound cv_cover_points_outbound u_cover_points_outbound (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .rvalid     (rvalid_o),
    .r_corrected(u_r_decode.corrected_o)
);
