// Assertions on the event log: queue entry rule, ring pointers, counters and ring reads.
module cv_event_log_sva
  import cv_pkg::*;
#(
    parameter  int unsigned SRAM_BYTES = SRAM_BYTES_FULL,
    parameter  int unsigned SLOTS      = 20,
    parameter  int unsigned TAKE       = 2,
    localparam int unsigned COUNT_W    = $clog2(SLOTS + 1),
    localparam int unsigned FREE_W     = $clog2(EVENT_QUEUE_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_por_ni,
    input logic                          rst_ni,
    input logic      [        SLOTS-1:0] staged_valid,
    input logic      [         TAKE-1:0] push,
    input logic      [       FREE_W-1:0] free,
    input logic      [      COUNT_W-1:0] dropped,
    input logic                          rec_valid,
    input logic                          rec_ready,
    input logic                          rec_done,
    input logic      [SRAM_OFFSET_W-1:0] rec_addr,
    input ecc_word_t                     rec_word,
    input logic      [   RING_IDX_W-1:0] ring_head,
    input logic      [    COUNTER_W-1:0] ring_wraps,
    input logic      [    COUNTER_W-1:0] ring_drops,
    input logic      [  TIMESTAMP_W-1:0] timestamp,
    input logic                          word_req_valid,
    input logic                          word_req_ready,
    input logic                          word_req_write,
    input logic      [SRAM_OFFSET_W-1:0] word_req_addr,
    input logic                          word_rsp_valid,
    input logic                          read_req_valid,
    input logic      [   RING_IDX_W-1:0] read_req_index,
    input logic                          read_busy,
    input logic                          read_rsp_valid
);

  localparam logic [SRAM_OFFSET_W-1:0] RING_BASE = SRAM_OFFSET_W'(SRAM_BYTES - EVENT_RING_BYTES);

  default clocking cb @(posedge clk);
  endclocking

  logic written;
  logic [COUNT_W-1:0] counted;
  int unsigned expected_take;
  int unsigned words_asked;
  int unsigned words_back;
  logic [RING_IDX_W-1:0] read_index;

  assign written = rec_valid && rec_ready;
  assign counted = rst_ni ? dropped : '0;

  // QUEUE ENTRY AND DROP RULE
  // The first staged events in priority order are compacted, up to TAKE and up to the queue
  // entries free at the start of the cycle less the records already waiting for the encoder.
  // They enter the queue in the next cycle, and every other staged event is dropped.
  int unsigned waiting;
  int unsigned drop_expected;

  always_comb begin
    waiting = $countones(push);
    expected_take = $countones(staged_valid);
    if (expected_take > TAKE) expected_take = TAKE;
    if (expected_take > 32'(free) - waiting) expected_take = 32'(free) - waiting;
    drop_expected = $countones(staged_valid) - expected_take;
  end

  assert property (disable iff (!rst_ni) waiting <= 32'(free));
  assert property (disable iff (!rst_ni) 1'b1 |=> $countones(push) == $past(expected_take));
  assert property (disable iff (!rst_ni) 1'b1 |=> 32'(dropped) == $past(drop_expected));
  assert property (disable iff (!rst_ni) (TAKE < 2) || !push[1] || push[0]);
  assert property (disable iff (!rst_ni) free <= FREE_W'(EVENT_QUEUE_DEPTH));

  // RECORD PORT
  assert property (disable iff (!rst_ni) rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ) && $stable(
      rec_word
  ));
  assert property (disable iff (!rst_ni) rec_valid |->
      rec_addr == RING_BASE + (SRAM_OFFSET_W'(ring_head) << $clog2(
      RECORD_BYTES
  )));
  assert property (disable iff (!rst_por_ni) !rst_ni |-> !rec_valid);

  // RECORDS IN THE CONTROLLER
  // Records handed over and not yet written. A reset counts them as dropped in its first cycle
  // and steps the head and wrap count back over them.
  int unsigned in_flight;
  int unsigned lost;
  logic wrap_saturated;  // a wrap step found the count saturated

  assign lost = rst_ni ? 0 : in_flight - 32'(rec_done);

  always_ff @(posedge clk) begin
    if (!rst_por_ni) begin
      in_flight <= 0;
      wrap_saturated <= 1'b0;
    end else begin
      in_flight <= rst_ni ? in_flight + 32'(written) - 32'(rec_done) : 0;
      if (written && (ring_head == RING_IDX_W'(RING_RECORDS - 1)) && (ring_wraps == '1)) begin
        wrap_saturated <= 1'b1;
      end
    end
  end

  assert property (disable iff (!rst_por_ni) rec_done |-> in_flight > 0);
  assert property (disable iff (!rst_por_ni) in_flight <= 5);

  // RING POINTERS AND COUNTERS
  assert property (disable iff (!rst_por_ni) written |=> ring_head == $past(ring_head) + 1'b1);
  assert property (disable iff (!rst_por_ni) !written && (lost == 0) |=> ring_head == $past(
      ring_head
  ));
  assert property (disable iff (!rst_por_ni) lost != 0 |=> ring_head == $past(
      ring_head
  ) - RING_IDX_W'($past(
      lost
  )));
  assert property (disable iff (!rst_por_ni)
      written && (ring_head == RING_IDX_W'(RING_RECORDS - 1)) && (ring_wraps != '1) |=>
      ring_wraps == $past(
      ring_wraps
  ) + 1'b1);
  assert property (disable iff (!rst_por_ni)
      (lost > 32'(ring_head)) && !wrap_saturated |=> ring_wraps == $past(
      ring_wraps
  ) - 1'b1);
  assert property (disable iff (!rst_por_ni)
      !(written && (ring_head == RING_IDX_W'(RING_RECORDS - 1))) &&
      !((lost > 32'(ring_head)) && !wrap_saturated) |=> ring_wraps == $past(
      ring_wraps
  ));
  assert property (disable iff (!rst_por_ni) ##1 ring_drops >= $past(ring_drops));
  assert property (disable iff (!rst_por_ni) ##2 (ring_drops == '1) || (ring_drops == $past(
      ring_drops
  ) + COUNTER_W'($past(
      counted, 2
  )) + COUNTER_W'($past(
      lost
  ))));
  assert property (disable iff (!rst_por_ni) ##1 timestamp == $past(timestamp) + 1'b1);

  // RING READS
  // The register file asks only while the event log is not busy.
  always_ff @(posedge clk) begin
    if (!rst_ni || (read_req_valid && !read_busy)) begin
      words_asked <= 0;
      words_back  <= 0;
    end else begin
      words_asked <= words_asked + 32'(word_req_valid && word_req_ready);
      words_back  <= words_back + 32'(word_rsp_valid);
    end
    if (read_req_valid && !read_busy) begin
      read_index <= read_req_index;
    end
  end

  assert property (disable iff (!rst_ni) read_req_valid |-> !read_busy);
  assert property (disable iff (!rst_ni) read_req_valid |=> read_busy);
  assert property (disable iff (!rst_ni) read_busy && !read_rsp_valid |=> read_busy);
  assert property (disable iff (!rst_ni) read_rsp_valid |=> !read_busy);
  assert property (disable iff (!rst_ni) read_rsp_valid |-> read_busy && (words_back == 1) &&
      word_rsp_valid);
  assert property (disable iff (!rst_ni) !read_busy |-> !word_req_valid && !word_rsp_valid);
  assert property (disable iff (!rst_ni) word_req_valid |-> !word_req_write && words_asked < 2);
  assert property (disable iff (!rst_ni) word_req_valid |->
      word_req_addr == RING_BASE + (SRAM_OFFSET_W'(read_index) << $clog2(
      RECORD_BYTES
  )) + SRAM_OFFSET_W'(8 * words_asked));
  assert property (disable iff (!rst_ni) word_req_valid && !word_req_ready |=>
      word_req_valid && $stable(
      word_req_addr
  ));
  assert property (disable iff (!rst_ni) word_rsp_valid |-> words_back < words_asked);

endmodule

bind cv_event_log cv_event_log_sva #(
    .SRAM_BYTES(SRAM_BYTES),
    .SLOTS     (EVENT_SLOTS),
    .TAKE      (TAKE)
) u_event_log_sva (
    .clk           (clk),
    .rst_por_ni    (rst_por_ni),
    .rst_ni        (rst_ni),
    .staged_valid  (u_stage.staged_valid),
    .push          (push),
    .free          (free),
    .dropped       (dropped),
    .rec_valid     (rec.req_valid),
    .rec_ready     (rec.req_ready),
    .rec_done      (rec.req_done),
    .rec_addr      (rec.req_addr),
    .rec_word      (rec.req_word),
    .ring_head     (status.ring_head),
    .ring_wraps    (status.ring_wraps),
    .ring_drops    (status.ring_drops),
    .timestamp     (status.timestamp),
    .word_req_valid(word.req_valid),
    .word_req_ready(word.req_ready),
    .word_req_write(word.req_write),
    .word_req_addr (word.req_addr),
    .word_rsp_valid(word.rsp_valid),
    .read_req_valid(ring_read.req_valid),
    .read_req_index(ring_read.req_index),
    .read_busy     (ring_read.busy),
    .read_rsp_valid(ring_read.rsp_valid)
);
