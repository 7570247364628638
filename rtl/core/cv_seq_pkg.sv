// Sequencer states shared by the sequencer and its status decode.
package cv_seq_pkg;

  typedef enum logic [4:0] {
    SEQ_BOOT_RESET,
    SEQ_BOOT_WAIT,
    SEQ_RUN,
    SEQ_HALT,
    SEQ_LANE_RESET,
    SEQ_RESET_WAIT,
    SEQ_FLUSH,
    SEQ_STATE,
    SEQ_FILL,
    SEQ_COMMIT,
    SEQ_RB_HALT,
    SEQ_RB_DRAIN,
    SEQ_RB_RESET,
    SEQ_RB_WAIT,
    SEQ_REPLAY,
    SEQ_LOAD,
    SEQ_DISCARD,
    SEQ_RESTART_WAIT,
    SEQ_STOPPED
  } seq_state_e;

endpackage
