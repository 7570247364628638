// Status bits gathered by the register file.
interface cv_status_if;
  import cv_pkg::*;

  logic hold;
  logic sram_ready;
  logic full_reset_req;
  logic supervisor_reset;
  seq_phase_e seq_phase;
  logic recovering;
  logic ckpt_slot;
  logic epoch_unrecoverable;
  logic epoch_output_committed;
  logic [UNDO_COUNT_W-1:0] log_count;
  logic [HOLD_WRITE_IDX_W:0] held_writes;
  logic [31:0] last_recovery_cycles;
  logic [LANES-1:0][RUNG_W-1:0] wdt_rung;  // rung of the lane's last episode in the window
  logic [LANES-1:0] wdt_episode;  // an episode is open on the lane
  logic [RING_IDX_W-1:0] ring_head;  // next record to be written
  logic [COUNTER_W-1:0] ring_wraps;
  logic [COUNTER_W-1:0] ring_drops;
  logic [TIMESTAMP_W-1:0] timestamp;

  modport regfile(
      input hold,
      input sram_ready,
      input full_reset_req,
      input supervisor_reset,
      input seq_phase,
      input recovering,
      input ckpt_slot,
      input epoch_unrecoverable,
      input epoch_output_committed,
      input log_count,
      input held_writes,
      input last_recovery_cycles,
      input wdt_rung,
      input wdt_episode,
      input ring_head,
      input ring_wraps,
      input ring_drops,
      input timestamp
  );

  modport voter(output hold);
  modport sram(output sram_ready);
  modport sequencer(
      input hold,
      output full_reset_req,
      output seq_phase,
      output recovering,
      output ckpt_slot,
      output epoch_unrecoverable,
      output epoch_output_committed,
      output log_count,
      output last_recovery_cycles
  );
  modport hold_buffer(output held_writes);
  modport watchdog(output wdt_rung, output wdt_episode);
  modport event_log(output ring_head, output ring_wraps, output ring_drops, output timestamp);
  modport reset(output supervisor_reset);
endinterface
