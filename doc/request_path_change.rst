Request path change: voting ahead of the egress port
====================================================

This note proposes a change to the voter and the router so that every device-bound beat meets the
egress timing rule under any mix of SRAM and device traffic, and so that the SRAM-queue-full
exception can be deleted from the interface specification. It is a proposal for design review.
No RTL has been written for it, and the timing and flop figures below are estimates.

Present mechanism
-----------------

Each lane pushes only the beats it hands over into its own channel FIFO (16 entries per channel).
The voter learns from the re-aligned handshakes at common cycle t + S + 1 which lanes handed over
a beat at lane-relative t, and votes the three FIFO heads in that cycle. A token waits in the
voter's triplicated token queue only while the channel head cannot leave. The router decodes the
destination, and a voted beat leaves in its vote cycle only if its destination takes it. A device
beat goes straight into the egress release stage, which is loaded only when the release stage can
take it. SRAM ARs are parked in the router's AR table (one slot per read order entry), SRAM AWs and
W beats go into the SRAM controller's input queues (16 AWs, 16 W beats). The grant of a channel
is made only while the lane FIFOs can take every granted slot, so the backlog of a stalled channel
waits before the vote, and the voter votes at most one beat per channel and cycle.

Faults
------

Both faults are cases in which a device-bound beat, already handed over by the lanes, waits
inside the subsystem for something other than the previous device beat of its channel.

SRAM beat between two device beats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With S = 2 the lanes hand over five W beats at lane-relative 0 to 4. D0, D1 and D2 are device
beats, S3 is a one-beat SRAM burst and D4 is the first beat of the next device burst. The egress W
channel is stalled until cycle 20.

.. list-table::
   :header-rows: 1

   * - cycle
     - egress output stage
     - egress release stage
     - voter
   * - 3
     -
     -
     - D0 voted
   * - 4
     -
     - D0
     - D1 voted
   * - 5
     - D0 presented (t + S + 3)
     - D1
     - D2 arrives and waits, both stages are full
   * - 6, 7
     - D0
     - D1
     - S3 and D4 arrive and queue behind D2
   * - 20
     - D0 accepted
     - D1 moves on
     - D2 voted
   * - 21
     - D1 accepted
     - D2 moves on
     - S3 voted into the SRAM W queue
   * - 22
     - D2 accepted
     -
     - D4 voted
   * - 24
     - D4 presented
     -
     -

The rule asks for D4 at max(4 + 5, 22 + 1) = 23. S3 took the only vote of cycle 21, so D4 is one
cycle late. This is the known issue of ``reset_sup_read`` and ``retire_lane``. We found by
reasoning that AR and AW have the same fault, because an SRAM AR or AW also takes a vote cycle
between two device beats of a stalled channel. No test shows it on those channels yet. Runs of
SRAM beats add one cycle each.

SRAM W queue full
~~~~~~~~~~~~~~~~~

With S = 2 the lanes hand over a 20-beat SRAM burst at lane-relative 0 to 19 and a one-beat
device burst D at 20. The SRAM write merge takes no W beat before cycle 30 and one beat per cycle
from then on. Beats 0 to 15 are voted in cycles 3 to 18 and fill the SRAM W queue. Beat 16 arrives
in cycle 19 and waits, and beats 17 to 19 and D queue behind it. The queue has room again in
cycle 31, beats 16 to 19 are voted in cycles 31 to 34, D is voted in cycle 35 and presented in
cycle 37, twelve cycles after t + S + 3 = 25. The specification allows this today as an exception.

Proposed change
---------------

We let the voter run ahead of the egress port and of the SRAM, so that outside HOLD a voted beat
never waits for its destination. Three changes do it.

- A device queue per channel in the router, between the vote and the device interface. A voted
  device beat passes straight to the egress when the queue is empty and the egress takes it, and
  waits in the queue otherwise.
- A grant rule that counts the device queue and, for W, the SRAM W queue, so that every granted
  beat finds room at whichever destination it turns out to have.
- The non-overflow of every other queue behind the vote is derived from the 16-outstanding rule
  and asserted, instead of being handled by backpressure.

