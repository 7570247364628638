// Release and output stages of one egress channel, each held in three voted copies.
module cv_egress_stage
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_por_ni,
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic [LANES-1:0][WIDTH-1:0] in_copy_i,
    output logic                        release_valid_o,
    output logic                        port_valid_o,
    input  logic                        port_ready_i,
    output logic [WIDTH-1:0]            port_payload_o,
    output logic                        corrected_o
);

  logic release_valid;
  logic output_valid;
  logic release_load;
  logic release_move;
  logic [1:0] valid_d;
  logic [1:0] valid_q;
  logic valid_corrected;

  logic [LANES-1:0][WIDTH-1:0] release_copy;
  logic [LANES-1:0][WIDTH-1:0] release_voted;
  logic [LANES-1:0][WIDTH-1:0] output_copy;
  logic [LANES-1:0][WIDTH-1:0] output_voted;

  // HANDSHAKES
  // Both accept terms use the port READY directly, so a stall frees the stages in the same cycle.
  assign in_ready_o   = !release_valid || !output_valid || port_ready_i;
  assign release_load = in_valid_i && in_ready_o;
  assign release_move = release_valid && (!output_valid || port_ready_i);

  assign valid_d[1]   = release_load || (release_valid && !release_move);
  assign valid_d[0]   = release_move || (output_valid && !port_ready_i);

  cv_tmr_reg #(
      .WIDTH(2)
  ) u_valid (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (valid_d),
      .q_o        (valid_q),
      .corrected_o(valid_corrected)
  );

  assign release_valid = valid_q[1];
  assign output_valid  = valid_q[0];

  // PAYLOAD COPIES
  for (genvar copy = 0; copy < LANES; copy++) begin : g_copy
    cv_vote3 #(
        .WIDTH(WIDTH)
    ) u_release_vote (
        .a_i(release_copy[0]),
        .b_i(release_copy[1]),
        .c_i(release_copy[2]),
        .y_o(release_voted[copy])
    );

    cv_tmr_copy #(
        .WIDTH(WIDTH)
    ) u_release_copy (
        .clk   (clk),
        .rst_ni(rst_por_ni),
        .d_i   (release_load ? in_copy_i[copy] : release_voted[copy]),
        .q_o   (release_copy[copy])
    );

    cv_vote3 #(
        .WIDTH(WIDTH)
    ) u_output_vote (
        .a_i(output_copy[0]),
        .b_i(output_copy[1]),
        .c_i(output_copy[2]),
        .y_o(output_voted[copy])
    );

    cv_tmr_copy #(
        .WIDTH(WIDTH)
    ) u_output_copy (
        .clk   (clk),
        .rst_ni(rst_por_ni),
        .d_i   (release_move ? release_voted[copy] : output_voted[copy]),
        .q_o   (output_copy[copy])
    );
  end

  // PORT
  cv_vote3 #(
      .WIDTH(WIDTH)
  ) u_port_vote (
      .a_i(output_copy[0]),
      .b_i(output_copy[1]),
      .c_i(output_copy[2]),
      .y_o(port_payload_o)
  );

  assign port_valid_o = output_valid;
  assign release_valid_o = release_valid;

  assign corrected_o = valid_corrected
      || (release_copy[0] != release_copy[1]) || (release_copy[0] != release_copy[2])
      || (output_copy[0] != output_copy[1]) || (output_copy[0] != output_copy[2]);

endmodule
