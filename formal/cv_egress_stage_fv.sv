// Formal harness of one egress stage with a narrow payload.
module cv_egress_stage_fv
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 4
) (
    input logic                        clk,
    input logic                        rst_por_ni,
    input logic                        watch,
    input logic                        in_valid,
    input logic [LANES-1:0][WIDTH-1:0] in_copy,
    input logic                        port_ready
);

  logic first_cycle = 1'b1;
  logic in_ready;
  logic release_valid;
  logic port_valid;
  logic [WIDTH-1:0] port_payload;
  logic corrected;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_por_ni);
    end
  end

  cv_egress_stage #(
      .WIDTH(WIDTH)
  ) u_stage (
      .clk            (clk),
      .rst_por_ni     (rst_por_ni),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_copy_i      (in_copy),
      .release_valid_o(release_valid),
      .port_valid_o   (port_valid),
      .port_ready_i   (port_ready),
      .port_payload_o (port_payload),
      .corrected_o    (corrected)
  );

  // WATCHED BEAT
  cv_egress_stage_sva #(
      .WIDTH(WIDTH)
  ) u_release (
      .clk         (clk),
      .rst_por_ni  (rst_por_ni),
      .watch       (watch),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_copy     (in_copy),
      .port_valid  (port_valid),
      .port_ready  (port_ready),
      .port_payload(port_payload)
  );

endmodule
