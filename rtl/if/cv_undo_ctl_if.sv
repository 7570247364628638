// Commit, replay and epoch flags between the sequencer and the undo log.
interface cv_undo_ctl_if;
  import cv_pkg::*;

  logic                    commit;           // one cycle: empty the log, clear the epoch flags
  logic                    replay_start;     // one cycle: replay every entry newest first
  logic                    replay_busy;
  logic                    replay_done;      // one cycle: last replay row handed to the SRAM
  logic                    replay_error;     // one cycle: uncorrectable entry, replay stopped
  logic                    high_water;       // entry count above LOG_HIGH_WATER
  logic                    unrecoverable;    // the log overflowed in this epoch
  logic                    output_committed; // a device write left in this epoch
  logic [UNDO_COUNT_W-1:0] count;

  modport sequencer(
      output commit,
      output replay_start,
      input replay_busy,
      input replay_done,
      input replay_error,
      input high_water,
      input unrecoverable,
      input output_committed,
      input count
  );

  modport log(
      input commit,
      input replay_start,
      output replay_busy,
      output replay_done,
      output replay_error,
      output high_water,
      output unrecoverable,
      output output_committed,
      output count
  );
endinterface
