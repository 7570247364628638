Protocol models
===============

Recovery and the SRAM bank pipeline are model-checked with rumur before
their RTL is written. There are two Murphi models in ``model/``. The first,
``recovery.m``, covers the messages that pass between the lanes, the
sequencer, the watchdog, the voter, the undo log, the DMR hold buffer and one
device. The second, ``bank_pipeline.m``, steps the RMW pipeline of the SRAM
banks one clock at a time. ``make model`` runs ``model/run.sh``, which
checks both models and then checks each planted fault described below. It is
not part of CI.

Recovery model
--------------

Three lanes run a fixed program of eight steps in lockstep. Even steps write
a memory row (two rows) and odd steps write the device. Each lane holds its
program counter, a fault (none, diverged or hung) and its watchdog state
(episode, recovery window, rung). The sequencer talks to each lane over the
state port (HALT, FLUSH, READ, WRITE) and resets a lane through its reset
wire. A response that the current phase does not expect, a second response
for one step and a command sent into a busy port are errors.

The voter compares the active lanes on every step. With one diverged lane in
TMR mode it releases the majority and strikes the odd lane. With no majority,
or any mismatch in DMR mode, it enters HOLD and requests a rollback. Memory
writes are logged in a two-entry undo log, and a checkpoint is requested
once it holds more than one entry. Device writes go straight to the
interconnect in TMR mode and into a two-entry hold buffer in DMR mode. The
interconnect holds two writes and keeps order only among writes of one
egress ID, so a held write and a voted write can pass each other.

The model covers checkpoint and resync, lane reset inside a recovery, retire
and re-enable by software, retire by the ladder, rollback with replay, a
software rollback, a lane that hangs in a rollback's load step and is left
out while the two others run in DMR mode until it rejoins at the next
checkpoint, the rollback window, log overflow, output commit, commit marking
of held writes,
early release from a full hold buffer, the return to TMR mode, the
full-reset request and the supervisor reset. Lane upsets (diverged or hung)
can strike any active lane in any phase, including during the state vote,
the write-back of state and replay. An undo-log entry can take an
uncorrectable error during replay.

The following are checked:

- After replay, memory equals its image at the last commit.
- The device receives writes in program order, with none repeated or
  skipped, and no write from after a supervisor reset ahead of a write owed
  from before it.
- Every released or committed device write is either in the hold buffer or
  in the interconnect until the device takes it.
- At every restart each active lane is halted, has state, holds the
  checkpoint state and has an idle state port, and all lanes start in one
  step.
- Running lanes are in lockstep.
- A new episode opens only after a new upset on that lane, so the ladder
  climbs at most one rung per upset.
- From every reachable state the lanes can run again (rumur liveness), and
  no state is a deadlock.

Bank pipeline model
-------------------

Bank 0 holds rows 0 and 1 and bank 1 holds row 2. Each bank has a request
register in front of arbitration and five stages behind it: bank read issue,
macro data, syndrome, correct and merge, and bank write issue. One rule is
one clock. A row is modelled as the set of lane writes whose bytes it
contains, with flags for a correctable error, an uncorrectable error and
corrupt contents.

The stalls and bypasses are those of the plan and no others.

- A bank write issue takes the macro port, so a read issue in that bank
  stalls for the cycle together with the request register behind it.
- At most one logged RMW issues its read per cycle across both banks.
- The row written by the write stage is forwarded to every younger access
  to that row in the same bank.
- A correction or patrol write-back is dropped if a write to its row lands
  after its read.
- A partial write to an uncorrectable row writes nothing, is not logged and
  answers SLVERR.
- Replay writes pass through the pipeline as whole-row writes.
- A lane write whose data is upset before its write is dropped. It answers
  SLVERR, writes nothing and is not logged. Its row, with the dropped bytes,
  still reaches the younger accesses of the row other than lane reads, as
  the stage-4 forward of the RTL does, and each of them is dropped in turn.

