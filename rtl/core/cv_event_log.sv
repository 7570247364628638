// Event log: record queue, 64-bit timestamp and the event ring in the SRAM system area.
module cv_event_log
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input  logic                     clk,
    input  logic                     rst_por_ni,
    input  logic                     rst_ni,
    input  logic                     rst_gate_ni,
           cv_event_if.sink          ranked_events,
           cv_sram_rec_if.host       rec,
           cv_sram_word_if.host      word,
           cv_ring_read_if.event_log ring_read,
           cv_status_if.event_log    status,
    output logic                     tmr_corrected_o
);

  localparam int unsigned SLOT_COUNT_W = $clog2(EVENT_SLOTS + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(EVENT_QUEUE_DEPTH + 1);
  localparam int unsigned TAKE = 2;  // records entering the queue per cycle
  localparam int unsigned TIME_HALF_W = TIMESTAMP_W / 2;
  localparam logic [SRAM_OFFSET_W-1:0] RING_BASE = SRAM_OFFSET_W'(SRAM_BYTES - EVENT_RING_BYTES);
  localparam logic [RING_IDX_W-1:0] RING_LAST = RING_IDX_W'(RING_RECORDS - 1);
  localparam int unsigned IN_FLIGHT_W = 3;  // record slot and four row stages, at most 5

  typedef struct packed {
    logic [TIME_HALF_W-1:0] high;
    logic [TIME_HALF_W-1:0] low;
    logic                   low_last;  // low half is all ones
  } time_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0]   head;
    logic [COUNTER_W-1:0]    wraps;
    logic [COUNTER_W-1:0]    drops;
    logic [SLOT_COUNT_W-1:0] dropping;    // drops of the last cycle, not yet in the count
    logic [IN_FLIGHT_W-1:0]  in_flight;   // handed to the controller, not yet in the bank
    logic                    wraps_held;  // a wrap step found the count saturated
  } ring_t;

  logic [4:0] corrected;

  // TIMESTAMP
  // The high half steps in the same cycle as the low half wraps, using a flag registered one
  // cycle ahead, so no 64-bit carry chain is needed.
  time_t time_q;
  time_t time_d;

  assign time_d = '{
          high: time_q.high + TIME_HALF_W'(time_q.low_last),
          low: time_q.low + 1'b1,
          low_last: time_q.low == {{(TIME_HALF_W - 1) {1'b1}}, 1'b0}
      };

  cv_tmr_reg #(
      .WIDTH($bits(time_t))
  ) u_time (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (time_d),
      .q_o        (time_q),
      .corrected_o(corrected[0])
  );

  // STAGING AND COMPACTION
  logic [TAKE-1:0] push;
  ecc_word_t [TAKE-1:0] push_word;
  logic [SLOT_COUNT_W-1:0] dropped;
  logic [QUEUE_COUNT_W-1:0] free;

  cv_evlog_stage #(
      .SLOTS(EVENT_SLOTS),
      .TAKE (TAKE)
  ) u_stage (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .post_valid_i   (ranked_events.valid),
      .post_event_i   (ranked_events.event_rec),
      .timestamp_i    ({time_q.high, time_q.low}),
      .free_i         (free),
      .push_o         (push),
      .push_word_o    (push_word),
      .dropped_o      (dropped),
      .tmr_corrected_o(corrected[1])
  );

  // RECORD QUEUE
  ecc_word_t head_word;
  logic empty;
  logic written;

  cv_evlog_queue #(
      .DEPTH (EVENT_QUEUE_DEPTH),
      .PUSHES(TAKE)
  ) u_queue (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_word_i    (push_word),
      .pop_i          (written),
      .head_o         (head_word),
      .empty_o        (empty),
      .free_o         (free),
      .tmr_corrected_o(corrected[2])
  );

  // RING WRITES
  ring_t ring_q;
  ring_t ring_d;

  // The ring head is kept through a supervisor reset, so no record may pass while the
  // controller's record slot is being cleared.
  assign rec.req_valid = !empty && rst_gate_ni;
  assign rec.req_addr = RING_BASE + (SRAM_OFFSET_W'(ring_q.head) << $clog2(RECORD_BYTES));
  assign rec.req_word = head_word;
  assign written = rec.req_valid && rec.req_ready;

  // RING POINTERS AND COUNTERS
  // A supervisor reset clears the controller's record slot and row pipeline. Records handed over
  // and not yet written are counted as dropped in the first reset cycle, and the head and wrap
  // count step back over them, so the ring never shows an index as written that was not. Records
  // leave in handshake order, so the lost ones are always the newest.
  logic [IN_FLIGHT_W-1:0] lost;

  assign lost = rst_ni ? '0 : ring_q.in_flight - IN_FLIGHT_W'(rec.req_done);

  always_comb begin
    logic [COUNTER_W:0] drop_sum;

    ring_d = ring_q;
    drop_sum = {1'b0, ring_q.drops} + (COUNTER_W + 1)'(ring_q.dropping) + (COUNTER_W + 1)'(lost);
    ring_d.dropping = rst_ni ? dropped : '0;
    ring_d.drops = drop_sum[COUNTER_W] ? '1 : drop_sum[COUNTER_W-1:0];
    ring_d.in_flight = ring_q.in_flight + IN_FLIGHT_W'(written) - IN_FLIGHT_W'(rec.req_done);
    if (written) begin
      ring_d.head = ring_q.head + 1'b1;
      if (ring_q.head == RING_LAST && ring_q.wraps != '1) begin
        ring_d.wraps = ring_q.wraps + 1'b1;
      end
      if (ring_q.head == RING_LAST && ring_q.wraps == '1) begin
        ring_d.wraps_held = 1'b1;
      end
    end
    if (!rst_ni) begin
      ring_d.in_flight = '0;
      ring_d.head = ring_q.head - RING_IDX_W'(lost);
      if (ring_q.head < RING_IDX_W'(lost) && !ring_q.wraps_held) begin
        ring_d.wraps = ring_q.wraps - 1'b1;
      end
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(ring_t))
  ) u_ring (
      .clk        (clk),
      .rst_ni     (rst_por_ni),
      .en_i       (1'b1),
      .d_i        (ring_d),
      .q_o        (ring_q),
      .corrected_o(corrected[3])
  );

  assign status.ring_head  = ring_q.head;
  assign status.ring_wraps = ring_q.wraps;
  assign status.ring_drops = ring_q.drops;
  assign status.timestamp  = {time_q.high, time_q.low};

  // RING READS
  cv_evlog_ring_read #(
      .SRAM_BYTES(SRAM_BYTES)
  ) u_ring_read (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .word           (word),
      .ring_read      (ring_read),
      .tmr_corrected_o(corrected[4])
  );

  assign tmr_corrected_o = |corrected;

endmodule
