// Device queue head, or the voted beat itself while its queue is empty.
module cv_router_pass
  import cv_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic                        in_valid_i,
    input  logic [LANES-1:0][WIDTH-1:0] in_copy_i,
    input  logic                        queue_empty_i,
    input  logic [LANES-1:0][WIDTH-1:0] queue_head_i,
    output logic                        out_valid_o,
    output logic [LANES-1:0][WIDTH-1:0] out_copy_o
);

  // The empty flag is voted, so an upset copy of it cannot switch one copy of the beat alone
  assign out_valid_o = !queue_empty_i || in_valid_i;

  for (genvar copy = 0; copy < LANES; copy++) begin : g_head
    assign out_copy_o[copy] = queue_empty_i ? in_copy_i[copy] : queue_head_i[copy];
  end

endmodule
