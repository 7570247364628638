// Cover points of the release bound, bound into the hold-buffer harness.
module cv_hold_release_reach (
    input logic       clk,
    input logic       rst_por_ni,
    input logic       due,
    input logic [1:0] aw_sent,
    input logic [4:0] wait_count
);

  // The count of serviced cycles grows while a committed, wholly placed write still owes beats.
  due_after_aw_waits :
  cover property (@(posedge clk) disable iff (!rst_por_ni)
      due && aw_sent != '0 && wait_count >= 5'd4);

endmodule

bind cv_hold_buffer_fv cv_hold_release_reach u_release_reach (
    .clk       (clk),
    .rst_por_ni(rst_por_ni),
    .due       (u_release.due),
    .aw_sent   (u_release.aw_sent_q),
    .wait_count(5'(u_release.wait_q))
);
