// Two-flop synchronizer for asynchronous level inputs.
(* keep_hierarchy *)
module cv_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Synchronizer flops carry no reset so a reset input can pass through them. They take the
  // input value within STAGES cycles and never need an initial value.
  (* async_reg = "true" *) logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q[0] <= d_i;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
  end

  assign q_o = stage_q[STAGES-1];

endmodule
