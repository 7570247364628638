// Posted events of every source gathered into one slot vector in rank order.
module cv_event_slots
  import cv_pkg::*;
(
    cv_event_if.sink   voter_events,
    cv_event_if.sink   sram_events,
    cv_event_if.sink   egress_events,
    cv_event_if.sink   merge_events,
    cv_event_if.sink   replicator_events,
    cv_event_if.sink   sequencer_events,
    cv_event_if.sink   undo_events,
    cv_event_if.sink   hold_events,
    cv_event_if.sink   watchdog_events,
    cv_event_if.sink   regfile_events,
    cv_event_if.source ranked_events
);

  if (voter_events.SLOTS != VOTER_EVENT_SLOTS || sram_events.SLOTS != SRAM_EVENT_SLOTS ||
      egress_events.SLOTS != EGRESS_EVENT_SLOTS || merge_events.SLOTS != MERGE_EVENT_SLOTS ||
      replicator_events.SLOTS != REPLICATOR_EVENT_SLOTS ||
      sequencer_events.SLOTS != SEQUENCER_EVENT_SLOTS || undo_events.SLOTS != UNDO_EVENT_SLOTS ||
      hold_events.SLOTS != HOLD_EVENT_SLOTS || watchdog_events.SLOTS != WATCHDOG_EVENT_SLOTS ||
      regfile_events.SLOTS != REGFILE_EVENT_SLOTS || ranked_events.SLOTS != EVENT_SLOTS)
      begin : g_bad_slots
    $error("cv_event_slots: an interface's slots differ from the package");
  end

  assign ranked_events.valid[VOTER_EVENT_FIRST+:VOTER_EVENT_SLOTS] = voter_events.valid;
  assign ranked_events.valid[SRAM_EVENT_FIRST+:SRAM_EVENT_SLOTS] = sram_events.valid;
  assign ranked_events.valid[EGRESS_EVENT_FIRST+:EGRESS_EVENT_SLOTS] = egress_events.valid;
  assign ranked_events.valid[MERGE_EVENT_FIRST+:MERGE_EVENT_SLOTS] = merge_events.valid;
  assign ranked_events.valid[REPLICATOR_EVENT_FIRST+:REPLICATOR_EVENT_SLOTS] = replicator_events.valid;
  assign ranked_events.valid[SEQUENCER_EVENT_FIRST+:SEQUENCER_EVENT_SLOTS] = sequencer_events.valid;
  assign ranked_events.valid[UNDO_EVENT_FIRST+:UNDO_EVENT_SLOTS] = undo_events.valid;
  assign ranked_events.valid[HOLD_EVENT_FIRST+:HOLD_EVENT_SLOTS] = hold_events.valid;
  assign ranked_events.valid[WATCHDOG_EVENT_FIRST+:WATCHDOG_EVENT_SLOTS] = watchdog_events.valid;
  assign ranked_events.valid[REGFILE_EVENT_FIRST+:REGFILE_EVENT_SLOTS] = regfile_events.valid;

  assign ranked_events.event_rec[VOTER_EVENT_FIRST+:VOTER_EVENT_SLOTS] = voter_events.event_rec;
  assign ranked_events.event_rec[SRAM_EVENT_FIRST+:SRAM_EVENT_SLOTS] = sram_events.event_rec;
  assign ranked_events.event_rec[EGRESS_EVENT_FIRST+:EGRESS_EVENT_SLOTS] = egress_events.event_rec;
  assign ranked_events.event_rec[MERGE_EVENT_FIRST+:MERGE_EVENT_SLOTS] = merge_events.event_rec;
  assign ranked_events.event_rec[REPLICATOR_EVENT_FIRST+:REPLICATOR_EVENT_SLOTS] = replicator_events.event_rec;
  assign ranked_events.event_rec[SEQUENCER_EVENT_FIRST+:SEQUENCER_EVENT_SLOTS] = sequencer_events.event_rec;
  assign ranked_events.event_rec[UNDO_EVENT_FIRST+:UNDO_EVENT_SLOTS] = undo_events.event_rec;
  assign ranked_events.event_rec[HOLD_EVENT_FIRST+:HOLD_EVENT_SLOTS] = hold_events.event_rec;
  assign ranked_events.event_rec[WATCHDOG_EVENT_FIRST+:WATCHDOG_EVENT_SLOTS] = watchdog_events.event_rec;
  assign ranked_events.event_rec[REGFILE_EVENT_FIRST+:REGFILE_EVENT_SLOTS] = regfile_events.event_rec;

endmodule