The backlog of a stalled channel then sits behind the vote, so the lane FIFOs only need to cover
the grant round trip. We halve them, which pays for the device queues.

Structures
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - structure
     - unit
     - depth
     - entry width
     - protection
   * - device AR queue
     - ``cv_router``
     - 8
     - 77 bits (``axi_ax_t``)
     - three plain copies, pointers and count in ``cv_tmr_reg``
   * - device AW queue
     - ``cv_router``
     - 8
     - 77 bits
     - as above
   * - device W queue
     - ``cv_router``
     - 8
     - 154 bits (``axi_w_t``)
     - as above
   * - burst queue, destination bit and add pointer
     - ``cv_voter``
     - 16
     - 9 bits (length, destination)
     - ``cv_tmr_reg`` entries, pointer and count
   * - device AWs passed on and not yet added
     - ``cv_voter``
     - counter up to 16
     - 5 bits
     - ``cv_tmr_reg``
   * - lane AR, AW and W FIFOs
     - ``cv_lane_ingress``
     - 16 to 8
     - unchanged
     - unchanged, per lane
   * - voter token queues
     - ``cv_voter``
     - 16 to 8
     - 3 bits
     - unchanged

Copy k of a device queue entry is written from voter copy k, and the egress release stage loads
copy k from queue copy k, so the release stage's voters mask a bad copy as they do today. The
entries have no feedback voters. A wrong beat needs two upsets in one bit of two copies of one
entry while the beat waits, which is the exposure the lane FIFOs had when the backlog waited there.
The W queue keeps the lanes' check bits, because ``cv_req_if`` carries them to the hold buffer.

The voted beat is written into the slot at the write pointer in every cycle in which a device beat
is voted, and only the pointers depend on whether the beat passed straight to the egress. This
keeps the egress READY off the enables of the 3,696 entry flops. The queue head selects between
the queue and the voted copies on the registered empty flag.

The router's steer queue holds the same destinations in the same order as the voter's burst queue,
so the destination bit moves into the burst queue and the steer queue is removed.

Decisions and their cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~

For a beat handed over at lane-relative t:

.. list-table::
   :header-rows: 1

   * - common cycle
     - decision
     - unit
   * - t - 1
     - grant G(t) from the registered counts below
     - ``cv_voter_channel``
   * - t + S + 1
     - vote, destination decode and vote, order entry, and push into the SRAM queue or AR table,
       the device queue, or straight into the egress release stage
     - ``cv_voter``, ``cv_router``
   * - t + S + 1 (idle AW channel) or later
     - a device AW is passed to the egress, and its burst may be added to the owed W beats
     - ``cv_router``, ``cv_voter``
   * - cycle of the add
     - owed W beats grow by the burst length, W grants for it start in the next cycle
     - ``cv_voter``
   * - any cycle in which the egress takes a beat
     - the device queue head moves into the egress release stage
     - ``cv_router``
   * - t + S + 2, t + S + 3
     - release stage, presentation on an idle channel
     - ``cv_egress`` (unchanged)

A burst is added to the owed W beats in AW order, at most one burst per cycle. The oldest burst not
yet added is added when it is an SRAM burst, or when it is a device burst whose AW has been passed
to the egress. On an idle AW channel this happens in the AW's vote cycle, so W grants start at
t + S + 2 as today. A W beat of a device burst is therefore never offered to the egress before
its AW, which the egress burst record and the supervisor-reset drain rely on.

Grant rule
~~~~~~~~~~

Let N be the granted slots of the channel that have not arrived yet (this cycle's grant and the
previous S grants), a the slot arriving this cycle, U the tokens waiting in the voter, Q_D the
device queue count and Q_S the SRAM W queue count. The counts are register outputs, so a pop of
this cycle returns its credit one cycle later. The grant for the next cycle is

- AR and AW: G = running and not HOLD and Q_D + U + a + N < 8
- W: G = running and not HOLD and owed W beats and Q_D + U + a + N < 8 and Q_S + U + a + N < 16