Requests are two lane writes, one lane read and two patrol reads to any row,
with one correctable and one uncorrectable upset anywhere, and one upset of a
lane write's data while the write is in the macro data stage. A patrol read
whose bank is overdue goes ahead of a waiting lane request. After traffic
ends the log is replayed newest first.

The following are checked: a lane write lands only after every older write to
its row and on the current row, no write-back carries a stale row, a lane read
returns exactly the writes that arrived before it, no corrupt row is returned
with OKAY, at most one undo-log hand-off happens per cycle, and after replay
memory equals its image. A state in which the pipeline holds work and stops
moving is reported as a deadlock.

Results
-------

Figures are from one run of ``model/run.sh``, the script behind ``make
model``, on an 8-thread host that other jobs were also using, so run times
vary. The rows below come from a run after the left-out lane and the
software rollback were added to the recovery model, with a load average of
about 45 from other jobs. The whole script took about 33 minutes, and the
bank model, which did not change, took 685 s against 139 s on a quieter
host before. A planted fault stops at
the first error that any thread finds, so its state count and its failing
check can change from run to run. Without forwarding, for example, a run can fail on a
stale row under a lane write or on a read that returned the wrong row.

.. list-table::
   :header-rows: 1

   * - Run
     - Expected
     - Result
     - States
     - Time
   * - recovery
     - no error
     - no error
     - 7,842,566
     - 508 s
   * - bank
     - no error
     - no error
     - 25,628,247
     - 680 s
   * - recovery, no drain before a TMR restart
     - error
     - device write out of order
     - 849
     - under 1 s
   * - recovery, rollback restart skips the drain
     - error
     - new write overtook a write owed from before reset
     - 210,825
     - 6 s
   * - recovery, held write passes voted write
     - error
     - device write out of order
     - 2,544
     - 1 s
   * - recovery, supervisor reset clears held writes
     - error
     - B for a write not held
     - 21,466
     - under 1 s
   * - recovery, a left-out lane kept among the active lanes
     - error
     - deadlock
     - 52,090
     - 1 s
   * - bank, no forwarding
     - error
     - stale row under a lane write
     - 11,990
     - under 1 s
   * - bank, no limit on logged RMW starts
     - error
     - two undo-log hand-offs in one cycle
     - 26,392
     - under 1 s
   * - bank, partial write to an uncorrectable row
     - error
     - corrupt row returned with OKAY
     - 156,993
     - 2 s
   * - bank, a dropped write's row taken without the taint
     - error
     - stale row under a lane write
     - 63,284
     - 1 s

Each planted fault is applied by ``sed`` to a copy in the build folder. The
script fails if the fault changes nothing, if its run finds no error, or if
any run times out after 900 s.

What the models found
---------------------

- **Held writes overtook voted writes after a retire.** In TMR mode a device
  write is released and its B is still owed. Software retires a lane, the
  next device writes are held, the buffer fills and its oldest write is
  released early under the held-write ID. It reaches the device first. Found
  by the recovery model and fixed by the rule that a held write leaves the
  buffer only when no voted device write is waiting for its B.
- **The drain at a return to TMR mode is needed at every TMR restart.**
  The drain rule for a checkpoint that re-enables a lane also has to hold at
  the restart that ends a rollback. In the trace a supervisor reset leaves a
  committed held write in flight, the boot checkpoint's state vote finds two
  diverged lanes and rolls back, and the rollback restarts in TMR mode. Its
  first voted write overtakes the held one. Found by the recovery model.
- **The return from DMR to TMR mode.** Without the drain, a voted write at the
  restart overtakes a committed held write. This was a known case, and the
  model shows it.
- **A supervisor reset lost committed held writes.** The plan resets all
  logic on a supervisor reset. That clears held writes already committed,
  and a B can return for a write that is no longer there. Found while
  writing the model and confirmed by the planted fault.
