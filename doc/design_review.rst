Design review
=============

The architecture plan was reviewed twice before the RTL was written. Each reviewer worked
concrete cases through the plan and reported only faults that could be shown with a failing case.
The table keeps every finding, the fix now in the design, and the test or run that covers it.
Test names refer to ``dv/tests/tests.list`` (top level), ``dv/sram/tests.list`` (SRAM unit, marked
"SRAM") and the protocol models run by ``make model``. A finding whose part is not built yet names
the rule in the specification and stays "not yet covered".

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
     - specified in the lane rules; not yet covered (checkpoint not built)
   * - DR-3
     - AR1 (ID 1, device), AR2 (ID 1, SRAM), AR3 (ID 2, SRAM), AR4 (ID 2, device) with a slow
       device deadlocked the response merge.
     - high
     - Per-ID order is kept by order tables in the response merge. An SRAM read starts only when
       no older device read of its ID is open, and SRAM reads start out of order across IDs.
     - ``deadlock_merge``
   * - DR-4
     - A queue read plus a full SECDED decode in the egress stage left no margin at 2.22 ns.
     - high
     - Backlog waits before the vote. Release and output stages are held in three copies with
       three voters, and the port is driven by their majority. No decode on the egress path.
     - ``egress_latency``; timing of the stage in ``make synth``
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
     - ``traffic_s2`` with ``+w_before_aw``, ``egress_latency``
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
     - not yet covered (checkpoint not built)
   * - DR-9
     - One PC upset gave three strikes inside the window and retired the lane before the first
       halt.
     - high
     - Strikes count per episode.
     - recovery model; not yet covered in RTL (watchdog not built)
   * - DR-10
     - A supervisor reset in mid-burst left the interconnect expecting W beats and delivered an
       old R as new data.
     - high
     - Owed W beats and open transactions are counted by logic reset only by ``rst_ni``. The cut
       burst is finished with null strobes and owed responses are dropped.
     - ``reset_sup_burst``, ``reset_sup_read`` (a known issue remains, see the README)
   * - DR-11
     - Rollback dropped committed DMR device writes that had not drained.
     - high
     - Commit marks held writes. Rollback discards only uncommitted ones.
     - recovery model; not yet covered in RTL (hold buffer not built)
   * - DR-12
     - Retiring a lane changed S in mid-traffic and skipped or doubled a slot.
     - high
     - Retiring masks the lane at once. S changes only at restart.
     - ``retire_lane`` (a known issue remains, see the README)
   * - DR-13
     - A posted OKAY for a held DMR write is not the final destination's response, and a
       device read-back before commit returns older data.
     - medium
     - No fix. Holding device writes in DMR mode is a requirement, and the specification will
       state both effects with the hold buffer.
     - not applicable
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
     - ``upset_drop_w_l1``, ``upset_drop_ar_l2``, ``upset_ready_aw_l0``, ``fifo_pointer_upset``
   * - SR-2
     - One upset in the last flop of the single reset synchronizer reset every TMR copy and the
       egress owed-beat count together, and the interconnect hung on a cut burst.
     - high
     - The reset synchronizers and the supervisor filter are held in three copies, and the reset
       is their majority.
     - ``reset_sync_upset``, ``tmr_copy_upset``
   * - SR-3
     - After one long stall the empty slots of every granted cycle kept the channel above S + 3
       for good, and a device AR waiting for its ID's SRAM read started the same backlog.
     - high
     - Only beats are queued. SRAM requests queue after the vote, and same-ID order is kept in
       the response merge, so no internal wait delays a device beat.
     - ``latency_after_stall``, ``egress_latency``, ``deadlock_merge``. An SRAM-bound W beat
       between two device W beats still costs a vote cycle (known issue in the README)
   * - SR-4
     - On a return from DMR to TMR, new device writes overtook committed held writes still
       draining, and a device register kept the older value.
     - high
     - At a checkpoint that returns to TMR the lanes stay halted until every committed held write
       has been sent and its B received.
     - recovery model; not yet covered in RTL (hold buffer not built)
   * - SR-5
     - A partial write re-encoded an uncorrectable codeword with fresh check bits, so corrupt data
       read back with OKAY. Random power-up contents made the first partial writes fail the same
       way.
     - high
     - A partial write onto an uncorrectable codeword keeps its old bits and answers SLVERR. The
       controller fills the SRAM with zero codewords after the power-on reset.
     - SRAM ``partial_on_ue``, ``fill_reset``; ``sram_partial_on_ue``
   * - SR-6
     - A supervisor reset cleared a presented AWVALID before AWREADY.
     - high
     - The egress release and output stages are reset only by ``rst_ni``, and a presented beat
       stays until accepted.
     - ``reset_sup_awstall``
