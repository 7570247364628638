// Assertions on the event gather: every source lands in its own slots, in rank order.
module cv_event_slots_sva
  import cv_pkg::*;
#(
    parameter int unsigned VOTER = 3,
    parameter int unsigned SRAM = 2,
    parameter int unsigned EGRESS = 1,
    parameter int unsigned MERGE = 1,
    parameter int unsigned REPLICATOR = 3,
    parameter int unsigned SEQUENCER = 3,
    parameter int unsigned UNDO = 1,
    parameter int unsigned HOLD = 1,
    parameter int unsigned WATCHDOG = 3,
    parameter int unsigned REGFILE = 2,
    parameter int unsigned RANKED = 20
) (
    input logic [VOTER-1:0] voter_valid,
    input event_t [VOTER-1:0] voter_event,
    input logic [SRAM-1:0] sram_valid,
    input event_t [SRAM-1:0] sram_event,
    input logic [EGRESS-1:0] egress_valid,
    input event_t [EGRESS-1:0] egress_event,
    input logic [MERGE-1:0] merge_valid,
    input event_t [MERGE-1:0] merge_event,
    input logic [REPLICATOR-1:0] replicator_valid,
    input event_t [REPLICATOR-1:0] replicator_event,
    input logic [SEQUENCER-1:0] sequencer_valid,
    input event_t [SEQUENCER-1:0] sequencer_event,
    input logic [UNDO-1:0] undo_valid,
    input event_t [UNDO-1:0] undo_event,
    input logic [HOLD-1:0] hold_valid,
    input event_t [HOLD-1:0] hold_event,
    input logic [WATCHDOG-1:0] watchdog_valid,
    input event_t [WATCHDOG-1:0] watchdog_event,
    input logic [REGFILE-1:0] regfile_valid,
    input event_t [REGFILE-1:0] regfile_event,
    input logic [RANKED-1:0] ranked_valid,
    input event_t [RANKED-1:0] ranked_event
);

  // Sources in the rank order of the specification, each from bit 0 of its own slots
  localparam int unsigned SOURCES = 10;
  localparam int unsigned COUNT[SOURCES] = '{
      VOTER,
      SRAM,
      EGRESS,
      MERGE,
      REPLICATOR,
      SEQUENCER,
      UNDO,
      HOLD,
      WATCHDOG,
      REGFILE
  };

  logic   [SOURCES-1:0][RANKED-1:0] source_valid;
  event_t [SOURCES-1:0][RANKED-1:0] source_event;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_valid[source] = '0;
      source_event[source] = '0;
    end
    source_valid[0][VOTER-1:0] = voter_valid;
    source_event[0][VOTER-1:0] = voter_event;
    source_valid[1][SRAM-1:0] = sram_valid;
    source_event[1][SRAM-1:0] = sram_event;
    source_valid[2][EGRESS-1:0] = egress_valid;
    source_event[2][EGRESS-1:0] = egress_event;
    source_valid[3][MERGE-1:0] = merge_valid;
    source_event[3][MERGE-1:0] = merge_event;
    source_valid[4][REPLICATOR-1:0] = replicator_valid;
    source_event[4][REPLICATOR-1:0] = replicator_event;
    source_valid[5][SEQUENCER-1:0] = sequencer_valid;
    source_event[5][SEQUENCER-1:0] = sequencer_event;
    source_valid[6][UNDO-1:0] = undo_valid;
    source_event[6][UNDO-1:0] = undo_event;
    source_valid[7][HOLD-1:0] = hold_valid;
    source_event[7][HOLD-1:0] = hold_event;
    source_valid[8][WATCHDOG-1:0] = watchdog_valid;
    source_event[8][WATCHDOG-1:0] = watchdog_event;
    source_valid[9][REGFILE-1:0] = regfile_valid;
    source_event[9][REGFILE-1:0] = regfile_event;
  end

  initial begin
    int unsigned total;
    total = 0;
    for (int source = 0; source < SOURCES; source++) total += COUNT[source];
    assert (total == RANKED)
    else $error("cv_event_slots_sva: %0d source slots for %0d ranked slots", total, RANKED);
  end

  // The gather is wiring, so each slot must equal its source in the same cycle.
  always_comb begin
    int unsigned first;
    first = 0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int slot = 0; slot < COUNT[source]; slot++) begin
        assert (ranked_valid[first+slot] == source_valid[source][slot] &&
                ranked_event[first+slot] == source_event[source][slot])
        else
          $error(
              "cv_event_slots_sva: source %0d slot %0d not in ranked slot %0d",
              source,
              slot,
              first + slot
          );
      end
      first += COUNT[source];
    end
  end

endmodule

bind cv_event_slots cv_event_slots_sva #(
    .VOTER(voter_events.SLOTS),
    .SRAM(sram_events.SLOTS),
    .EGRESS(egress_events.SLOTS),
    .MERGE(merge_events.SLOTS),
    .REPLICATOR(replicator_events.SLOTS),
    .SEQUENCER(sequencer_events.SLOTS),
    .UNDO(undo_events.SLOTS),
    .HOLD(hold_events.SLOTS),
    .WATCHDOG(watchdog_events.SLOTS),
    .REGFILE(regfile_events.SLOTS),
    .RANKED(ranked_events.SLOTS)
) u_event_slots_sva (
    .voter_valid(voter_events.valid),
    .voter_event(voter_events.event_rec),
    .sram_valid(sram_events.valid),
    .sram_event(sram_events.event_rec),
    .egress_valid(egress_events.valid),
    .egress_event(egress_events.event_rec),
    .merge_valid(merge_events.valid),
    .merge_event(merge_events.event_rec),
    .replicator_valid(replicator_events.valid),
    .replicator_event(replicator_events.event_rec),
    .sequencer_valid(sequencer_events.valid),
    .sequencer_event(sequencer_events.event_rec),
    .undo_valid(undo_events.valid),
    .undo_event(undo_events.event_rec),
    .hold_valid(hold_events.valid),
    .hold_event(hold_events.event_rec),
    .watchdog_valid(watchdog_events.valid),
    .watchdog_event(watchdog_events.event_rec),
    .regfile_valid(regfile_events.valid),
    .regfile_event(regfile_events.event_rec),
    .ranked_valid(ranked_events.valid),
    .ranked_event(ranked_events.event_rec)
);
