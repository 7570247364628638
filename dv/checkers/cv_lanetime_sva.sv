// Checks that every lane sees the same READY, interrupts, halt and reset at one lane-relative cycle.
module cv_lanetime_sva #(
    parameter int unsigned LANES = 3,
    parameter int unsigned IRQ_W = 16,
    parameter int unsigned MAX_OFFSET = 3
) (
    input logic clk,
    input logic rst_ni,
    input logic enable_i,  // low to skip a window, for example around a supervisor reset
    input logic [LANES-1:0][1:0] offset_i,  // active lane offsets
    input logic [LANES-1:0] mask_i,  // vote mask
    input logic [LANES-1:0] lane_awready_o,
    input logic [LANES-1:0] lane_wready_o,
    input logic [LANES-1:0] lane_arready_o,
    input logic [LANES-1:0] lane_rvalid_o,
    input logic [LANES-1:0] lane_bvalid_o,
    input logic [LANES-1:0][IRQ_W-1:0] lane_irq_o,
    input logic [LANES-1:0] lane_halt_o,
    input logic [LANES-1:0] lane_reset_o
);

  localparam int unsigned SIGNAL_W = IRQ_W + 7;
  localparam int unsigned DEPTH = MAX_OFFSET + 1;

  // COMMON-TIME ALIGNMENT
  // Lane i's sample of lane-relative c lands at c + O_i, so each lane is delayed by MAX_OFFSET - O_i.
  logic [LANES-1:0][SIGNAL_W-1:0] sample;
  logic [LANES-1:0][DEPTH-1:0][SIGNAL_W-1:0] delay_q;
  logic [LANES-1:0][SIGNAL_W-1:0] aligned;
  logic [LANES-1:0][1:0] offset_q;
  logic [LANES-1:0] mask_q;
  logic [3:0] settle_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_align
    assign sample[lane] = {
      lane_awready_o[lane],
      lane_wready_o[lane],
      lane_arready_o[lane],
      lane_rvalid_o[lane],
      lane_bvalid_o[lane],
      lane_irq_o[lane],
      lane_halt_o[lane],
      lane_reset_o[lane]
    };

    always_ff @(posedge clk) begin
      delay_q[lane][0] <= sample[lane];
      for (int stage = 1; stage < DEPTH; stage++) begin
        delay_q[lane][stage] <= delay_q[lane][stage-1];
      end
    end

    assign aligned[lane] = (offset_i[lane] == 2'(MAX_OFFSET)) ? sample[lane] :
        delay_q[lane][MAX_OFFSET-1-int'(offset_i[lane])];
  end

  // Offsets or mask that just changed leave a window of mixed samples behind.
  always_ff @(posedge clk) begin
    offset_q <= offset_i;
    mask_q <= mask_i;
    if (!rst_ni || offset_q != offset_i || mask_q != mask_i) begin
      settle_q <= 4'(DEPTH + 1);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 4'd1;
    end
  end

  // EQUAL ACROSS LANES
  for (genvar first = 0; first < LANES; first++) begin : g_first
    for (genvar second = first + 1; second < LANES; second++) begin : g_second
      a_lane_time :
      assert property (@(posedge clk) disable iff (!rst_ni || !enable_i || settle_q != '0)
                       mask_i[first] && mask_i[second] |-> aligned[first] == aligned[second])
      else
        $error(
            "LANETIME: lanes %0d and %0d differ at one lane-relative cycle: %h vs %h",
            first,
            second,
            aligned[first],
            aligned[second]
        );
    end
  end

endmodule
