Design review
=============

The architecture plan was reviewed twice before the RTL was written, and the changes to the
request path, to the undo-log entry, to the handling of uncorrectable SRAM queue entries and to
the fate of event records at a supervisor reset, to the handling of uncorrectable router AR
table entries, to the SRAM row-stage data check with word-port chaining and to the rollback's
halt step under HOLD once each before their RTL. Each reviewer worked concrete cases through
the plan and reported only faults that could be shown with a failing case.
The table keeps every finding, the fix now in the design, and the test or run that covers it.
Test names refer to ``dv/tests/tests.list`` and ``dv/tests/tests_long.list`` (top level, with
the seed),
``dv/tests/tests_l1_32k.list`` (top level with a 32 KiB lane L1), ``dv/sram/tests.list``
(SRAM unit, marked "SRAM"), ``dv/unit/hold_buffer.list`` (hold buffer unit, marked "hold"),
``dv/unit/watchdog.list`` (watchdog unit, marked "watchdog"), ``dv/unit/event_log.list`` (event
log unit, marked "evlog"), the undo-log unit bench (marked
"undo") and the protocol models run by
``make model``. A test that stands in its list with a known-issue comment is marked "known
issue", and a finding that no test reaches says "not covered". The test plan maps every rule of
the specification, these findings included, to its tests and cover points.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Eight 64-bit checkpoint words written into one row on consecutive cycles. Each RMW read the
       row before the previous write landed, so only the last word survived. The same happened to
       consecutive event records, and a scrub write-back could overwrite a lane write.
     - high
     - Requests to one row take effect in arrival order with the row forwarded from the write
       stage. A correction or scrub write-back is dropped if any write to its row lies between
       its read and its write.
     - SRAM ``word_row``, ``rec_row``, ``scrub_race``, ``correction_race``; bank pipeline model
   * - DR-2
     - FLUSH only wrote back, so after a lane reset the lanes restarted with different L1
       contents and the reset lane was outvoted forever.
     - high
     - FLUSH writes back and then invalidates the whole L1 in every active lane.
     - ``dr2_cold_cache`` 271 to 273
   * - DR-3
     - AR1 (ID 1, device), AR2 (ID 1, SRAM), AR3 (ID 2, SRAM), AR4 (ID 2, device) with a slow
       device deadlocked the response merge.
     - high
     - Per-ID order is kept by order tables in the response merge. An SRAM read starts only when
       no older device read of its ID is open, and SRAM reads start out of order across IDs.
     - ``deadlock_merge`` 91
   * - DR-4
     - A queue read plus a full SECDED decode in the egress stage left no margin at 2.22 ns.
     - high
     - Backlog waits before the vote. Release and output stages are held in three copies with
       three voters, and the port is driven by their majority. No decode on the egress path.
     - ``egress_latency`` 93; timing of the stage in ``make synth``
   * - DR-5
     - Two logged RMWs started in one cycle on two banks and one undo-log entry was lost.
     - high
     - At most one logged RMW starts per cycle across all banks.
     - SRAM ``handoff_pair``; bank pipeline model
   * - DR-6
     - A device W presented before its AW reached the port late, and a device W behind SRAM W
       beats waited for a bank.
     - high
     - A W grant is made only for a burst whose AW has been voted. W beats follow a record of
       voted AW destinations.
     - ``traffic_s2`` 21 with ``+w_before_aw``, ``egress_latency`` 93
   * - DR-7
     - Eight full bank pipelines came to about 78,000 cells.
     - high
     - The banks share one read pipeline and one write pipeline. Fully written codewords keep
       the lanes' check bits.
     - cell count in ``make synth`` (see the README)
   * - DR-8
     - The recovery budget counted 550 cycles for the state phase instead of 1,024 requests.
     - medium
     - Budget corrected to about 3,300 cycles against 8,000.
     - ``recovery_ext`` 201 to 203 (3,652 cycles at worst) and ``recovery_sram`` 211 to 213
       (3,579 cycles at worst) with a 32 KiB lane L1, against the 8,000-cycle target
   * - DR-9
     - One PC upset gave three strikes inside the window and retired the lane before the first
       halt.
     - high
     - Strikes count per episode.
     - recovery model; watchdog ``one_episode``; ``ladder_pc_upset`` 705, 1705, 2705
   * - DR-10
     - A supervisor reset in mid-burst left the interconnect expecting W beats and delivered an
       old R as new data.
     - high
     - Owed W beats and open transactions are counted by logic reset only by ``rst_ni``. The cut
       burst is finished with null strobes and owed responses are dropped.
     - ``reset_sup_burst`` 73, ``reset_sup_read`` 74; the per-ID judgment of a stray response
       during the drain in ``stray_per_id`` 404
   * - DR-11
     - Rollback dropped committed DMR device writes that had not drained.
     - high
     - Commit marks held writes. Rollback discards only uncommitted ones.
     - recovery model; hold ``discard``; ``dr11_rollback_draining`` 274
   * - DR-12
     - Retiring a lane changed S in mid-traffic and skipped or doubled a slot.
     - high
     - Retiring masks the lane at once. S changes only at restart.
     - ``retire_lane`` 81 (software); ``ladder_retire_offsets`` 710, 1710, 2710 (ladder)
   * - DR-13
     - A posted OKAY for a held DMR write is not the final destination's response, and a
       device read-back before commit returns older data.
     - medium
     - No fix. Holding device writes in DMR mode is a requirement, and the specification states
       both effects with the hold buffer.
     - ``dr13_posted_okay`` 275
   * - DR-14
     - Patrol due times taken from the last read let a starved bank stretch its pass to 9.3 ms.
     - medium
     - Due times are fixed to the interval.
     - SRAM ``patrol_pass``, ``patrol_share``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - An upset cleared one W grant in lane 1's outbound delay. Lanes 0 and 2 wrote a slot and
       lane 1 did not, the voter waited for all three heads, and every lane stalled.
     - high
     - Lanes queue only their beats. The re-aligned handshakes form a token voted when the last
       lane's beat is due, and a missing beat counts against its lane. Restart clears every FIFO.
     - ``upset_drop_w_l1`` 44, ``upset_drop_ar_l2`` 45, ``upset_ready_aw_l0`` 46,
       ``fifo_pointer_upset`` 113
   * - SR-2
     - One upset in the last flop of the single reset synchronizer reset every TMR copy and the
       egress owed-beat count together, and the interconnect hung on a cut burst.
     - high
     - The reset synchronizers and the supervisor filter are held in three copies, and the reset
       is their majority.
     - ``reset_sync_upset`` 111, ``tmr_copy_upset`` 112
   * - SR-3
     - After one long stall the empty slots of every granted cycle kept the channel above S + 3
       for good, and a device AR waiting for its ID's SRAM read started the same backlog.
     - high
     - Only beats are queued. SRAM requests queue after the vote, and same-ID order is kept in
       the response merge, so no internal wait delays a device beat.
     - ``latency_after_stall`` 92, ``egress_latency`` 93, ``deadlock_merge`` 91. The vote cycle
       that an SRAM-bound W beat took between two device W beats is gone with the device queues
       (see the request path review)
   * - SR-4
     - On a return from DMR to TMR, new device writes overtook committed held writes still
       draining, and a device register kept the older value.
     - high
     - At a checkpoint that returns to TMR the lanes stay halted until every committed held write
       has been sent and its B received.
     - recovery model; hold ``tmr_after_commit``, ``sup_reset_tmr``; ``dmr_to_tmr_drain`` 262
       and ``dmr_to_tmr_register`` 276
   * - SR-5
     - A partial write re-encoded an uncorrectable codeword with fresh check bits, so corrupt data
       read back with OKAY. Random power-up contents made the first partial writes fail the same
       way.
     - high
     - A partial write onto an uncorrectable codeword keeps its old bits and answers SLVERR. The
       controller fills the SRAM with zero codewords after the power-on reset.
     - SRAM ``partial_on_ue``, ``fill_reset``; ``sram_partial_on_ue`` 103
   * - SR-6
     - A supervisor reset cleared a presented AWVALID before AWREADY.
     - high
     - The egress release and output stages are reset only by ``rst_ni``, and a presented beat
       stays until accepted.
     - ``reset_sup_awstall`` 75

