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
    logic                    busy;
    logic [RING_IDX_W-1:0]   index;
    logic                    sent_low;   // word +0 requested
    logic                    sent_high;  // word +8 requested
    logic                    got_low;
    logic                    low_error;
    logic [STATE_DATA_W-1:0] low_data;
  } read_t;

  if (HALVES != 2) begin : g_bad_halves
    $error("cv_evlog_ring_read: a record must be two state words");
  end

  read_t read_q;
  read_t read_d;
  logic  take;
  logic  finish;

  // WORD REQUESTS
  assign word.req_valid = read_q.busy && !read_q.sent_high;
  assign word.req_write = 1'b0;
  assign word.req_addr = RING_BASE + (SRAM_OFFSET_W'(read_q.index) << $clog2(
      RECORD_BYTES
  )) + (read_q.sent_low ? SRAM_OFFSET_W'(HALF_BYTES) : '0);
  assign word.req_wdata = '0;

  assign take = word.req_valid && word.req_ready;
  assign finish = read_q.busy && word.rsp_valid && read_q.got_low;

  // READ STATE
  always_comb begin
    read_d = read_q;
    if (!read_q.busy && ring_read.req_valid) begin
      read_d = '0;
      read_d.busy = 1'b1;
      read_d.index = ring_read.req_index;
    end
    if (take) begin
      read_d.sent_low  = 1'b1;
      read_d.sent_high = read_q.sent_low;
    end
    if (read_q.busy && word.rsp_valid && !read_q.got_low) begin
      read_d.got_low   = 1'b1;
      read_d.low_error = word.rsp_error;
      read_d.low_data  = word.rsp_rdata;
    end
    if (finish) begin
      read_d.busy = 1'b0;
    end
  end

  cv_tmr_reg #(
      .WIDTH($bits(read_t))
  ) u_read (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (read_d),
      .q_o        (read_q),
      .corrected_o(tmr_corrected_o)
  );

  // RESPONSE
  assign ring_read.busy = read_q.busy;
  assign ring_read.rsp_valid = finish;
  assign ring_read.rsp_record = {word.rsp_rdata, read_q.low_data};
  assign ring_read.rsp_error = read_q.low_error || word.rsp_error;

endmodule
