// Reads one ring record as two 64-bit words on the SRAM word port.
module cv_evlog_ring_read
  import cv_pkg::*;
#(
    parameter int unsigned SRAM_BYTES = SRAM_BYTES_FULL
) (
    input  logic                     clk,
    input  logic                     rst_ni,
           cv_sram_word_if.host      word,
           cv_ring_read_if.event_log ring_read,
    output logic                     tmr_corrected_o
);

  localparam int unsigned HALVES = RECORD_W / STATE_DATA_W;
  localparam int unsigned HALF_BYTES = STATE_DATA_W / 8;
  localparam logic [SRAM_OFFSET_W-1:0] RING_BASE = SRAM_OFFSET_W'(SRAM_BYTES - EVENT_RING_BYTES);

  typedef struct packed {
    logic                    sent_low;   // word +0 requested
    logic                    sent_high;  // word +8 requested
    logic                    got_low;
    logic                    low_error;
    logic [STATE_DATA_W-1:0] low_data;
  } words_t;

  if (HALVES != 2) begin : g_bad_halves
    $error("cv_evlog_ring_read: a record must be two state words");
  end

  logic busy;
  logic [RING_IDX_W-1:0] index;
  logic start;
  logic take;
  logic finish;
  logic unused_valid;
  logic unused_error;
  logic [1:0] corrected;
  words_t words_q;
  words_t words_d;

  // READ SEQUENCE
  assign start = !busy && ring_read.req_valid;

  cv_ring_read_seq u_read (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (ring_read.req_valid),
      .index_i    (ring_read.req_index),
      .finish_i   (finish),
      .error_i    (1'b0),
      .busy_o     (busy),
      .index_o    (index),
      .valid_o    (unused_valid),
      .error_o    (unused_error),
      .corrected_o(corrected[0])
  );

  // WORD REQUESTS
  assign word.req_valid = busy && !words_q.sent_high;
  assign word.req_write = 1'b0;
  assign word.req_addr = RING_BASE + (SRAM_OFFSET_W'(index) << $clog2(
      RECORD_BYTES
  )) + (words_q.sent_low ? SRAM_OFFSET_W'(HALF_BYTES) : '0);
  assign word.req_wdata = '0;

  assign take = word.req_valid && word.req_ready;
  assign finish = busy && word.rsp_valid && words_q.got_low;

  always_comb begin
    words_d = words_q;
    if (start) begin
      words_d = '0;
    end
    if (take) begin
      words_d.sent_low  = 1'b1;
      words_d.sent_high = words_q.sent_low;
    end
    if (busy && word.rsp_valid && !words_q.got_low) begin
      words_d.got_low   = 1'b1;
      words_d.low_error = word.rsp_error;
      words_d.low_data  = word.rsp_rdata;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(words_t))
  ) u_words (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (words_d),
      .q_o        (words_q),
      .corrected_o(corrected[1])
  );

  // RESPONSE
  assign ring_read.busy = busy;
  assign ring_read.rsp_valid = finish;
  assign ring_read.rsp_record = {word.rsp_rdata, words_q.low_data};
  assign ring_read.rsp_error = words_q.low_error || word.rsp_error;
  assign tmr_corrected_o = |corrected;

endmodule