- **Early release left the new write nowhere.** The plan releases the oldest
  held write when the buffer is full but does not say where the new write
  goes. The first version of the model dropped it. The new write now waits
  for a free slot.
- **The write-back drop rule never acts in this pipeline.** Forwarding from
  the write stage reaches every younger access to the row, patrol reads
  included, and a forwarded row has no error to correct. Any write-back whose
  row was written after its read is therefore cancelled already. Removing the
  drop rule alone changes no state count and is not caught, so it is not kept
  as a planted fault. The rule stays in the plan as a guard.
- **DR-1 and DR-5 reproduce.** Without forwarding, two writes to one row one
  cycle apart lose the first. Without the limit, single-beat writes to two
  banks in one cycle give two hand-offs in one cycle.
- **A partial write to an uncorrectable row** re-encodes corrupt data and a
  later read returns it with OKAY, unless the write is refused.

Rules for the specification
---------------------------

Writing the models required the following decisions. Each is phrased as a
rule for the specification.

- Every restart into TMR mode, whether after a commit, a rollback or the boot
  checkpoint, waits until every committed held write has been sent and its B
  received.
- A held write leaves the hold buffer, at drain or early, only when no voted
  device write is waiting for its B.
- A lane reports halted only after the B of every voted device write it
  issued.
- When the hold buffer is full of uncommitted writes, the oldest is released
  early and the new write waits for its slot. The lanes get the posted OKAY
  only when the write is placed in the buffer.
- A supervisor reset discards uncommitted held writes only. Committed held
  writes and their drain are reset only by ``rst_ni``.
- In DMR mode any strike on a voting lane raises the full-reset request and
  halts the lanes.
- A lane that misses a step of a rollback after its reset is left out, and
  the two others run in DMR mode until it rejoins at the next checkpoint
  through a lane reset. Its strike climbs the ladder as in TMR mode, asks for
  nothing, and at rung 3 retires it.
- A lane reset asked for by the ladder during a recovery is applied at once,
  and the lane is left out of the flush and the state vote. The voted state
  is written into it.
- A state vote with fewer than two voting lanes raises the full-reset
  request.
- A state vote that fails turns the checkpoint into a rollback without a
  second halt, and the rollback checks apply as usual.
- At most one logged RMW per cycle is counted when its bank read issues, not
  at arbitration. The pipeline does not stall after the read issue, so
  hand-offs stay one per cycle.
- A bank write issue has the macro port. A read issue to that bank waits for
  the next cycle.
- A row forwarded from the write stage into the merge stage is used in the
  same cycle, ahead of the merge.
- A forwarded row carries no error and cancels a pending correction
  write-back.
- Replay writes use the pipeline like lane writes but take no forwarded row,
  because they write whole old rows.
- A partial write to an uncorrectable codeword leaves the row unwritten,
  makes no log entry and returns SLVERR.
- A patrol read whose row is overdue goes ahead of a waiting lane request.

What the models leave out
-------------------------

The recovery model was cut down to finish inside five minutes on an idle
host. The script allows 15 minutes a run, because the left-out lane raised
the state count by about half and the host is shared.

- At most two lane upsets happen between supervisor resets. Rung 3 of the
  ladder needs three upsets on one lane, so retirement by the ladder is not
  reached. Retirement by software is.
- A software rollback is taken only before the first lane upset, which keeps
  the state count down and leaves one upset for the lane that hangs in the
  load step and one for the two lanes after it.
- The checkpoint that takes a left-out lane back applies the TMR rules to
  it, where the design keeps the DMR rules until that checkpoint's restart.
  The same holds for a lane re-enabled by software.
- The retry of a checkpoint-slot step and the two-cycle confirmation of HOLD
  are not modelled: the model has no SRAM errors and no cycle timing.
- FLUSH produces no write-back traffic. Log overflow is reached through lane
  writes past the high-water mark instead.
- There is no checkpoint timer. Checkpoints start at the high-water mark and
  on strikes.