A slot's destination is known only when its beat is voted, because a granted cycle in which the
lanes present no beat shifts every later beat by one slot. Each open slot is therefore counted
against both W queues. With S = 3 the open slots take at most N + a = 5 credits, so an idle
channel still grants in every cycle. Because every granted beat is covered, a voted beat always
finds room, U stays zero outside HOLD, and the lane FIFOs hold at most 8 slots. In the SRAM queue
case above the W grant falls in cycle 16 and rises again in cycle 32. Beats 16 to 19 are handed
over in cycles 32 to 35, and D is handed over in cycle 36 and presented in cycle 41 = t + S + 3.

The SRAM W queue count already sits in ``cv_tmr_reg`` inside the write merge. It is brought out on
``cv_sram_if`` as the only change to the SRAM controller.

AR and AW never overflow
~~~~~~~~~~~~~~~~~~~~~~~~

Every voted AR or AW takes one of the 16 entries of its order table in its vote cycle and keeps it
until its last R beat or its B is picked for issue to the lanes. The lanes see that response at
least one cycle later and only then count the transaction as finished, while they count it as
outstanding from their handshake, S + 1 cycles before the vote. So at any cycle the open entries
are a subset of the transactions the voting lanes hold outstanding, at most 16 reads and 16
writes, and allocation never fails. A lane that breaks the rule alone loses the vote and allocates
nothing. Every other structure behind the vote holds only open transactions:

.. list-table::
   :header-rows: 1

   * - structure
     - depth
     - entry held from and to
   * - read and write order tables
     - 16 each
     - vote to response issue
   * - SRAM AR table
     - 16
     - one slot per read order entry
   * - SRAM AW queue
     - 16
     - vote to the first W beat taken by the write merge
   * - voter burst queue
     - 16
     - vote to the last W beat passed on
   * - egress burst record
     - 16
     - AW passed to the egress to its last W beat passed to the egress
   * - device AR and AW queues
     - 8
     - grant rule, and 16 by the order entries they hold

None of them can be full when a voted beat needs it, so the router no longer gates the vote on
their ready signals. In DMR mode the hold buffer stands between the router and the egress, takes
device writes at the router's device interface and keeps its own bounds, which this change does
not touch. The checker modules assert it, bound to ``cv_router`` and ``cv_voter``:

- an order-table allocation, an SRAM AW push and a burst-queue push are never refused;
- outside HOLD, every voted AR, AW and W beat is taken in its vote cycle;
- the device queue and the SRAM W queue are never pushed while full;
- no device W beat is offered on the router's device interface before its AW was taken there.

If a majority of lanes breaks the 16-outstanding rule, these assertions fire in simulation, and in
silicon the voted beat waits for room, which is a lane fault outside the latency rule.

Timing and area
~~~~~~~~~~~~~~~

At the slow corner the cycle is 2.22 ns and a 32-bit add takes about 1.1 ns. Our estimates, by
logic depth and not synthesized:

.. list-table::
   :header-rows: 1

   * - path
     - content
     - estimate
   * - vote to device queue
     - FIFO head 8:1 read, 154-bit pairwise compare, majority, destination, enable buffering to
       about 460 loads per entry
     - 1.3 ns
   * - grant credit
     - Q_S from the SRAM controller, three-operand 5-bit sum, two compares, grant register
     - 1.0 ns
   * - AW add
     - m_awready_i through the egress ready and the hold buffer to the router, this cycle's add,
       W allow, grant register
     - 0.6 ns plus the port input delay
   * - egress READY to queue
     - m_wready_i through the release stage ready to the queue pointers and head select
     - 0.4 ns

The vote path loses its present tail, because the voter no longer waits for the egress READY
outside HOLD. The egress READY now ends at the queue pointers and the release stage, both already
on that path today. The first row is the longest, and make synth must confirm all four.

.. list-table::
   :header-rows: 1

   * - flops
     - count
   * - device AR, AW and W queues (8 × (77 + 77 + 154) × 3)
     - +7,392
   * - their pointers and counts
     - +90
   * - burst destination bits, add pointer, passed-on counter
     - +75
   * - lane FIFOs from 16 to 8 (3 × 8 × (77 + 154 + 77))
     - −7,392
   * - voter token queues from 16 to 8
     - −216
   * - router steer queue
     - −87
   * - net
     - about −140

