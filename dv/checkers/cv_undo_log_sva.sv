// Assertions on the undo log's count, epoch flags, replay order and replay port.
module cv_undo_log_sva
  import cv_pkg::*;
  import cv_row_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    // Hand-off and log RAM
    input logic                             handoff_valid,
    input logic                             handoff_ready,
    input logic       [SRAM_ROW_ADDR_W-1:0] handoff_row_addr,
    input word_mark_e [      ROW_WORDS-1:0] handoff_mark,
    input logic                             log_write,
    input logic                             replay_read,
    input logic       [     UNDO_IDX_W-1:0] ram_index,

    // Sequencer
    input logic                    commit,
    input logic                    replay_start,
    input logic                    replay_busy,
    input logic                    replay_done,
    input logic                    replay_error,
    input logic                    high_water,
    input logic                    unrecoverable,
    input logic                    output_committed,
    input logic [UNDO_COUNT_W-1:0] count,
    input logic [UNDO_COUNT_W-1:0] log_high_water,
    input logic                    output_commit,

    // Replay port
    input logic                            replay_valid,
    input logic                            replay_ready,
    input logic      [SRAM_ROW_ADDR_W-1:0] replay_row_addr,
    input sram_row_t                       replay_row,
    input word_mark_e [     ROW_WORDS-1:0] replay_mark_port,

    // Events
    input logic   events_valid,
    input event_t event_rec
);

  default clocking cb @(posedge clk);
  endclocking

  logic handshake;

  assign handshake = replay_valid && replay_ready;

  // HAND-OFF
  // Bank writes must never wait for the log, and the lanes are halted during a replay.
  assert property (disable iff (!rst_ni) handoff_ready);
  assert property (disable iff (!rst_ni) replay_busy |-> !handoff_valid);
  assert property (disable iff (!rst_ni) !(log_write && replay_read));
  assert property (disable iff (!rst_ni) log_write |-> handoff_valid);

  // COUNT
  assert property (disable iff (!rst_ni) count <= UNDO_COUNT_W'(UNDO_ENTRIES));
  assert property (disable iff (!rst_ni) high_water == (count > log_high_water));
  assert property (disable iff (!rst_ni)
      !commit && !replay_done && !handoff_valid |=> count == $past(
      count
  ));
  assert property (disable iff (!rst_ni) (commit || replay_done) && !handoff_valid |=> count == '0);
  assert property (disable iff (!rst_ni)
      handoff_valid && !commit && !replay_done && !replay_start &&
      (count < UNDO_COUNT_W'(UNDO_ENTRIES)) |=> count == $past(
      count
  ) + 1'b1);
  assert property (disable iff (!rst_ni)
      handoff_valid && !commit && !replay_done && (count == UNDO_COUNT_W'(UNDO_ENTRIES)) |=>
      (count == $past(
      count
  )) && unrecoverable);

  // EPOCH FLAGS
  assert property (disable iff (!rst_ni) unrecoverable && !commit |=> unrecoverable);
  assert property (disable iff (!rst_ni) commit && !handoff_valid |=> !unrecoverable);
  assert property (disable iff (!rst_ni) !unrecoverable && !handoff_valid |=> !unrecoverable);
  assert property (disable iff (!rst_ni) output_commit |=> output_committed);
  assert property (disable iff (!rst_ni) output_committed && !commit |=> output_committed);
  assert property (disable iff (!rst_ni) !output_commit && (commit || !output_committed) |=>
      !output_committed);

  // REPLAY CONTROL
  assert property (disable iff (!rst_ni) replay_start |-> !replay_busy && !commit);
  assert property (disable iff (!rst_ni) replay_busy |-> !commit);
  assert property (disable iff (!rst_ni) !(replay_done && replay_error));
  assert property (disable iff (!rst_ni) (replay_done || replay_error) |-> !replay_busy);
  assert property (disable iff (!rst_ni) !replay_busy |-> !replay_valid && !replay_read);
  assert property (disable iff (!rst_ni) replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_row_addr
  ) && $stable(
      replay_row
  ) && $stable(
      replay_mark_port
  ));

  // REPLAY ORDER
  // A shadow of the logged row addresses gives the row expected at each replay write, newest
  // entry first, and the number of rows still owed by the replay.
  logic [SRAM_ROW_ADDR_W-1:0] shadow[UNDO_ENTRIES];
  word_mark_e [ROW_WORDS-1:0] shadow_mark[UNDO_ENTRIES];
  logic [UNDO_COUNT_W-1:0] owed;
  logic [UNDO_IDX_W-1:0] expected_index;
  logic [UNDO_IDX_W-1:0] expected_read;
  logic stopped;

  always_ff @(posedge clk) begin
    if (log_write) begin
      shadow[ram_index] <= handoff_row_addr;
      shadow_mark[ram_index] <= handoff_mark;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      owed <= '0;
      expected_index <= '0;
      expected_read <= '0;
      stopped <= 1'b0;
    end else begin
      if (replay_start && !replay_busy) begin
        owed <= count;
        expected_index <= UNDO_IDX_W'(count - 1'b1);
        expected_read <= UNDO_IDX_W'(count - 1'b1);
        stopped <= 1'b0;
      end
      if (handshake) begin
        owed <= owed - 1'b1;
        expected_index <= expected_index - 1'b1;
      end
      if (replay_read && (ram_index == expected_read)) begin
        expected_read <= expected_read - 1'b1;
      end
      if (replay_error) begin
        stopped <= 1'b1;
      end
    end
  end

  // A stalled replay reads its last entry again.
  assert property (disable iff (!rst_ni)
      replay_read |-> (ram_index == expected_read) || (ram_index == expected_read + 1'b1));
  assert property (disable iff (!rst_ni) handshake |-> owed != '0);
  assert property (disable iff (!rst_ni) handshake |-> replay_row_addr == shadow[expected_index]);
  assert property (disable iff (!rst_ni) replay_done |-> owed == '0);
  assert property (disable iff (!rst_ni) stopped |-> !replay_valid);
  assert property (disable iff (!rst_ni) replay_error |-> !replay_valid);

  // REPLAY ROW CONTENTS
  // A replay row holds clean codewords, except where its entry marked a codeword as read. A
  // marked codeword keeps the syndrome class it was logged with, or is clean.
  localparam int unsigned LAST_POSITION = ECC_CODE_W - 1;

  row_words_t replay_words;
  logic [ROW_WORDS-1:0][ECC_SYND_W-1:0] replay_syndrome;
  logic [ROW_WORDS-1:0] replay_class_ok;
  word_mark_e [ROW_WORDS-1:0] replay_mark;

  assign replay_words = row_split(replay_row);
  assign replay_mark  = shadow_mark[expected_index];

  for (genvar word = 0; word < ROW_WORDS; word++) begin : g_replay_syndrome
    cv_sram_syndrome u_syndrome (
        .word_i    (replay_words[word]),
        .syndrome_o(replay_syndrome[word])
    );
  end

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      automatic logic zero = (replay_syndrome[word] == '0);
      automatic logic odd = replay_syndrome[word][ECC_SYND_W-1];
      automatic logic [ECC_SYND_W-2:0] position = replay_syndrome[word][ECC_SYND_W-2:0];
      unique case (replay_mark[word])
        MARK_SINGLE: replay_class_ok[word] = zero || (odd && (32'(position) <= LAST_POSITION));
        MARK_UE_ODD: replay_class_ok[word] = zero || (odd && (32'(position) > LAST_POSITION));
        MARK_UE_EVEN: replay_class_ok[word] = !odd && (position != '0);
        default: replay_class_ok[word] = zero;
      endcase
    end
  end

  assert property (disable iff (!rst_ni) handshake |-> replay_class_ok == '1);

  // The port carries the marks as stored, so one upset in the log may change a mark. The row
  // must still pass the SRAM's check against the marks it carries.
  logic [ROW_WORDS-1:0] port_class_ok;

  always_comb begin
    for (int unsigned word = 0; word < ROW_WORDS; word++) begin
      automatic logic zero = (replay_syndrome[word] == '0);
      automatic logic odd = replay_syndrome[word][ECC_SYND_W-1];
      automatic logic [ECC_SYND_W-2:0] position = replay_syndrome[word][ECC_SYND_W-2:0];
      unique case (replay_mark_port[word])
        MARK_UE_ODD: port_class_ok[word] = zero || (odd && (32'(position) > LAST_POSITION));
        MARK_UE_EVEN: port_class_ok[word] = !odd && (position != '0);
        default: port_class_ok[word] = zero || (odd && (32'(position) <= LAST_POSITION));
      endcase
    end
  end

  assert property (disable iff (!rst_ni) handshake |-> port_class_ok == '1);

  // EVENTS
  assert property (disable iff (!rst_ni) events_valid |->
      (event_rec.kind == EVT_LOG_OVERFLOW) || (event_rec.kind == EVT_OUTPUT_COMMIT) ||
      (event_rec.kind == EVT_REPLAY_ERROR));

endmodule

bind cv_undo_log cv_undo_log_sva u_undo_log_sva (
    .clk             (clk),
    .rst_ni          (rst_ni),
    .handoff_valid   (handoff.valid),
    .handoff_ready   (handoff.ready),
    .handoff_row_addr(handoff.row_addr),
    .handoff_mark    (handoff.mark),
    .log_write       (log_write),
    .replay_read     (replay_read),
    .ram_index       (ram_index),
    .commit          (ctl.commit),
    .replay_start    (ctl.replay_start),
    .replay_busy     (ctl.replay_busy),
    .replay_done     (ctl.replay_done),
    .replay_error    (ctl.replay_error),
    .high_water      (ctl.high_water),
    .unrecoverable   (ctl.unrecoverable),
    .output_committed(ctl.output_committed),
    .count           (ctl.count),
    .log_high_water  (cfg.log_high_water),
    .output_commit   (hold.output_commit),
    .replay_valid    (replay.valid),
    .replay_ready    (replay.ready),
    .replay_row_addr (replay.row_addr),
    .replay_row      (replay.row),
    .replay_mark_port(replay.mark),
    .events_valid    (events.valid),
    .event_rec       (events.event_rec)
);
