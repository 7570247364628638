// Undo log: old rows of logged lane writes, commit and reverse replay.
module cv_undo_log
  import cv_pkg::*;
  import cv_row_pkg::*;
  import cv_undo_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_ni,
           cv_cfg_if.unit          cfg,
           cv_undo_ctl_if.log      ctl,
           cv_hold_ctl_if.log      hold,
           cv_undo_handoff_if.sink handoff,
           cv_sram_row_if.source   replay,
           cv_event_if.source      events,
           cv_inject_if.undo       inject,
    output logic                   tmr_corrected_o
);

  typedef struct packed {
    logic [UNDO_COUNT_W-1:0] count;
    logic                    unrecoverable;
    logic                    output_committed;
  } epoch_t;

  typedef struct packed {
    logic overflow;
    logic output_commit;
    logic replay_error;
  } post_t;

  logic [2:0] corrected;

  // REPLAY
  logic replay_busy;
  logic replay_done;
  logic replay_error;
  logic replay_read;
  logic [UNDO_IDX_W-1:0] replay_index;
  logic [AXI_ADDR_W-1:0] replay_error_addr;
  logic [ECC_SYND_W-1:0] replay_error_syndrome;
  entry_t read_entry;
  epoch_t epoch_q;
  epoch_t epoch_d;

  cv_undo_replay u_replay (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .start_i         (ctl.replay_start),
      .count_i         (epoch_q.count),
      .read_o          (replay_read),
      .read_index_o    (replay_index),
      .entry_i         (read_entry),
      .replay          (replay),
      .busy_o          (replay_busy),
      .done_o          (replay_done),
      .error_o         (replay_error),
      .error_addr_o    (replay_error_addr),
      .error_syndrome_o(replay_error_syndrome),
      .tmr_corrected_o (corrected[0])
  );

  // HAND-OFF
  // Bank writes are never held for the log, so the hand-off is always taken. A row that finds
  // the log full, or arrives while it replays, is dropped and the epoch becomes unrecoverable.
  logic [UNDO_COUNT_W-1:0] base_count;
  logic base_unrecoverable;
  logic base_output_committed;
  logic log_full;
  logic log_write;
  logic drop;
  addr_check_t addr_check;

  assign handoff.ready = 1'b1;

  // A commit or the end of a replay in the cycle of a hand-off leaves that row as the only entry.
  assign base_count = (ctl.commit || replay_done) ? '0 : epoch_q.count;
  assign base_unrecoverable = !ctl.commit && epoch_q.unrecoverable;
  assign base_output_committed = !ctl.commit && epoch_q.output_committed;
  assign log_full = (base_count == UNDO_COUNT_W'(UNDO_ENTRIES));
  assign log_write = handoff.valid && !log_full && !replay_busy && !ctl.replay_start;
  assign drop = handoff.valid && !log_write;

  cv_undo_addr_enc u_addr_enc (
      .row_addr_i(handoff.row_addr),
      .check_o   (addr_check)
  );

  // EPOCH STATE
  always_comb begin
    epoch_d.count = base_count + UNDO_COUNT_W'(log_write);
    epoch_d.unrecoverable = base_unrecoverable || drop;
    epoch_d.output_committed = base_output_committed || hold.output_commit;
  end

  cv_tmr_reg #(
      .WIDTH($bits(epoch_t))
  ) u_epoch (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (epoch_d),
      .q_o        (epoch_q),
      .corrected_o(corrected[1])
  );

  // LOG RAM
  logic ram_enable;
  logic [UNDO_IDX_W-1:0] ram_index;
  entry_t handoff_entry;
  entry_t write_entry;
  entry_t inject_flip;

  assign ram_enable = log_write || replay_read;
  assign ram_index = log_write ? UNDO_IDX_W'(base_count) : replay_index;
  assign handoff_entry = '{
          mark: handoff.mark,
          addr_check: addr_check,
          row_addr: handoff.row_addr,
          row: handoff.row
      };
  assign write_entry = handoff_entry ^ inject_flip;

  // INJECTED FLIPS
  // An armed injection flips one or two stored bits of the next entry written.
  always_comb begin
    inject_flip = '0;
    if (inject.undo_arm) begin
      inject_flip[inject.flip_bit0] = 1'b1;
      if (inject.flip_two) begin
        inject_flip[inject.flip_bit1] = 1'b1;
      end
    end
  end

  assign inject.undo_fired = inject.undo_arm && log_write;

  cv_ram_sp #(
      .DEPTH(UNDO_ENTRIES),
      .WIDTH(HEAD_W)
  ) u_head_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (log_write),
      .addr_i (ram_index),
      .wdata_i(write_entry[HEAD_W-1:0]),
      .rdata_o(read_entry[HEAD_W-1:0])
  );

  cv_ram_sp #(
      .DEPTH(UNDO_ENTRIES),
      .WIDTH(TAIL_W)
  ) u_tail_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (log_write),
      .addr_i (ram_index),
      .wdata_i(write_entry[ENTRY_W-1:HEAD_W]),
      .rdata_o(read_entry[ENTRY_W-1:HEAD_W])
  );

  // EVENTS
  // Raised events wait as pending bits and leave one per cycle through the single slot.
  post_t pending_q;
  post_t pending_d;
  post_t raise;
  post_t send;
  logic event_valid_q;
  event_t event_rec_q;
  logic [AXI_ADDR_W-1:0] overflow_addr_q;
  logic [AXI_ADDR_W-1:0] error_addr_q;
  logic [ECC_SYND_W-1:0] error_syndrome_q;

  assign raise = '{
          overflow: drop && !base_unrecoverable,
          output_commit: hold.output_commit && !base_output_committed,
          replay_error: replay_error
      };

  always_comb begin
    send = '0;
    if (pending_q.replay_error) begin
      send.replay_error = 1'b1;
    end else if (pending_q.overflow) begin
      send.overflow = 1'b1;
    end else if (pending_q.output_commit) begin
      send.output_commit = 1'b1;
    end
    pending_d = (pending_q & ~send) | raise;
  end

  cv_tmr_reg #(
      .WIDTH($bits(post_t) + 1)
  ) u_pending (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        ({pending_d, send != '0}),
      .q_o        ({pending_q, event_valid_q}),
      .corrected_o(corrected[2])
  );

  always_ff @(posedge clk) begin
    if (raise.overflow) begin
      overflow_addr_q <= AXI_ADDR_W'(codeword_offset(handoff.row_addr, '0));
    end
    if (raise.replay_error) begin
      error_addr_q <= replay_error_addr;
      error_syndrome_q <= replay_error_syndrome;
    end
  end

  always_ff @(posedge clk) begin
    event_rec_q.lane <= '0;
    if (send.replay_error) begin
      event_rec_q.kind <= EVT_REPLAY_ERROR;
      event_rec_q.addr <= error_addr_q;
      event_rec_q.syndrome <= error_syndrome_q;
    end else if (send.overflow) begin
      event_rec_q.kind <= EVT_LOG_OVERFLOW;
      event_rec_q.addr <= overflow_addr_q;
      event_rec_q.syndrome <= '0;
    end else begin
      event_rec_q.kind <= EVT_OUTPUT_COMMIT;
      event_rec_q.addr <= '0;
      event_rec_q.syndrome <= '0;
    end
  end

  assign events.valid = event_valid_q;
  assign events.event_rec = event_rec_q;

  // SEQUENCER FLAGS
  assign ctl.replay_busy = replay_busy;
  assign ctl.replay_done = replay_done;
  assign ctl.replay_error = replay_error;
  assign ctl.high_water = (epoch_q.count > cfg.log_high_water);
  assign ctl.unrecoverable = epoch_q.unrecoverable;
  assign ctl.output_committed = epoch_q.output_committed;
  assign ctl.count = epoch_q.count;

  assign tmr_corrected_o = |corrected;

endmodule