Request path review
-------------------

The change that moved the device backlog behind the vote was reviewed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RP-1
     - With the egress W channel stalled and the device W queue full, a NO_MAJORITY vote started
       HOLD, and the first null beat of the open burst was written over a queued voted beat. A null
       beat offered to a full SRAM W queue was refused, so the burst never ended and the rollback
       drain timed out.
     - medium, high as proposed
     - The router takes a W beat, voted or null, only while the registered count of its
       destination queue shows room, and a queue slot is written only when the queue is not full.
     - router queue unit bench (beats held at a full queue against a reference queue, with the
       queue checker bound); router checker in every top-level run; ``hold_full_w_queues`` 601 to
       603. There HOLD starts with an open SRAM burst and the SRAM W queue full, and the rollback
       completes. A second HOLD starts with the egress W channel stalled and the device W queue
       full of voted beats, with an open device burst in 601 and 602 and both W queues full at
       once in 603, and ends in the full-reset request after the drain, because the device AW
       made the epoch output-committed. The test fills the SRAM W queue by forcing the write
       merge's request to the row pipeline low, which stands for a long write stall
   * - RP-2
     - A majority of lanes kept 17 SRAM writes open. The 17th AW got no order entry, was refused
       by the full SRAM AW queue without notice, and its W beats were merged under the next AW, so
       protected memory was written at the wrong row and no B came back.
     - medium
     - The router accepts a voted beat only with a free order entry and room in the SRAM AW queue
       or the device queue, and the voter only with room in its burst queue, all from registered
       state. For lanes that keep the rules these gates never bind.
     - router checker (AR and AW taken in the vote cycle while no majority of lanes is over the
       limit) in every top-level run, voter checker (a full burst queue holds the AW) in the voter
       unit bench, whose lanes exceed the limit; at the top level ``reads_over_limit`` 422 keeps
       every lane over the limit on reads and ``writes_over_limit`` 423, 1423 and 2423 on writes
   * - RP-3
     - The proposed egress timing text named no exception for device writes held in DMR mode,
       which wait for their commit.
     - medium
     - Held device writes are listed as an exception, and in DMR mode an AW counts as passed to
       the egress when the hold buffer takes it.
     - specification text; ``retire_lane`` 81
   * - RP-4
     - "At most 8 beats ahead of the egress port" left out the release and output stages, and the
       W-before-AW row still said the AW only had to be voted.
     - low
     - The bound is stated in front of the egress release stage, and the row names the pass to the
       egress for a device AW.
     - voter checker (slots and queued beats within each queue's depth outside HOLD)
   * - RP-5
     - An upset of a single-flop empty flag switched the head select of all three copies of a
       device queue, so a stale slot was released and the voted beat lost.
     - low
     - The empty flag sits in ``cv_tmr_reg`` with the pointers and the count.
     - ``device_queue_upset`` 115, 1115 and 2115 (one copy of the empty flag, a read pointer bit,
       a write pointer bit and a count bit, each flipped while its queue is stalled)

Undo-log mark review
--------------------

The change that logs a row holding an uncorrectable codeword as read, with a mark per codeword,
was reviewed before its RTL was written. Before it, such a row stopped the replay like an upset
in the log and raised the full-reset request, although the entry held the committed image. The
reviewed plan had a flag and a parity bit per codeword, and the findings led to the 2-bit
syndrome class that the design now uses.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - UM-1
     - Two log upsets in a flagged double-error codeword (four flipped positions that XOR to
       zero) passed the parity check and wrote a valid codeword with wrong data, read with OKAY.
       An odd-parity copy could likewise become a false correction.
     - high
     - A marked codeword is written back only while its syndrome keeps the class it was logged
       with. A mark 3 copy with a zero syndrome and a mark 2 copy with a position of 136 or less
       stop the replay.
     - undo ``undo_marked_upset`` (both cases); undo-log checker (class of every replayed
       codeword)
   * - UM-2
     - One upset of a flag or parity bit of a clean codeword, in any entry, stopped the replay
       and raised the full-reset request.
     - medium
     - Mark 0 becomes 1 or 2 after one upset, and both accept a zero syndrome, so the clean
       codeword is written and the replay goes on.
     - undo ``undo_marked_codeword``, ``undo_inject_entry`` (mark upsets on clean codewords)
   * - UM-3
     - A flag flop upset in SRAM stage 4 turned a clean codeword into a valid flagged one, which
       lost its SECDED protection in the log.
     - low
     - The SRAM registers the mark itself and the log stores it unchanged. The stage-4 mark
       register and the replay's mark-error bits were later triplicated.
     - SRAM ``mark_upsets`` (one copy flipped while a logged row waits in stage 4); undo
       ``undo_mark_error_upset`` (one copy flipped in every replay cycle)
   * - UM-4
     - A false correction of a codeword beside an uncorrectable one was logged as clean and
       written by the replay, so memory differed from the committed image and the ``MBU`` and
       ``SRAM_CE`` evidence was lost.
     - low
     - A row that holds an uncorrectable codeword is logged as read, its single-error codewords
       with mark 1.
     - SRAM ``handoff_ue``, SRAM hand-off check in every SRAM test; undo
       ``undo_marked_codeword``
   * - UM-5
     - The undo injection kind could not reach the mark bits, so no self-test exercised them.
     - low
     - The undo kind accepts entry bits 0 to 575.
     - regfile unit bench (``regfile_inject_refusals``); undo ``undo_inject_entry``

SRAM queue entry review
-----------------------

The change that acts on uncorrectable entries of the SRAM controller queues was reviewed before
its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - QU-1
     - A W beat refused for an uncorrectable queue entry lost 16 bytes of a lane write-back with
       only SLVERR. The lanes answered FLUSH anyway and the checkpoint committed the loss in all
       three lanes.
     - high
     - A refused W beat, for bad strobes or bad data, also asks for a rollback, which turns a
       running checkpoint into a rollback at once, as HOLD does.
     - SRAM ``queue_ue_w`` (one rollback request); ``sram_queue_ue_w`` 106 (rollback to the
       committed image)
   * - QU-2
     - Two flipped bits in a replay row, which the controller wrote without a decode, left memory
       unlike its checkpoint image after a rollback reported as successful.
     - medium
     - Stage 2 takes the replay row itself, stage 3 writes the copy it checked, and a codeword
       out of the class of its undo-log mark raises the full-reset request with ``QUEUE_UE`` 6.
       A codeword logged as uncorrectable passes under its mark.
     - SRAM ``queue_ue_replay``
   * - QU-3
     - After issue, a word-port write travels in plain stage flops and is encoded afresh in stage
       3, so one upset commits a wrong state word. The plan presented the word slot as covered.
     - medium
     - None in this change. Closed later by the row-stage data check (byte parity from the
       source and an old-row parity check in stage 3, reviewed below as WD-1 to WD-4).
     - SRAM ``data_upsets``; ``sram_row_upset_word`` 107
   * - QU-4
     - Gating every AR beat with the poisoned head stalled an older burst that was already issuing.
     - low
     - Only a new burst waits for a poisoned head.
     - SRAM ``queue_ue_ar`` (four-beat bursts); controller checker
   * - QU-5
     - The specification fixed the cycle and order of ``QUEUE_UE`` against ``SRAM_CE`` and
       ``SRAM_UE``, mixed one record per entry with coalescing, and left out the device responses
       that wait behind a lost entry.
     - low
     - The cycle and order are free, only the coalescing rule is kept, and the waiting device
       responses and ``m_rready_o`` are stated.
     - specification text

Event record reset review
-------------------------

The rule that a record handed to the SRAM controller before a supervisor reset is either written
into the ring or counted in ``RING_DROPS`` was reviewed before its RTL was written. The reviewer
also worked through a reset in every stage of the record's path, several records in flight,
records sharing a row and the word port, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EV-1
     - ``RING_WRAPS`` is 2^32 - 2 and ``RING_HEAD`` 511. A handshake takes the count to 2^32 - 1,
       and a reset then takes the record back. A rewind that skips the decrement whenever the
       count is saturated leaves 2^32 - 1, because it cannot tell a count saturated before the
       handshake from one saturated by it.
     - low
     - A flag in the ring register is set when a wrap step finds the count already saturated, and
       only that flag stops the decrement.
     - evlog ``wrap_hold`` 25 to 27 (a reset across the wrap below saturation and at it); event
       log checker

Router AR table review
----------------------

The change that stops a parked SRAM read whose AR table entry does not decode, and reports it as
``QUEUE_UE`` 9, was reviewed before its RTL was written. So was the later change that checks the entry at its start
and presents the AR from a register (AT-5 and AT-6). The fix of AT-3, with the decoder's flag on
the start acknowledge, was replaced by that change.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AT-1
     - Queue number 7 was also planned for another new ``QUEUE_UE`` source, so a record with
       address 7 could not be told apart.
     - medium
     - The queue table gives 7 to row-stage data, 8 to the word slot and 9 to the router AR
       table, and the controller, the reference model and the tests use the same numbers.
     - ``router_table_ue`` 107 (record with queue 9)
   * - AT-2
     - An AR presented while the SRAM AR queue is full can turn uncorrectable when a flop of the
       issue register flips. Its VALID then falls without a handshake, which the router checker's
       stable-AR assertion did not allow, and no test flipped the issue register.
     - low
     - The checker allows the fall only when the table reports the loss in the next cycle. A new
       test flips the issue register while the SRAM holds the AR back.
     - ``router_table_ue_held`` 109, 1109 and 2109; router checker
   * - AT-3
     - With the lost flag registered, the issue register holding a failed entry could still pop
       or take the next start in the cycle the decoder first flagged it, so the merge marked one
       more read started than the proposal allowed.
     - low
     - The issue register pops and reloads only on a presented AR that the SRAM takes, so a
       failed entry neither leaves nor is overwritten. The decoder's flag now reaches the start
       acknowledge, a path that ``make synth`` times on the current RTL, with no negative
       data-path slack before placement (README, Measured results).
     - router checker (no start in the cycle the entry is found or after it) in
       ``router_table_ue`` and ``router_table_ue_held``
   * - AT-4
     - A report held in one plain flop would let one upset of that flop raise the full-reset
       request with no table error.
     - low
     - The report is a bit of the triplicated issue state, so one upset copy is outvoted.
     - not covered (no test upsets a copy of the report bit)
   * - AT-5
     - With the check moved to the start, the AR is presented from a register. If the issue
       register and its spare both fail in the cycle the SRAM takes the AR, which needs two
       multi-bit upsets, the damaged AR is performed and reported only one cycle later.
     - low
     - Not closed in the router. The interface specification states the exception under Queue
       entries. A poison bit carried with the AR into the SRAM AR queue would close it, but it
       changes ``cv_sram_if`` and the controller's queue, whose direct push into a free head has
       no check.
     - not covered (no test fails both copies)
   * - AT-6
     - The proposed fallback to the table entry put a sixteen-way select by the issue tag and a
       second decoder on ``ar_o``, about 1,040 to 1,110 ps in layout against its 1,104 ps
       boundary time.
     - medium
     - The started entry is loaded into a spare register beside the issue register in the start
       cycle, so ``ar_o`` has two decoders side by side and one 2:1 select. A registered copy of
       the table entry, loaded a cycle after the start, was not taken, because an AR can be
       taken in its first presented cycle. Before placement the part met the port times of the
       budgets of that time (``ar_o`` at 975 ps). Its layout on RTL 2cabeff, whose AR table is the
       current one, misses setup at the slow corner by 17.3 ps (README, Layout results).
     - ``router_path_taken`` and ``router_path_issue``; OpenSTA on ``make netlist
       UNIT=u_router.u_ar_table``

SRAM row data review
--------------------

The change that carries byte parity with re-encoded SRAM write data, checks the old row in stage
3 and chains word writes to one row was reviewed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WD-1
     - A lane write dropped for an upset byte in stage 3 was still forwarded from stage 4. A
       second lane write to the same row took the merged row with the flipped byte under fresh
       check bits, wrote it with OKAY and logged it as its old row, so the rollback the first
       write asked for restored the corrupted row. A patrol or correction write-back behind it
       did the same without a log entry.
     - high
     - A dropped operation leaves a triplicated flag in stage 4. An operation that takes its row
       from that stage, by the stage-1 forward or by a chain, inherits it and is dropped too,
       whatever its kind, with SLVERR, an error answer or no write-back.
     - SRAM ``data_upsets`` (pairs of writes to two codewords of one row, the second forwarded
       from the dropped first); ``sram_row_upset_lane`` 108 (rollback to the committed image)
   * - WD-2
     - The same-row assertions of the controller checker fired on every chained word write,
       because a chained operation holds the row of the write in the next stage.
     - medium
     - Chained operations are exempt from those properties, and new ones check that a chain links
       two word writes of one row in adjacent stages and that the follower enters stage 3 with
       the row the leader leaves for stage 4.
     - controller checker in every SRAM and top-level test; SRAM ``word_rate``, ``word_row``
   * - WD-3
     - The new ``QUEUE_UE`` address 7 was claimed by this change and by the router AR table
       change.
     - medium
     - Address 7 names the SRAM row-stage data, 8 the SRAM word slot and 9 the router AR table.
     - SRAM ``data_upsets`` (address 7), ``queue_ue_word`` (address 8)
   * - WD-4
     - The bank pipeline protocol model holds only the bypasses of the plan, so the chain, its
       issue rule and a write dropped in stage 4 are not model-checked.
     - medium
     - The model gains one data upset of a lane write before its write. The dropped write
       forwards its row to the younger row operations of its row, as the RTL does, and taints
       them. The chain is not modelled on its own, because the model already forwards the
       written row to every younger access of the row.
     - protocol model ``bank`` and its planted fault ``bank_dropped_row_untainted``

Rollback halt under HOLD review
-------------------------------

Every rollback asked for by HOLD waited out the 4,096 cycles of its halt step, because a lane that
waits for answers that HOLD stopped cannot halt. The change that ends that step once halted flags
can be trusted was reviewed before its RTL was written. The reviewer worked through HOLD on AR, AW
and a mid-burst W beat, a lane that can still halt with a device read owed, HOLD in the halt step of
a checkpoint and in its flush or state step, HOLD from a full W queue, and the epoch flags judged at
the end of the drain, and found no fault in them. Upsets on the single HOLD net between the voter
and the sequencer were not worked through, and the ladder's response to the missing step strikes was
checked only at the sequencer boundary.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SQ-1
     - In a rollback that did not start on HOLD the grants stay open in the halt step, so a beat
       voted there can raise HOLD late, for example 2,000 cycles into the step. The sequencer then
       ends the step in the next cycle, which is right, but a step bound stated as 10 cycles
       under HOLD would fail that run.
     - low
     - The bound under HOLD is the later of 10 cycles after halt rises and 1 cycle after HOLD
       rises, in the specification and in the step-time check.
     - step-time check in every top-level run; ``hold_late_in_halt`` 611 to 613 (TMR, a
       software rollback with HOLD raised by a W beat late in its halt step; the DMR case is not
       covered)

Lane-write keep rule review
---------------------------

A lane write whose old row failed the row stage's data check on any codeword used to be dropped,
so one flop upset in the stage-3 old row cost a rollback, and the full-reset request in an
output-committed epoch. The rule now drops the write only for a mismatch on a codeword that it
re-encodes, on a codeword with a nonzero syndrome, or in a row that holds an uncorrectable
codeword. An untouched clean codeword with one flipped bit is written back and logged with that
bit, for SECDED to correct later (Covellite-TMR interface specification, Row stage data). This
review ran after the RTL of the change was written. The reviewer had no part in the change,
read its specification text and RTL, and ran a probe and two planted faults on a copy of the SRAM
bench. A second upset on the kept codeword before the patrol, a replay of the kept row, flips in
check bits, neighbouring codewords of the interleave, a younger operation forwarded from stage 4
and a patrol write-back on the same row showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - KW-1
     - The relaxed hand-off check took its allowance from the design's own old-row flag, so a
       keep rule that also kept a codeword with a nonzero syndrome (or a row with an
       uncorrectable codeword) passed every SRAM-bench test and the check.
     - medium
     - The checker restates the rule from the stage-3 row, the stage-2 syndromes and the
       write's strobes, asserts that a write failing the check on a covered codeword writes no
       row, and allows a kept codeword only with exactly one bit flipped since stage 3 loaded
       it.
     - SRAM ``old_row_flips`` 101, 99 and 100 (three cases); both planted faults fail it on a
       copy (test plan, Shared SRAM)
   * - KW-2
     - A codeword logged with a kept flip under mark 0 stops the replay with ``REPLAY_ERROR``
       when its stored mark changes to 2 or a second upset lands in it, where a clean codeword
       was harmless.
     - low
     - The specification's Undo log section states the narrower guarantee. No design change.
     - none; no test replays a log entry that holds a kept flip
   * - KW-3
     - Three or more flipped flops in one untouched clean codeword keep the write and store
       the errors, which a later read can miscorrect.
     - low
     - Stated beside the other multi-error limits of the code (SECDED(137,128)). The checker
       flags it in simulation.
     - hand-off class check in every SRAM-bench and top-level run

Two lanes in the vote, slot retry and confirmed requests
--------------------------------------------------------

This change lets the two lanes that a rollback leaves in the vote run in DMR mode until the third
rejoins, retries a failed checkpoint-slot step once, takes HOLD and the full-reset and fault
requests only in the second of two high cycles, and refuses a CTRL write that would leave fewer
than two voting lanes. A review before its RTL found five faults, which were fixed in the change.
Their written record was not kept, so they are not listed here and their ids
(SQ-2 to SQ-4, HD-1, HD-2) are not used again. A second review of the change as built, by a
reviewer with no part in it, worked from the requirements and the specification only and read
no RTL. It found the rows below. Class (a) means the RTL was sound and the specification gained
the statement, (b) a fix in the RTL with a test that failed before it, and (c) listed in the
known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SQ-5
     - One row-stage upset fails a chained run of slot words, and the second error answer
       could be read as the second error of the sequence.
     - high
     - (a) Errors on requests in flight at the first error belong to the first run; only an
       error in the run again counts as the second.
     - ``ckpt_slot_retry`` 112, ``rollback_load_retry`` 114
   * - SQ-6
     - An uncorrectable codeword in the spare slot fails every half-codeword state write into
       it, so the boot checkpoint fails after every supervisor reset until ``rst_ni``.
     - high
     - (c) Needs whole-codeword slot writes on the SRAM word port. Two upsets in one codeword
       are needed first.
     - none
   * - SQ-7
     - A rollback request held during a checkpoint that then turns into a rollback would be
       taken inside the new rollback window and refused.
     - medium
     - (a) The held request is cleared through the halt and drain steps of every rollback.
     - ``ckpt_slot_retry_twice`` 115
   * - SQ-8
     - In the checkpoint where a left-out lane rejoins, a missed step by that lane raises the
       full-reset request although the two voting lanes are sound.
     - medium
     - (c) Needs a DMR commit path that leaves the lane out again.
     - none
   * - SQ-9
     - With ``CKPT_INTERVAL`` = 0 a left-out lane never rejoins.
     - medium
     - (c) A checkpoint request at the restart was built and taken out again, because the
       two-lane tests and the reference model's sequence rules expect the DMR period.
     - ``rollback_lost_rejoin`` 251, a listed known issue
   * - SQ-10
     - A CTRL write that clears a voting lane in the cycle another lane leaves the vote is
       answered OKAY, and one member remains.
     - medium
     - (c) The specification states the mask the write is judged against. A full fix needs that
       cycle's retirements at the register file.
     - none
   * - SQ-11
     - The SRAM controller's and the watchdog's rollback requests are one-cycle pulses, so one
       upset on either net starts a rollback.
     - medium
     - (c) Needs both requests held as levels until the restart.
     - none
   * - SQ-12
     - The cycle in which ``sup_fault_o``, ``STATUS.FULL_RESET`` and halt show a confirmed
       request was not given.
     - low
     - (a) Raised in c + 2 for a request issued in c.
     - step-time check
   * - SQ-13
     - A STEP strike of a left-out lane near the end of the load step can land before or after
       the restart and so climb a rung or not.
     - low
     - (c) The specification states that a strike in the restart cycle opens a new episode one
       rung up. A fixed order needs a wait in the restart step.
     - none
   * - SQ-14
     - The lanes of a checkpoint's step 2 in a checkpoint that turns into a rollback had no
       stated fate.
     - low
     - (a) They are reset and loaded with the other members.
     - none
   * - SQ-15
     - No cycle for ``LANE_RETIRED`` of a lane already out of the vote mask.
     - low
     - (a) Stated.
     - watchdog bench ``left_out_retire``
   * - SQ-16
     - ``STEP_RETRY`` and ``LANE_RESET`` could meet in one event slot.
     - low
     - (a) ``LANE_RESET`` is posted in the second cycle of step 2.
     - ``ckpt_slot_retry`` 112
   * - SQ-17
     - Whether a checkpoint's retry carries into the rollback it turns into was not stated.
     - low
     - (a) One retry per sequence, the rollback included.
     - ``ckpt_slot_retry_twice`` 113
   * - SQ-18
     - Whether answers that arrive after the first error are voted and written was not stated.
     - low
     - (a) The first run stops in the cycle after the error answer.
     - ``ckpt_slot_retry`` 112
   * - SQ-19
     - A ``SEQ_CMD.ROLLBACK`` with its access phase in the cycle before a rollback's restart or
       in the restart cycle was held and then refused, raising the full-reset request.
     - low
     - (b) Such a write is dropped.
     - ``rollback_restart_command`` 252 and 253 (both failed before the fix)

Finished writes and drain review
--------------------------------

In HOLD the voter finished every open burst with null beats, and the B of each such write still
reached the lanes, although they had not handed over its W beats (AMBA AXI protocol
specification, A3.3.1). A checkpoint that met HOLD or a refused W beat in its flush step turned
into a rollback whose drain step waited for FLUSH answers that the lanes could not give without
grants, so it raised the full-reset request after 4,096 cycles. The change that finishes open
bursts in the drain step too, drops the B of every write finished this way and stops the state
engine when the drain step begins was reviewed before its RTL was written, by working concrete
cases through the proposal and the RTL it changes. Nothing was simulated for the review. The
proposal's own cases, an AW accepted in the cycle of the failing vote, a burst closed by a lane
beat in that cycle, two interleaved IDs, 16 writes outstanding, a DMR posted OKAY, a supervisor
reset in finish mode and the end of the drain showed no fault. The review did not check that the
SRAM controller and the hold buffer never answer before the last W beat, the idle flags of the
SRAM controller and the egress port, the undo log under long null-strobe bursts, a retirement in
mid-burst under HOLD, or the timing of the count of open writes.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FW-1
     - TMR with skew 2. An SRAM write X of one beat has its AW voted. The lanes hand over an AR
       with no majority at lane-relative t and X's only W beat at t + 1. HOLD rises at t + 4,
       before X's beat is voted, so X is finished and gets no B, although every lane handed over
       all its W beats. The proposed rule named the writes whose beats the lanes had not all
       handed over, so it promised a B that never comes. Beats handed over up to S + 1 cycles
       before the drain step meet the same fate.
     - medium
     - The rule names the writes whose last W beat had not been voted and passed on when the
       finishing began, and says that their beats already handed over are dropped
       (Covellite-TMR interface specification, Voting).
     - merge checker (``a_b_issue`` against the checker's own set of open writes) in every
       top-level run; ``hold_open_writes`` 621, 1621, 2621, ``hold_open_older`` 622 and
       ``hold_open_device`` 623
   * - FW-2
     - A refused W beat in the flush step starts the drain step at cycle D. G(D) can still be
       high, so the lanes hand over the AW of a further write-back E, which is voted at
       D + S + 1, allocated and finished with null beats. Marking the open writes only in the
       first finish cycle misses E, and its B reaches the lanes. W beats granted at G(D) would
       also be taken after the finishing began.
     - high
     - Finish mode holds all three channels, so nothing is voted in it, and the merge marks the
       open writes in every cycle of finish mode, with the open count and the finish flag taken
       from the register cycle of the first null beat. Keeping each burst's order-table index in
       the voter's burst queue and marking exactly the entries that get a null beat was not
       taken, because it adds 16 triplicated 4-bit fields to the voter, while the count gives the
       same set from the age matrix the merge already has.
     - voter proof (``finish_on_hold_or_drain``, ``finish_releases_nothing``); voter checker
       (``finish_drops_grants``, ``finish_stops_pops``); merge checker (``a_b_after_last_w``,
       ``a_b_issue``); ``flush_refused_rollback`` 633, 1633, 2633 (whether a write-back AW was
       voted in the drain step is not checked by the test)
   * - FW-3
     - With finish mode tied to the drain step, a drain that runs into its limit (the device
       stalls W for 4,096 cycles) stops the null beats, and a device burst already started on
       the egress port waits for its WLAST until a supervisor reset.
     - low
     - Finish mode is set one cycle into the drain step and cleared only at the restart or a
       reset.
     - voter proof (``finish_kept_until_restart``); the drain-limit case itself is not covered
   * - FW-4
     - The proposed rule that an answer to a request issued before the engine last started is
       discarded cannot be built, because the state port carries no tag. Counting the owed
       answers at the stop does not work either. After HOLD in the flush step the FLUSH answers
       are never given, so the first WRITE answer of the load step is dropped in every lane,
       every lane misses the step and the full-reset request follows.
     - medium
     - The rule is dropped. The engine is idle from the drain step's second cycle on and takes no
       answer while idle. The lane reset, its settle time and the replay lie between the drain
       and the load step, and an answer sent before the reset arrives within S + 1 cycles.
     - sequencer checker (``engine_idle_in_drain``, ``stale_answer_while_idle``,
       ``slot_answered_before_start``) in every top-level run; ``flush_hold_rollback_dmr`` 631,
       1631, 2631 and ``flush_hold_rollback_tmr`` 632, 1632, 2632 (the load step after owed
       FLUSH answers completes)
   * - FW-5
     - Sentences of the specification left false by the change: an order entry held until its
       response is issued (Queue bounds), a posted OKAY that "has gone" (DMR hold buffer), a drain
       that waits with no state-port request unanswered (Step lengths), the row on HOLD in
       mid-burst (Where requests meet) and a lane that handed over a beat that raised HOLD being
       never answered (Rollback sequence).
     - low
     - Each sentence now states the rule as it stands.
     - none (documents)
