// Assertions on the word-port sharing: sequencer pass-through, refusal and response order.
module cv_word_arb_sva
  import cv_pkg::*;
#(
    parameter int unsigned TAG_DEPTH = 8
) (
    input logic                     clk,
    input logic                     rst_ni,
    input logic                     seq_req_valid,
    input logic                     seq_req_ready,
    input logic                     seq_req_write,
    input logic [SRAM_OFFSET_W-1:0] seq_req_addr,
    input logic [ STATE_DATA_W-1:0] seq_req_wdata,
    input logic                     seq_rsp_valid,
    input logic                     log_req_valid,
    input logic                     log_req_ready,
    input logic                     log_req_write,
    input logic [SRAM_OFFSET_W-1:0] log_req_addr,
    input logic                     log_rsp_valid,
    input logic                     sram_req_valid,
    input logic                     sram_req_ready,
    input logic                     sram_req_write,
    input logic [SRAM_OFFSET_W-1:0] sram_req_addr,
    input logic [ STATE_DATA_W-1:0] sram_req_wdata,
    input logic                     sram_rsp_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // SHADOW OF THE OWNERS IN FLIGHT
  bit owners[$];
  bit front_is_log;
  int unsigned in_flight;

  assign in_flight = owners.size();
  assign front_is_log = (in_flight != 0) && owners[0];

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      owners.delete();
    end else begin
      if (sram_rsp_valid && in_flight != 0) begin
        void'(owners.pop_front());
      end
      if (seq_req_valid && seq_req_ready) begin
        owners.push_back(1'b0);
      end else if (log_req_valid && log_req_ready) begin
        owners.push_back(1'b1);
      end
    end
  end

  // REQUESTS
  assert property (disable iff (!rst_ni) seq_req_valid && (in_flight < TAG_DEPTH) |->
      sram_req_valid && (sram_req_write == seq_req_write) && (sram_req_addr == seq_req_addr) &&
      (sram_req_wdata == seq_req_wdata) && (seq_req_ready == sram_req_ready));
  assert property (disable iff (!rst_ni) !seq_req_valid && log_req_valid &&
      (in_flight < TAG_DEPTH) |-> sram_req_valid && (sram_req_write == log_req_write) &&
      (sram_req_addr == log_req_addr) && (log_req_ready == sram_req_ready));
  assert property (disable iff (!rst_ni) seq_req_valid |-> !log_req_ready);
  assert property (disable iff (!rst_ni) in_flight >= TAG_DEPTH |->
      !seq_req_ready && !log_req_ready && !sram_req_valid);
  assert property (disable iff (!rst_ni) !seq_req_valid && !log_req_valid |-> !sram_req_valid);

  // RESPONSES
  assert property (disable iff (!rst_ni) sram_rsp_valid |-> in_flight != 0);
  assert property (disable iff (!rst_ni) !(seq_rsp_valid && log_rsp_valid));
  assert property (disable iff (!rst_ni) seq_rsp_valid == (sram_rsp_valid && (in_flight != 0) &&
      !front_is_log));
  assert property (disable iff (!rst_ni) log_rsp_valid == (sram_rsp_valid && front_is_log));

endmodule

bind cv_word_arb cv_word_arb_sva #(
    .TAG_DEPTH(TAG_DEPTH)
) u_word_arb_sva (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .seq_req_valid (sequencer.req_valid),
    .seq_req_ready (sequencer.req_ready),
    .seq_req_write (sequencer.req_write),
    .seq_req_addr  (sequencer.req_addr),
    .seq_req_wdata (sequencer.req_wdata),
    .seq_rsp_valid (sequencer.rsp_valid),
    .log_req_valid (event_log.req_valid),
    .log_req_ready (event_log.req_ready),
    .log_req_write (event_log.req_write),
    .log_req_addr  (event_log.req_addr),
    .log_rsp_valid (event_log.rsp_valid),
    .sram_req_valid(sram.req_valid),
    .sram_req_ready(sram.req_ready),
    .sram_req_write(sram.req_write),
    .sram_req_addr (sram.req_addr),
    .sram_req_wdata(sram.req_wdata),
    .sram_rsp_valid(sram.rsp_valid)
);