- A lane's answer reaches the sequencer in the same step it takes the
  command, and every lane that can answer does so in that step.
- The supervisor reset is applied only when requested. A second one before
  the writes owed from the first have drained is not modelled.
- Interrupts, the egress drain timeout, heartbeat compare apart from the
  vote, TMR register upsets, SRAM errors, correctable log errors and DMR
  device reads are not modelled.

The bank model has one codeword per row, two banks with their own stages
(the codecs are not shared), and no beat merging, event records or checkpoint
slot writes. Its clock shifts the stages in ascending order, so an entry goes
from the macro data stage to the write stage in one clock and the two decode
stages hold only copies that are overwritten unused. A shift in the right
order was tried once and had not finished after 47 million states and 216 s,
so the model is left as it is. The word-write chain of the RTL is not modelled
on its own, because the model forwards the written row to every younger
access of the row. Replay starts only after lane traffic ends. Each lane write sets
its own bytes, so the model checks order through the arrival record rather
than through overwritten data.

Escalation ladder in the reference model
----------------------------------------

The C reference model (``dv/model/cv_ref.c``) carries its own model of the
escalation ladder, written from the SEFI watchdog rules of the interface
specification and not from the RTL. It is a small state machine that the
top-level ladder tests drive over DPI. A test tells it of every strike and
fault that the test provokes and of every restart it sees at the lane ports,
and it answers with the outcome, the rung and the action. The test then
checks that action at the ports and in the registers.

The model keeps, for each lane, whether an episode is open, the rung of the
last episode, the cycle of the strike that opened it and the recovery window
that the next restart starts. It also keeps the vote mask, the rollback
window, whether a sequence is under way and whether it is a rollback, and
the full-reset request.

.. list-table::
   :header-rows: 1

   * - event
     - model outcome and action
   * - strike on a lane with no open episode
     - opens an episode at one rung above the last when the strike falls in
       the lane's window, otherwise at rung 1. Rung 1 asks for a resync and
       rung 2 for a lane reset and resync, unless a sequence is under way.
       Rung 3 retires the lane and raises the full-reset request at once
   * - strike on a lane with an open episode
     - logged only, with the rung of the open episode
   * - missed step during a checkpoint
     - lane reset within the same sequence, and a rollback for a second
       missed step of that lane
   * - strike while a sequence is under way
     - no resync of its own. A rung-2 lane reset joins a checkpoint and is
       dropped during a rollback
   * - any strike with two lanes in the vote mask
     - full-reset request with the lanes halted
   * - fault that names no lane
     - rollback. A full-reset request with the lanes halted when the
       rollback is not allowed, when it falls in the rollback window, or
       when a lane has already been retired by the ladder
   * - restart
     - closes every open episode and starts each such lane's window of
       ``RECOVERY_WINDOW`` cycles from the next cycle, and the rollback
       window after a rollback
   * - either reset
     - clears every episode, rung and window

``WDT_STATUS`` is predicted from the same state. A lane's rung reads from the
strike that opened its episode to the last cycle of the window that follows
it, and 0 after.

The model self-test ``cv_ref_selftest``, run by ``make test``, takes the ladder
through the cases of the top-level tests: a climb to retirement with a
strike in DMR after it, the window boundary in its last cycle and one cycle
later, a strike in every cycle of one episode, a missed step of a lane's own
resync, faults that name no lane inside and outside the rollback window, a
refused rollback, a DMR mismatch after a retirement, and a reset in
mid-escalation.

Three rules are the model's reading where the specification leaves a choice.

- A DMR mismatch after a retirement by the ladder raises the full-reset
  request and leaves the lanes halted, because the request is already
  raised. The specification names HOLD among the faults that roll back and
  states no exception for this case.
- In DMR mode a strike still opens an episode and reports the rung it would
  have, although the lanes stop whatever the rung.
- ``CNT_STRIKE_LANE0..2`` count every ``STRIKE`` event, the logged strikes
  of an open episode included.

