// SRAM controller reports: event records, queue errors, reset and rollback requests, idle.
module cv_sram_report
  import cv_pkg::*;
#(
    parameter int unsigned QUEUES = 10,
    parameter int unsigned UNITS = 11,  // corrected flags gathered
    localparam int unsigned QUEUE_W = $clog2(QUEUES)
) (
    input logic clk,
    input logic rst_ni,
    input logic enable_i,

    // Internal ports
    input  logic word_valid_i,
    input  logic rec_valid_i,
    input  logic replay_valid_i,
    input  logic word_full_i,
    input  logic rec_full_i,
    input  logic replay_full_i,
    output logic word_ready_o,
    output logic rec_ready_o,
    output logic replay_ready_o,
    output logic word_push_o,
    output logic rec_push_o,
    output logic replay_push_o,

    // Idle
    input  logic word_empty_i,
    input  logic rec_empty_i,
    input  logic replay_empty_i,
    input  logic merge_idle_i,
    input  logic read_idle_i,
    input  logic row_idle_i,
    output logic sram_idle_o,

    // Lost entries and rollback causes
    input  logic              read_lost_i,
    input  logic              merge_lost_i,
    input  logic              b_lost_i,
    input  logic              replay_error_i,
    input  logic              table_lost_i,
    input  logic              w_refused_i,
    input  logic              row_rollback_i,
    input  logic [QUEUES-1:0] queue_error_i,
    output logic              sram_fatal_o,
    output logic              sram_rollback_o,

    // Events
    input  logic         access_valid_i,
    input  event_t       access_event_i,
    input  logic         patrol_valid_i,
    input  event_t       patrol_event_i,
    input  logic         read_event_valid_i,
    input  event_t       read_event_i,
    output logic         read_event_take_o,
    output logic   [1:0] event_valid_o,
    output event_t [1:0] event_rec_o,

    input  logic [UNITS-1:0] unit_corrected_i,
    output logic             tmr_corrected_o
);

  logic [2:0] corrected;

  // INTERNAL PORTS
  // A replay row waits until no lane write is left in the write merge. Replay rows go first at
  // the row pipeline, so this keeps replay rows and lane writes in arrival order.
  assign word_ready_o = enable_i && !word_full_i;
  assign rec_ready_o = enable_i && !rec_full_i;
  assign replay_ready_o = enable_i && !replay_full_i && merge_idle_i;
  assign word_push_o = word_valid_i && word_ready_o;
  assign rec_push_o = rec_valid_i && rec_ready_o;
  assign replay_push_o = replay_valid_i && replay_ready_o;

  // IDLE FLAG
  assign sram_idle_o = enable_i && word_empty_i && rec_empty_i && replay_empty_i && merge_idle_i &&
      read_idle_i && row_idle_i;

  // FULL-RESET AND ROLLBACK REQUESTS
  // A lost AR, R, AW or B entry carried the order tag that routes its response, so the lanes
  // would wait for it for ever. A read lost in the router's AR table took its burst length with
  // it. A replay row that does not decode leaves memory unlike its checkpoint image. The
  // full-reset request stands until a reset. A refused W beat, and a lane write dropped for
  // upset data, lost lane data that a rollback restores.
  logic fatal_q;

  cv_tmr_reg #(
      .WIDTH(1)
  ) u_fatal (
      .clk(clk),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(fatal_q || read_lost_i || merge_lost_i || b_lost_i || replay_error_i || table_lost_i),
      .q_o(fatal_q),
      .corrected_o(corrected[0])
  );

  assign sram_fatal_o = fatal_q;
  assign sram_rollback_o = w_refused_i || row_rollback_i;

  // QUEUE ERROR REPORTS
  logic [QUEUES-1:0] queue_pending_q;
  logic [QUEUES-1:0] queue_pending_d;
  logic [QUEUES-1:0] queue_pick;
  logic [QUEUE_W-1:0] queue_number;
  logic queue_post;
  event_t queue_event;

  always_comb begin
    queue_pick   = '0;
    queue_number = '0;
    for (int queue = QUEUES - 1; queue >= 0; queue--) begin
      if (queue_pending_q[queue]) begin
        queue_pick   = QUEUES'(1) << queue;
        queue_number = QUEUE_W'(queue);
      end
    end
  end

  assign queue_post = (queue_pending_q != '0) && !access_valid_i;
  assign queue_pending_d = (queue_pending_q & ~(queue_post ? queue_pick : '0)) | queue_error_i;
  assign queue_event = '{
          kind: EVT_QUEUE_UE,
          lane: '0,
          addr: AXI_ADDR_W'(queue_number),
          syndrome: '0
      };

  cv_tmr_reg #(
      .WIDTH(QUEUES)
  ) u_queue_pending (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (queue_pending_d),
      .q_o        (queue_pending_q),
      .corrected_o(corrected[1])
  );

  // EVENTS
  // Row-pipeline access events go first, then queue error reports. Read-pipeline events wait in
  // their queue, which the read pipeline keeps from overflowing.
  logic   [1:0] event_valid_q;
  logic   [1:0] event_valid_d;
  event_t [1:0] event_rec_q;

  assign read_event_take_o = read_event_valid_i && !access_valid_i && !queue_post;
  assign event_valid_d = {patrol_valid_i, access_valid_i || queue_post || read_event_valid_i};

  cv_tmr_reg #(
      .WIDTH(2)
  ) u_event_valid (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (event_valid_d),
      .q_o        (event_valid_q),
      .corrected_o(corrected[2])
  );

  always_ff @(posedge clk) begin
    if (access_valid_i) begin
      event_rec_q[0] <= access_event_i;
    end else if (queue_post) begin
      event_rec_q[0] <= queue_event;
    end else begin
      event_rec_q[0] <= read_event_i;
    end
    event_rec_q[1] <= patrol_event_i;
  end

  assign event_valid_o = event_valid_q;
  assign event_rec_o = event_rec_q;

  // The corrected flags of every part leave the controller as one
  assign tmr_corrected_o = (corrected != '0) || (unit_corrected_i != '0);

endmodule
