// Register with load enable that synthesis keeps apart from any equal register.
(* keep_hierarchy *)
module cv_keep_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* keep *) logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk) begin
    if (en_i) begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

endmodule