In cells the change is smaller still, because a lane FIFO bit costs more than a queue bit (the
lane FIFOs are about 78,000 cells at 16 entries). The lane ingress RTL does not change, only the
two depth constants of the package.

What stays unchanged
~~~~~~~~~~~~~~~~~~~~

- Idle-channel latency S + 3. A beat voted at t + S + 1 still enters the release stage at the end
  of that cycle when the device queue is empty.
- Per-ID order. Order entries are still allocated in vote order, and each device queue is a FIFO
  of its channel.
- HOLD. Nothing new is voted, the device queues drain into the egress, and the voter completes
  every added burst with null-strobe beats. Device AWs still queued are added when they reach the
  egress, so their bursts are completed too.
- Supervisor-reset drain. The router queues are reset with the rest of the request path, like the
  lane FIFOs. A dropped device AW was never added, so none of its W beats were granted. A dropped
  device W beat belongs to a burst whose AW is in the egress, and the egress finishes that burst
  with null strobes as it does today. The egress logic and its reset do not change.
- The rollback drain. A queued AR or AW keeps its order entry, so the response-idle flag already
  waits for the device queues.
- The device interface between the router and the hold buffer keeps its handshake.

Alternatives
~~~~~~~~~~~~

A second vote per cycle does not meet the rule. With the egress stalled and the backlog D2, S, S,
S, D3, two votes per cycle still reach D3 two cycles after D2 leaves the voter, one cycle late. It
also needs a second read port on every lane FIFO and a second set of 154-bit comparators. A device
queue with one copy and check bits would need a SECDED decode between the queue and the release
stage, the 2.2 ns path the egress was designed to avoid.

Specification text
------------------

In "Request path", "Grants and READY", the sentence "A grant is made only while the lanes are
running, the voter is not in HOLD, and the channel's queues can take every beat already granted."
becomes::

  A grant is made only while the lanes are running and the voter is not in HOLD, and only when
  every beat already granted on the channel can be passed on in its vote cycle. A channel grants
  at most 8 beats ahead of the egress port, and W at most 16 beats ahead of the SRAM, where a
  granted beat not yet voted counts toward both.

In the same section, "The AW taken at lane-relative t allows W grants from common cycle t + S + 2
on." becomes::

  The AW taken at lane-relative t allows W grants from common cycle t + S + 2 on. While the
  egress AW channel stalls, a device AW allows them only from the cycle after it is passed to the
  egress port, and no burst's W grants start before those of every older burst.

In "Egress timing", the paragraph from "The rule holds while none of the following applies" to the
end of the list becomes::

  The rule holds except in HOLD and in the drain that follows a supervisor reset, and a
  device-bound beat waits for nothing else. SRAM-bound beats, the SRAM queues and per-ID ordering
  never delay a device-bound beat.

A new subsection follows "Egress timing"::

  Queue bounds
  ~~~~~~~~~~~~

  A voted beat never waits for room behind the vote. Every voted AR and AW holds one of 16 order
  entries of its channel from its vote until its last response is issued to the lanes, which is
  inside the time the lanes count it as outstanding. With at most 16 reads and 16 writes
  outstanding, the order tables, the SRAM read table, the SRAM AW queue (16) and the records of
  open bursts (16) therefore never fill. The device queues (8 beats per channel) and the SRAM W
  queue (16 beats) are covered by the grant rule above. If a majority of lanes keeps more than 16
  transactions outstanding, a voted beat may wait and the egress timing rule does not hold.

In "Resets", after "Both count as owed.", add::

  Voted beats still waiting in the device queues behind the vote are dropped, like the beats in
  the lane FIFOs. No W beat of a device burst is passed toward the port before its AW, so a
  dropped AW never leaves data without an address, and a burst cut by a dropped W beat is
  finished with null strobes.

When the RTL lands, the two request-path items of the known limits in the microarchitecture note
and the matching README line are removed, and the request-path section of that note describes the
device queues.
