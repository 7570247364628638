// Triplicated register whose copies reload from their own majority voters every cycle.
module cv_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    localparam int unsigned COPIES = 3
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic [ WIDTH-1:0]            d_i,
    input  logic [COPIES-1:0][WIDTH-1:0] flip_i = '0,  // inverts bits of one copy's next value
    output logic [ WIDTH-1:0]            q_o,
    output logic                         corrected_o
);

  logic [COPIES-1:0][WIDTH-1:0] copy_q;
  logic [COPIES-1:0][WIDTH-1:0] voted;

  // COPIES WITH PRIVATE FEEDBACK VOTERS
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    cv_vote3 #(
        .WIDTH(WIDTH)
    ) u_vote (
        .a_i(copy_q[0]),
        .b_i(copy_q[1]),
        .c_i(copy_q[2]),
        .y_o(voted[copy])
    );

    cv_tmr_copy #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .clk   (clk),
        .rst_ni(rst_ni),
        .d_i   ((en_i ? d_i : voted[copy]) ^ flip_i[copy]),
        .q_o   (copy_q[copy])
    );
  end

  assign q_o = voted[0];
  assign corrected_o = (copy_q[0] != copy_q[1]) || (copy_q[0] != copy_q[2]);

endmodule
