// Assertions on the register file: APB completion, error responses and register invariants.
module cv_regfile_sva
  import cv_pkg::*;
#(
    parameter int unsigned COUNTERS = 12
) (
    input logic                                       clk,
    input logic                                       rst_ni,
    input logic                                       psel_i,
    input logic                                       penable_i,
    input logic                                       pwrite_i,
    input logic [      APB_ADDR_W-1:0]                word_addr,
    input logic [           LANES-1:0]                ctrl_wdata,
    input logic                                       ctrl_strb,
    input logic                                       pready_o,
    input logic [      APB_DATA_W-1:0]                prdata_o,
    input logic                                       pslverr_o,
    input logic [           LANES-1:0]                lane_enable,
    input logic [SCRUB_INTERVAL_W-1:0]                scrub_interval,
    input logic [        IRQ_BITS-1:0]                irq_status,
    input logic [        IRQ_BITS-1:0]                irq_enable,
    input logic                                       irq_error_o,
    input logic [        COUNTERS-1:0][COUNTER_W-1:0] counter
);

  logic access;
  logic listed;
  logic [COUNTERS-1:0] counter_written;

  assign access = psel_i && penable_i;

  // The map is restated here from the register table instead of taken from the design.
  always_comb begin
    listed = 1'b0;
    for (int offset = 'h000; offset <= 'h018; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h020; offset <= 'h024; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h040; offset <= 'h058; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h060; offset <= 'h070; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
    for (int offset = 'h080; offset <= 'h088; offset += 4) begin
      if (word_addr == APB_ADDR_W'(offset)) listed = 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      counter_written[index] = access && pwrite_i && rst_ni &&
          (word_addr == APB_ADDR_W'((index < 7) ? ('h040 + 4 * index) : ('h060 + 4 * (index - 7))));
    end
  end

  // APB COMPLETION
  a_pready :
  assert property (@(posedge clk) disable iff (!rst_ni) pready_o == access);
  a_pready_reset :
  assert property (@(posedge clk) !rst_ni |-> !pready_o);
  a_pslverr_phase :
  assert property (@(posedge clk) pslverr_o |-> pready_o);
  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_ni) access && !listed |-> pslverr_o);
  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_ni)
    access && !pwrite_i && !listed |-> prdata_o == '0);
  a_mapped_read :
  assert property (@(posedge clk) disable iff (!rst_ni) access && !pwrite_i && listed |-> !pslverr_o);
  a_id_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
    access && !pwrite_i && word_addr == 12'h000 |-> prdata_o == 32'h4356_0100);

  // LANE ENABLE
  a_two_lanes :
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(lane_enable) >= 2);
  a_ctrl_reject :
  assert property (@(posedge clk) disable iff (!rst_ni)
    access && pwrite_i && word_addr == 12'h004 && ctrl_strb &&
        $countones(
      ctrl_wdata
  ) < 2 |-> pslverr_o ##1 $stable(
      lane_enable
  ));

  // CONFIGURATION LIMITS
  a_scrub_floor :
  assert property (@(posedge clk) disable iff (!rst_ni) scrub_interval >= 16'd64);

  // INTERRUPT
  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_ni) irq_error_o == |(irq_status & irq_enable));

  // COUNTERS
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    a_monotonic :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !counter_written[index] |=> counter[index] >= $past(
        counter[index]
    ));
    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_ni)
      !counter_written[index] && counter[index] == '1 |=> counter[index] == '1);
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_ni)
      counter_written[index] |=> counter[index] <= COUNTER_W'(16));
  end

endmodule

bind cv_regfile cv_regfile_sva #(
    .COUNTERS(COUNTERS)
) u_regfile_sva (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .word_addr     ({paddr_i[APB_ADDR_W-1:2], 2'b00}),
    .ctrl_wdata    (pwdata_i[LANES-1:0]),
    .ctrl_strb     (pstrb_i[0]),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .lane_enable   (cfg.lane_enable),
    .scrub_interval(cfg.scrub_interval),
    .irq_status    (irq_status_q),
    .irq_enable    (irq_enable_q),
    .irq_error_o   (irq_error_o),
    .counter       (counter_q)
);
