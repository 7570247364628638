// Test plan cover points of the undo log read from its hand-off and event ports.

module cv_cover_points_seq
  import cv_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_ni,
    // undo log
    input logic                                             handoff_valid,
    input logic                                             handoff_ready,
    input logic       [SRAM_ROW_ADDR_W-1:0]                 handoff_row_addr,
    input word_mark_e [      ROW_WORDS-1:0]                 handoff_mark,
    input logic                                             supervisor_reset,
    input logic                                             log_commit,
    input logic                                             replay_start,
    input logic                                             undo_valid,
    input event_t                                           undo_rec
);

  localparam int unsigned LOG_ROWS = 1 << SRAM_ROW_ADDR_W;

  logic handoff;

  assign handoff = handoff_valid && handoff_ready;

  // ROWS LOGGED IN THIS EPOCH
  // Each row keeps the number of the log epoch that last logged it. A commit, a replay and
  // either reset leave the log empty and step the number, which never repeats in a run.
  localparam int unsigned LOG_EPOCH_W = 32;

  logic [LOG_EPOCH_W-1:0] log_epoch_q;
  logic [LOG_EPOCH_W-1:0] logged_epoch[LOG_ROWS];

  initial begin
    log_epoch_q = 1;
    for (int unsigned row = 0; row < LOG_ROWS; row++) logged_epoch[row] = '0;
  end

  // The epoch number starts in an initial block, so this process is not an always_ff.
  always @(posedge clk) begin
    if (!rst_ni || supervisor_reset || log_commit || replay_start) begin
      log_epoch_q <= log_epoch_q + 1'b1;
    end
    if (rst_ni && handoff) begin
      logged_epoch[handoff_row_addr] <= log_epoch_q;
    end
  end

  // OLD ROW WITH AN UNCORRECTABLE CODEWORD
  logic marked;

  always_comb begin
    marked = 1'b0;
    for (int unsigned word = 0; word < ROW_WORDS; word++)
      marked |= handoff_mark[word] == MARK_UE_ODD || handoff_mark[word] == MARK_UE_EVEN;
  end

  // UNDO EVENTS OF ONE CYCLE
  // The log posts one event a cycle, so events raised together leave on consecutive cycles in
  // rank order. Two such records in that order are taken as one cycle's events.
  logic   undo_valid_q;
  event_e undo_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      undo_valid_q <= 1'b0;
      undo_kind_q  <= EVT_NONE;
    end else begin
      undo_valid_q <= undo_valid;
      undo_kind_q  <= undo_rec.kind;
    end
  end

  cp_row_logged_twice :
  cover property (@(posedge clk) disable iff (!rst_ni)
      handoff && logged_epoch[handoff_row_addr] == log_epoch_q);

  cp_log_old_ue :
  cover property (@(posedge clk) disable iff (!rst_ni) handoff && marked);

  cp_log_events_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_ni)
      undo_valid && undo_valid_q &&
      ((undo_kind_q == EVT_REPLAY_ERROR && undo_rec.kind != EVT_REPLAY_ERROR) ||
      (undo_kind_q == EVT_LOG_OVERFLOW && undo_rec.kind == EVT_OUTPUT_COMMIT)));

endmodule

bind cv_top cv_cover_points_seq u_cover_points_seq (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .handoff_valid   (undo_handoff.valid),
    .handoff_ready   (undo_handoff.ready),
    .handoff_row_addr(undo_handoff.row_addr),
    .handoff_mark    (undo_handoff.mark),
    .supervisor_reset(status.supervisor_reset),
    .log_commit      (undo_ctl.commit),
    .replay_start    (undo_ctl.replay_start),
    .undo_valid      (undo_events.valid),
    .undo_rec        (undo_events.event_rec)
);