Test cases
----------

Each counterexample is a test case. The models were not compared with any
RTL. The four recovery cases run as top-level tests of the same name, and
the four bank cases run in the SRAM unit testbench under the names given
below. A case whose test fails stands in the known-issues list with its
reason. The status is that of the latest full run of its suite.

.. list-table::
   :header-rows: 1

   * - Name
     - Sequence
     - Test
     - Status
   * - ``held_write_after_retire``
     - TMR mode. One device write is released and its B is held off. Software
       retires lane 0. The lanes issue device writes until the hold buffer
       is full, then one more. The early release must wait for the first B,
       and the device must see the writes in program order.
     - ``held_write_after_retire`` 261
     - passes
   * - ``dmr_to_tmr_drain``
     - Software retires lane 0 and the lanes write the device in DMR mode.
       Software re-enables lane 0, a checkpoint commits the held writes, and
       the device stalls the B responses. The lanes must stay halted until
       the last B, and the first voted write must reach the device after
       the held writes.
     - ``dmr_to_tmr_drain`` 262
     - passes
   * - ``rollback_restart_drain``
     - DMR mode with a committed held write whose B is held off. A hung lane
       raises the full-reset request and the supervisor resets. During the
       boot checkpoint two lanes diverge, so the state vote fails and a
       rollback follows. The restart must wait for the B, and the next
       voted write must follow the held write.
     - ``rollback_restart_drain`` 263. The test reaches the supervisor reset
       by request instead of through a hung lane. No checkpoint is committed
       before the boot checkpoint, so the failed vote raises the full-reset
       request instead of a rollback. The test checks that the committed
       held write still drains and is answered, and that no voted write
       reaches the device after the supervisor reset.
     - passes
   * - ``supervisor_reset_keeps_held``
     - DMR mode. A held write is released early and a second is committed,
       both with B held off. A supervisor reset follows. Both writes must
       reach the device once, and their B responses must be taken without a
       stray-response event.
     - ``supervisor_reset_keeps_held`` 264. The test holds B off only from
       the checkpoint's state step. With B held from the start, the
       early-released write keeps its slot until its B, the next write is
       never placed and the lanes cannot halt.
     - passes
   * - ``same_row_back_to_back``
     - Two single-beat lane writes to one row on consecutive cycles. The
       row must contain both writes, and the log must hold both old rows.
     - SRAM ``scrub_race`` (single-beat writes to one row 0 to 4 cycles
       apart, every hand-off checked) and ``random_traffic`` (hot rows), and
       ``sram_same_row_pair`` 108 at the top level (two lane writes to one
       row handed over on consecutive cycles)
     - passes. The top-level pair is handed over on consecutive cycles and
       enters the row pipeline 3 cycles apart, the second before the first
       has written its row, so the second takes the forwarded row
   * - ``two_bank_log_start``
     - Single-beat lane writes to bank 0 and bank 1 arrive in the same
       cycle. The log must receive one row per cycle and two entries.
     - SRAM ``handoff_pair`` (writes to two banks made ready together while
       the hand-off is held, two hand-offs expected)
     - passes
   * - ``dropped_row_untainted``
     - A lane write to row 0 is dropped for upset data while a second lane
       write to row 0 follows it through the pipeline. The second must not
       write the first one's bytes.
     - SRAM ``data_upsets`` (the second write forwarded from the dropped
       first in stage 4) and ``sram_row_upset_lane`` 108 (one write, then a
       rollback to the committed image)
     - passes
   * - ``partial_write_uncorrectable``
     - A lane write to row 0 is queued, a two-bit upset hits row 0 before the
       write's bank read, and a lane read of row 0 follows. The write and
       the read must both return SLVERR, and the row must keep its raw bits.
     - SRAM ``partial_on_ue``, and ``sram_partial_on_ue`` 103 at the top
       level. Both plant the upset before the write is issued, not while it
       is queued.
     - passes
