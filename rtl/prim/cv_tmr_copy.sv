// One kept copy of a triplicated register.
(* keep_hierarchy *)
module cv_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* keep *) logic [WIDTH-1:0] copy_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      copy_q <= RESET_VALUE;
    end else begin
      copy_q <= d_i;
    end
  end

  assign q_o = copy_q;

endmodule
