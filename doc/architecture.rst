Covellite-TMR microarchitecture
===============================

This note describes the block as built. The ports, timing rules and registers it must meet are
in the interface specification. Module names carry the prefix ``cv_``, units talk through
SystemVerilog interfaces with modports, and ``cv_top`` has flat ports.

.. code-block:: text

      lane 0 ──► cv_lane_ingress ─┐                         ┌──► cv_egress ───► voted AXI4 port
      lane 1 ──► cv_lane_ingress ─┼─► cv_voter ─► cv_router ┤         │
      lane 2 ──► cv_lane_ingress ─┘      ▲             │    └──► cv_sram_ctrl (8 banks, scrubber)
                                         │        cv_order_if        │
      lanes ◄── cv_replicator ◄── cv_resp_merge ◄─────────┴──────────┘
                  ▲     ▲
          cv_sequencer  interrupts            cv_regfile (APB4)     cv_reset_ctrl

Request path
------------

Each lane has its own ingress. The lane's READY is the common grant passed through the lane's
outbound delay (``cv_lane_delay``), so every lane sees the same READY at the same lane-relative
cycle. A handshake pushes the beat into the lane's channel FIFO, W data together with check bits
computed in the lane. Only beats are queued, never empty slots, so a stall leaves no backlog once
the lanes go quiet. The handshake bit itself is registered and delayed by S - O_i, so the voter
learns at common cycle t + S + 1 which lanes handed over a beat at lane-relative t.

The voter turns those three bits into a token: the majority says whether a beat is expected, and
the present mask says which FIFOs hold a copy. Tokens wait in a triplicated queue only while the
channel's head is blocked. Otherwise the arriving token is voted in the same cycle. A lane that is
missing a beat, or holds one the others lack, simply loses the vote, so one upset in one lane's
grant delay or FIFO pointer never stalls the other two. Three majority voters drive three copies
of the voted payload.

The router decodes the destination from each copy and votes the three decisions. Device beats
pass to the egress release stage in the same cycle. SRAM AW and W beats go into the SRAM
controller's input queues, and SRAM ARs are parked in a table indexed by their read order-table
entry, kept with SECDED check bits, until the response merge lets them start. A W beat follows the
destination of its voted AW, recorded in a triplicated queue.

The egress port has a release stage and an output stage per channel. Each stage holds three
payload copies, copy k loaded by its own majority voter, and a triplicated valid bit. The port is
driven by the majority of the output copies, so no decode sits on the egress path and an upset in
one copy or voter never reaches the port. Together with the FIFO write these stages give the
fixed latency of S + 3 cycles. The output stage and the counts of owed W beats and open
transactions are reset only by the power-on reset.

Response path
-------------

Egress R data is encoded on entry. The response merge keeps a read and a write order table of 16
entries each, with an age matrix. A device R beat leaves only when the oldest open read of its ID
is a device read, and an SRAM read starts only when no older device read of its ID is open. B
responses from both sources are always accepted and marked done, and a done write is answered
once no older write of its ID is open. Device traffic therefore never waits at the request FIFOs
for per-ID order. The merge sees both entries of the two-beat egress R buffer, so a beat of
another ID can pass a head beat that waits for its ID. The merge output register is the common issue point of
one R beat and one B per cycle.

The replicator passes every response, interrupt pulse, halt, lane reset and state-port request
through each lane's outbound delay in its own per-lane instance, and decodes R data in each lane's
output stage. Interrupt edges are captured into a triplicated pending set and delivered as
one-cycle pulses on one common cycle.

Protected memory
----------------

The shared SRAM has 8 banks behind one-port RAM wrappers. A row holds four SECDED(137,128)
codewords bit-interleaved. The banks share one read pipeline that decodes one codeword per cycle
and one write pipeline that decodes, merges and re-encodes one partly written codeword per cycle.
Fully written codewords keep the check bits computed in the lanes. Requests to one row take effect
in arrival order with the row forwarded from the write stage, and a correction or scrub write-back
is dropped when a write to its row lies between its read and its write. At most one logged
read-modify-write starts per cycle, and its corrected old row leaves on the undo-log hand-off. The
patrol scrubber reads one row per bank every ``SCRUB_INTERVAL`` cycles on due times fixed to the
interval. After the power-on reset the controller fills every row with zero codewords.

The bank pipeline was model-checked before its RTL, and these rules were fixed then:

- The one logged RMW per cycle is counted at bank read issue.
- A row forwarded from the write stage into the merge stage is used in the same cycle. It carries
  no error, so it cancels a pending correction write-back of that row.
- Replay writes pass through the pipeline but take no forwarded row.
- A partial write onto an uncorrectable codeword writes nothing, makes no log entry and answers
  SLVERR.
- An overdue patrol read goes ahead of a waiting lane request.

The RTL adds two choices of its own. Patrol reads use the row pipeline, so they see the same
forwarding as writes. A correction write-back re-reads its row in order with the writes and
repairs only the codeword that was reported, so it can never land over newer data. A logged row
write waits in the last stage until the undo-log hand-off is taken.

Undo log
--------

The log RAM has 256 entries of 568 bits behind two RAM wrappers. Bits 511:0 sit in two 256x256
macros and bits 567:512 in one 256x64 macro, whose top 8 bits are unused.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 547:0
     - old row, four interleaved codewords with single-bit errors corrected
   * - 561:548
     - row address
   * - 567:562
     - check bits of the row address

A hand-off is written at the entry count and the count goes up by one. The hand-off is always
taken, because a low ready would stall the bank pipeline. The replay reads from the newest entry
down. Each read passes a register after the macro, a syndrome stage (four SECDED(137,128)
syndromes and the address syndrome) and a correction stage that drives the replay port. A busy
replay port holds every stage. The macro output is not kept while the macro is idle, so the entry
on it is read again in every stalled cycle. The stage that finds an uncorrectable entry clears
the stages behind it, which hold older entries.

The sequencer sees the replay as follows. ``replay_busy`` is high from the cycle after
``replay_start`` until ``replay_done`` or ``replay_error`` pulses, and it is low in that cycle.
``replay_done`` pulses the cycle after the last row is taken, or the cycle after the start when
the log is empty. A replay start or a commit while the replay is busy is not allowed, and the
checker asserts it. The epoch flags are cleared only by ``commit``, so the discard step of a
rollback pulses it.

The count, the epoch flags, the pending events, the replay pointer, the stage valid bits and the
row address on the replay port sit in ``cv_tmr_reg``. Row data sits in plain flops, because its
check bits travel with it into the SRAM. The single event slot is fed from pending bits.

Self-protection
---------------

Control state of the shared units sits in ``cv_tmr_reg``: three copies in kept hierarchy, each
reloaded every cycle from its own majority voter. Per-lane logic is not protected, because an
upset there corrupts one lane's copy and the vote masks it. The reset synchronizers and the
supervisor filter are triplicated, and the reset is their majority.

Known limits
------------

- Checkpoint, resync, rollback, the DMR hold buffer, the watchdog, the event log and error
  injection are not built yet. HOLD lasts until a reset. Nothing commits or replays the undo log
  yet, so it fills after 256 logged writes and the epoch stays unrecoverable.
- A device beat can wait behind an SRAM beat of the same channel when that beat's SRAM queue is
  full.
- The voter votes one beat per channel and cycle. With a backlog on W, an SRAM-bound beat between
  two device beats takes one vote cycle, and the second device beat is presented one cycle late.
  A second vote per cycle, or a device queue as deep as the lane W FIFO, would remove this.
