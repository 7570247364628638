// Test plan cover points read from the hold buffer's beat store.

module cv_cover_points_hold (
    input logic clk,
    input logic rst_ni,
    input logic out_valid,
    input logic out_ready,
    input logic out_error
);

  cp_held_beat_ue :
  cover property (@(posedge clk) disable iff (!rst_ni) out_valid && out_ready && out_error);

endmodule

bind cv_hold_beats cv_cover_points_hold u_cover_points_hold (
    .clk      (clk),
    .rst_ni   (rst_por_ni),
    .out_valid(out_valid_o),
    .out_ready(out_ready_i),
    .out_error(out_error_o)
);
