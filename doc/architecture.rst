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

The router decodes the destination from each copy and votes the three decisions. Outside HOLD
a voted beat never waits for its destination. A device beat passes to the egress release stage
in its vote cycle when its channel's device queue is empty and the egress takes it, and waits in
the device queue otherwise. SRAM AW and W beats go into the SRAM controller's input queues, and
SRAM ARs are parked in a table indexed by their read order-table entry, kept with SECDED check
bits, until the response merge lets them start.

.. list-table::
   :header-rows: 1

   * - structure
     - unit
     - depth
     - protection
   * - device AR, AW and W queues
     - ``cv_router_queue``
     - 8 per channel
     - three plain copies per entry, with pointers, count and empty flag in ``cv_tmr_reg``
   * - open bursts with destination, add pointer and passed-on count
     - ``cv_voter_burst``
     - 16
     - ``cv_tmr_reg``
   * - lane AR, AW and W FIFOs
     - ``cv_lane_ingress``
     - 8 per channel
     - per lane
   * - voter token queues
     - ``cv_voter_queue``
     - 8 per channel
     - ``cv_tmr_reg``

Copy k of a device queue entry is written from voter copy k, and the egress release stage loads
copy k from queue copy k, so the release stage's voters mask a bad copy. The slot at the write
pointer is written on every vote of a device beat the queue can take, and only the pointers depend
on whether the beat passed straight through, which keeps the egress READY off the slot enables.
The head select uses the empty flag, which sits in ``cv_tmr_reg`` because a single flop there
would switch all three copies at once.

The grant takes the registered counts. Let N be the slots granted and not yet arrived, a the slot
arriving this cycle, U the tokens waiting in the voter, Q_D the device queue count and Q_S the
SRAM W queue count, which the SRAM controller brings out on ``cv_sram_if``. AR and AW grant while
Q_D + U + a + N < 8. W grants while Q_D + U + a + N < 8 and Q_S + U + a + N < 16, because a slot's
destination is known only at its vote. With S = 3 the open slots take at most 5 credits, so an
idle channel still grants in every cycle. The lane FIFOs keep their own credit check against 8
entries, which the device queue check already implies.

The voter keeps the open bursts in AW order with their destinations, which the router's W
steering reads, and adds a burst to the owed W beats at most once per cycle, in AW order. An SRAM
burst is added at once, and a device burst once its AW has left the router (taken by the hold
buffer in DMR mode), so no device W beat reaches the egress before its AW. On an idle AW channel
both happen in the vote cycle, and W grants start at t + S + 2. The add is registered before the
owed count, but the W allow of that cycle takes it directly, so ``m_awready_i`` reaches the W
grant register through the egress and hold-buffer READY.

The router accepts a voted beat on registered state only: a free order entry (an OR of the valid
bits), room in the SRAM AW queue or the device queue, and, in the voter, room in the burst queue.
The 16-outstanding rule keeps the order tables and the SRAM queues from filling, and the grant rule
does the same for the device queues and the SRAM W queue, so these gates never bind for lanes that
keep the rules. They stay so that a majority of lanes breaking the rule only makes a voted beat
wait, instead of losing an AW or writing SRAM under the wrong burst. In HOLD the voter finishes
every added burst with null beats, and the router takes each only when its destination queue has
room.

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

The macro output is undefined after a cycle without an access, so a row read in stage 1 is
copied into a register in the first cycle of a stall. The address, strobe, ID and control fields
of the SRAM request and response queues carry check bits of their own, encoded on push and
corrected at the head. A replay row is taken only while the write merge is empty, so it can never
pass a lane write that is still being merged.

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

Recovery sequencer
------------------

``cv_sequencer`` runs one state machine for boot, checkpoint, resync and rollback, with every
field in ``cv_tmr_reg``. A request register (``cv_seq_requests``) holds the triggers that arrive
while a sequence runs, the checkpoint timer and the recovery cycle count, so nothing is lost
between the trigger and the next restart. The machine keeps three lane sets through a sequence:
the members of the vote after the restart, the members excluded until the restart (a lane reset
inside the sequence), and the lanes still due a reset.

The state port is driven by ``cv_seq_state_engine``, which serves the flush, the state capture
and the load of the committed slot. It issues one request per cycle from a registered output,
keeps up to 8 requests in flight per lane, and queues each lane's answers in its own 8-entry
queue. A word is voted once every voting lane has answered it. The voted word goes to a WRITE for
every member and to the slot port, and each READ retires only when both have room, so a slow slot
port throttles the reads rather than dropping a word. A lane that does not answer within 256
cycles is reported as having missed the step and the engine stops waiting for it. Lane answers
are not triplicated, because a corrupt answer from one lane is outvoted.

The sequencer ends every sequence through one restart state. It loads offsets, skew and the vote
mask from the members, waits for ``drained`` from the hold buffer when the new mask has three
lanes, and for an idle SRAM after a rollback, then drops halt. The full-reset request is a pair
of separately triplicated rails, so one upset cannot turn 01 into 10.

DMR hold buffer
---------------

``cv_hold_buffer`` sits between the router's device side and the egress port. In TMR mode every
beat passes through with no register, so the egress latency does not change. In DMR mode a device
write is taken into a ring of 16 write slots (address, length, ID and marks in ``cv_tmr_reg``)
and its beats into ``cv_hold_beats``, a 64-entry RAM behind one wrapper. Each beat keeps the
lanes' W check bits and gains check bits over its strobes, and is corrected on the way out. The
ring is ordered by four pointers (head, next AW to send, commit and tail), each with a wrap bit.

Commit moves the commit pointer to the tail. Committed writes drain in order, AW first and then
its beats, in cycles the egress leaves free. A held write leaves only when no direct write waits
for its B, and a direct write in TMR mode leaves only when no held write waits to be sent or for
its B, so held and direct writes never pass each other at the device. B responses with egress ID
bit 4 return to the buffer, and each frees the oldest sent slot of its ID. Posted OKAY responses
go to the response merge once the last beat is placed, behind any older direct write of the same
ID, because the merge pairs B responses with writes in order per ID.

A supervisor reset keeps committed writes that are wholly placed, because the interconnect is not
reset with it. Their slots and the drain state are reset only by the power-on reset.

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
