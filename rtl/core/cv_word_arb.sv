// Shares the SRAM word port between the sequencer and the event log, responses in order.
module cv_word_arb
  import cv_pkg::*;
(
    input  logic                clk,
    input  logic                rst_ni,
           cv_sram_word_if.ctrl sequencer,
           cv_sram_word_if.ctrl event_log,
           cv_sram_word_if.host sram,
    output logic                tmr_corrected_o
);

  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  typedef enum logic {
    HOST_SEQUENCER = 1'b0,
    HOST_EVENT_LOG = 1'b1
  } host_e;

  // Owner of every request in flight at the controller, oldest at the read pointer
  typedef struct packed {
    host_e [TAG_DEPTH-1:0]  host;
    logic [TAG_PTR_W-1:0]   read_ptr;
    logic [TAG_PTR_W-1:0]   write_ptr;
    logic [TAG_COUNT_W-1:0] count;
  } tags_t;

  tags_t tags_q;
  tags_t tags_d;
  logic  tag_full;
  logic  tag_empty;
  logic  issued;
  logic  answered;
  host_e owner;

  assign tag_full = (tags_q.count == TAG_COUNT_W'(TAG_DEPTH));
  assign tag_empty = (tags_q.count == '0);

  // REQUEST SELECT
  // The sequencer passes straight through. The event log only gets the port in cycles the
  // sequencer leaves idle.
  assign sram.req_valid = !tag_full && (sequencer.req_valid || event_log.req_valid);
  assign sram.req_write = sequencer.req_valid ? sequencer.req_write : event_log.req_write;
  assign sram.req_addr = sequencer.req_valid ? sequencer.req_addr : event_log.req_addr;
  assign sram.req_wdata = sequencer.req_valid ? sequencer.req_wdata : event_log.req_wdata;

  assign sequencer.req_ready = sram.req_ready && !tag_full;
  assign event_log.req_ready = sram.req_ready && !tag_full && !sequencer.req_valid;

  assign issued = sram.req_valid && sram.req_ready;
  assign answered = sram.rsp_valid && !tag_empty;

  // TAG QUEUE
  always_comb begin
    tags_d = tags_q;
    if (issued) begin
      tags_d.host[tags_q.write_ptr] = sequencer.req_valid ? HOST_SEQUENCER : HOST_EVENT_LOG;
      tags_d.write_ptr = tags_q.write_ptr + 1'b1;
    end
    if (answered) begin
      tags_d.read_ptr = tags_q.read_ptr + 1'b1;
    end
    tags_d.count = tags_q.count + TAG_COUNT_W'(issued) - TAG_COUNT_W'(answered);
  end

  cv_tmr_reg #(
      .WIDTH($bits(tags_t))
  ) u_tags (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (tags_d),
      .q_o        (tags_q),
      .corrected_o(tmr_corrected_o)
  );

  // RESPONSES
  // A response with no tag has no owner and goes to neither host.
  assign owner = tags_q.host[tags_q.read_ptr];

  assign sequencer.rsp_valid = answered && (owner == HOST_SEQUENCER);
  assign sequencer.rsp_rdata = sram.rsp_rdata;
  assign sequencer.rsp_error = sram.rsp_error;
  assign event_log.rsp_valid = answered && (owner == HOST_EVENT_LOG);
  assign event_log.rsp_rdata = sram.rsp_rdata;
  assign event_log.rsp_error = sram.rsp_error;

endmodule
