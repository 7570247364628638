Test plan
=========

We verify Covellite-TMR at the top level and in unit testbenches for the hardest units. The
top-level testbench runs three behavioral lane cores on one seeded program, an interconnect model
behind the voted port and an APB master. A scoreboard drives the C reference model over DPI with
every port of ``cv_top`` and compares what the block does with what the model expects. The
checkers in ``dv/checkers/`` are bound into the design in every run. Expected values come from the
model, from the testbench's own memory images or from the test, never from the design.

Every top-level run also checks the following, whatever the test:

- the lane-relative alignment of READY, R, B, interrupts, halt and reset in every lane;
- the restart at one lane-relative cycle R in every lane, with the offsets loaded there;
- the egress latency of every device beat against P, printed as ``EGRESS-LATENCY``;
- the order of device writes by their program serials;
- the order of lane reset and flush in every checkpoint and resync, where a lane reset (a
  rejoining lane's included) ends before the first FLUSH unless the lane missed the flush or state
  step, a lane gets no FLUSH after its reset, and a lane reset alone inside the sequence has ended
  by the restart unless the reference model has retired the lane;
- the length of every sequencer step against the latest end that the specification gives for it
  (Checkpoint, resync and rollback, Step lengths), printed per step with ``+step_times`` and as the
  longest of each kind at the end of the run;
- after every rollback, the lane area of the SRAM against its image at the last commit, and after
  every commit, the written checkpoint slot against the voted words;
- that the first commit after either reset writes slot 0 and leaves slot 1 as it was at the first
  state READ;
- every ``STRIKE`` record of the watchdog against the reference model's ladder, which is told of
  restarts, resets and ``CTRL`` and ``RECOVERY_WINDOW`` writes and decides on its own whether the
  strike opens an episode and at which rung;
- every ``STRIKE`` record against the strikes that the reference model predicts from the ports
  (see Strike prediction), so a record with no predicted strike of its lane and cause fails the
  run, and so does a predicted strike with no record;
- that a lane rejoining at a checkpoint gets no FLUSH or READ and all 512 WRITEs with the voted
  words, after which it takes the memory image of a flushed lane and its own checks count.

A sequence closes at the first halt fall of a lane that no outbound-delay upset drives, and a
lane reset at the halt of a checkpoint is followed when the model's ladder holds a rung-2 episode
open on that lane.

Tests are named as in their lists: top-level tests by name and seed from ``dv/tests/tests.list``
and, for the recovery-time tests built with a 32 KiB lane L1, ``dv/tests/tests_l1_32k.list``. The
unit benches are named as "SRAM" (``dv/sram/tests.list`` and ``tests_full.list``), "hold"
(``dv/unit/hold_buffer.list``), "watchdog" (``dv/unit/watchdog.list``) and "undo" (the undo-log
bench, which runs its sixteen tests in one binary). The voter bench, the router queue bench and
the lane model bench each run once, and we name the part of the run that covers a rule. The
event-log bench (``dv/unit/event_log.list``) and the register-file bench also run in
``make test``, and no row below cites them yet. The reset-control bench, named "reset", runs its
twelve tests in one binary.

Every unit bench whose unit has a correction flag (voter, router queue, undo log, hold buffer,
egress, event log, word arbiter, watchdog, reset control) fails a test in which the flag is high
with no copy upset. One test of each bench flips one copy of one TMR register and expects the
flag to rise: hold ``tmr_flag`` 45, watchdog ``tmr_flag`` 14, event log ``tmr_flag`` 28, undo
test 16, the voter's run 26, the last 400 cycles of the router queue run and the reset bench's
``filter_set`` and ``filter_clear`` tests. The register-file and SRAM benches
check their flags in tests of their own.

Each of these checks was shown to fail once on a copy of the testbench or model holding a
deliberate test bug. The bugs were never applied to the product or committed.

.. list-table::
   :header-rows: 1

   * - check
     - deliberate test bug in the copy
     - run
     - result
   * - strike opening and rung against the ladder model
     - the model puts a lane's first episode at rung 2
     - ``upset_aw_l0`` 31, ``upset_pc_l1`` 41 (upset area)
     - fail, rung 2 expected and 1 seen
   * - strike prediction against the ``STRIKE`` records
     - heartbeat strikes predicted one cycle late; odd votes not predicted
     - ``ladder_heartbeat_freeze`` 706 (ladder area), ``upset_aw_l0`` 31 (upset area)
     - fail, one design strike with no predicted strike in each
   * - first commit after a reset writes slot 0 and leaves slot 1 alone
     - the slot reader swaps the two slots
     - ``boot_checkpoint`` 301, ``dmr_to_tmr_drain`` 262 (recovery area)
     - fail on both checks, while the alternation check still passes
   * - memory image of the rejoining lane
     - the image is not copied to the rejoining lane
     - ``rejoin_mixed`` 277 (recovery area)
     - fail, 151 read errors in lane 0
   * - WRITE requests to the rejoining lane
     - WRITE 0 is not counted
     - ``rejoin_mixed`` 277 (recovery area)
     - fail, 511 of 512
   * - correction flag rises after a copy upset
     - the flip is left out
     - ``tmr_flag`` of the hold, watchdog and event-log benches, undo test 16, voter run 26, router
       queue run
     - fail in every bench
   * - correction flag low with no copy upset
     - the flip is made without being announced
     - as above
     - fail in every bench
   * - no hand-off of a row reached only with zero strobes
     - the SRAM reference expects a hand-off of such a row
     - SRAM ``zero_strobe_row`` 96 and 97
     - fail, 30 and 32 logged RMWs never handed off
   * - no hand-off of a row written only partly onto uncorrectable codewords
     - the SRAM reference expects a hand-off of such a row
     - SRAM ``partial_on_ue`` 13 and 50
     - fail, 8 logged RMWs never handed off in each
   * - an uncorrectable held beat leaves with null strobes
     - the beat is expected as written
     - hold ``ram_ue`` 46 and 47
     - fail, the beat reached the device unlike the written beat
   * - position of the SLVERR beat in its burst
     - the second beat is expected to fail
     - ``sram_uncorrectable`` 102 (SRAM area)
     - fail, 1 expected and 0 seen
   * - order of a patrol and a lane write of one row, and the forwarded row of a same-row pair
     - a patrol taken behind a lane write is expected to write back, and the second write of a
       pair to be taken within 2 cycles
     - ``sram_patrol_lane_race`` 107, ``sram_same_row_pair`` 108 (SRAM area)
     - fail, 9 cases with no write-back and 12 pairs taken 3 cycles apart
   * - no lane write between the patrol's bank read and its write-back
     - every lane write is expected inside that window
     - ``sram_patrol_lane_race`` 107 (SRAM area)
     - fail from the first case, a lane write 20 cycles before the read

The status column uses five words.

- **pass** means that a test that passed in the latest run checks the rule in a case it is known
  to reach.
- **checker** means that an assertion or the scoreboard checks the rule in every run, but no test
  is known to reach the case. Only its cover point will show that it does.
- **known issue** means that the rule is checked only by tests that fail and stand as known
  issues.
- **partial** means that part of the rule is checked, and the cell names the part that is not.
- **not covered** means that nothing checks the rule.

Top-level statuses come from the last full top-level run and the last run of the 32 KiB list
before the undo-log marks and the SRAM queue checks. Tests added or changed since, and the added
second and third seeds, come from their own runs on the bench without counters or the counting
bench. ``make test`` runs the first seed of each name in the top-level, 32 KiB and SRAM lists, and
``make regress`` runs every seed.
Unit statuses are from runs of the hold, undo, SRAM, voter, router queue, event log, register
file, watchdog, reset-control and lane model benches, all of which passed. SRAM
``patrol_pass`` runs on the 1 MiB build and the other SRAM tests on the 64 KiB build.

The cover points are named here for the coverage run. Those that are written and the ones that
were hit are listed under Code coverage. The status column does not rest on them.

Invariants and targets
----------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - IV-1
     - No transaction leaves unless two lanes agree bit for bit.
     - voter checker (release needs agreement) and scoreboard in every run; ``upset_aw_l0`` 31 to
       ``upset_ar_l2`` 39; voter bench (corrupt AR, HOLD and DMR runs); proved unbounded for one
       channel and for the whole voter (see Formal proofs)
     - pass
     - ``cp_vote_odd_lane`` (2-of-3 release on each channel and lane), ``cp_vote_no_majority``
       (three different copies)
   * - IV-2
     - Voted egress latency is exactly S + 3 on an idle channel and P otherwise, with zero
       variation over 100,000 random transactions with backpressure.
     - ``egress_latency`` 93 (208,026 beats, deviation 0); every run prints its deviation, also
       ``traffic_s2`` 4013 to 4015 with a 40-cycle interconnect (``+fabric_latency=40``)
     - pass
     - ``cp_latency_idle`` (beat at t + S + 3 for each S), ``cp_latency_behind_stall`` (beat at
       A + 1)
   * - IV-3
     - Each lane receives every response and interrupt at the same lane-relative cycle.
     - lanetime and replicator checkers in every run; ``irq_same_cycle`` 61,
       ``irq_skew_window`` 62
     - pass
     - ``cp_issue_r_b_same_cycle`` (R and B issued in one cycle)
   * - IV-4
     - After a rollback, memory equals its image at the last committed checkpoint.
     - image compare after every rollback; ``replay_log_ce`` 241; SRAM ``replay``; undo
       ``undo_replay_order``, ``undo_full_replay``
     - pass
     - ``cp_rollback_rows_replayed`` (rollback with more than 16 entries)
   * - IV-5
     - No non-idempotent device write is released twice or lost.
     - scoreboard and write-order monitor in every run; hold ``dmr_random`` 12 to 16,
       ``retire_mid_burst`` 18 and 19; the top-level DMR cases (see the DMR hold buffer);
       unbounded proofs of single release and order at the hold buffer's device side at 2 and
       4 writes, on the egress stage and on the whole egress port at 2 open bursts (see Formal
       proofs)
     - pass
     - ``cp_device_write_held`` (write held, committed and drained), ``cp_device_write_direct``
   * - IV-6
     - Recovery from lane divergence to lockstep within 8,000 cycles, 32 KiB dirty per lane,
       40-cycle memory latency.
     - ``recovery_ext`` 201 to 203 (3,652, 3,616 and 3,616 cycles) and ``recovery_sram`` 211 to
       213 (3,579 cycles each), built with a 32 KiB lane L1 and a 40-cycle memory latency. The
       seed chooses the line addresses and order, the upset line, word and bit and the uncached
       and device traffic around the stores, and the upset lane is the seed modulo 3, so each test
       upsets every lane once; lane bench (32 KiB flush, vote and load of the lane model only)
     - pass
     - ``cp_recovery_dirty_32k`` (resync with 512 dirty lines per lane)
   * - IV-7
     - A full 1 MiB patrol pass within 10 ms, and patrol reads take at most 1/64 of bank cycles.
     - SRAM ``patrol_pass`` 16 (1 MiB build), ``patrol_share`` 15
     - pass
     - ``cp_patrol_wrap`` (row pointer wraps in every bank)
   * - IV-8
     - At least 99% of injected single-lane upsets masked without rollback, with misses printed.
     - ``classify`` 401 to 408, 1,024 upsets (see Single-lane upset classification)
     - pass
     - ``cp_classify_upset_site`` (upset per lane and per site kind)

Lane time
---------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - LT-1
     - Lane-relative cycle t of lane i is absolute t + O_i, and the three copies of t meet at
       t + S.
     - lanetime checker in every run; ``traffic_s0`` 11 (S = 0), ``traffic_s1`` 12 (S = 1),
       ``traffic_s2`` 13 (S = 2), ``traffic_s3`` 14 (S = 3); voter bench clean runs
     - pass
     - ``cp_skew_value`` (S = 0, 1, 2 and 3 at a restart)
   * - LT-2
     - Equal offsets are legal.
     - ``traffic_s0`` 11 (all zero), ``traffic_s1`` 12 (two equal); voter bench clean run with
       offsets 1, 1, 1
     - pass
     - ``cp_offsets_equal`` (two or three equal offsets)
   * - LT-3
     - Offsets and S are loaded from ``LANE_OFFSET`` at every restart.
     - restart monitor in every run; ``STATUS`` skew read after every boot;
       ``reg_write_corners`` 78 (S read before and after a restart that loads new offsets)
     - pass
     - ``cp_offset_change_at_restart`` (an offset differs from the previous restart)
   * - LT-4
     - Until the first restart the offsets are 0, 1 and 2.
     - lanetime checker during every boot
     - pass
     - none
   * - LT-5
     - A write to ``LANE_OFFSET`` while the lanes run changes nothing until the next restart.
     - ``reg_write_corners`` 78 (S read after the write and again after the next restart; the
       restart monitor checks the offsets in use)
     - pass
     - ``cp_offset_write_running``

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - PT-1
     - Egress ID bit 4 is set only on writes released from the hold buffer, and their B
       responses never reach the lanes.
     - egress checker; hold ``commit_drain`` 4, ``dmr_random`` 12 to 16;
       ``held_write_after_retire`` 261
     - pass
     - ``cp_held_b_taken`` (B with bit 4 taken by the buffer)
   * - PT-2
     - A B with bit 4 set while no held write is open is a stray response.
     - ``reset_sup_stray`` 77 (ID 0x1F in the first cycle after a supervisor reset)
     - pass
     - ``cp_stray_b_bit4``
   * - PT-3
     - ``sup_fault_o`` is 01 when healthy and 10 on the full-reset request, and at a clock edge
       after the reset it is never 00 or 11.
     - sequencer checker; 01 read in every test; 10 in ``three_differ_committed`` 52,
       ``replay_log_ue`` 242 and ``log_flush_unrecoverable`` 282
     - pass
     - ``cp_fault_rail_request``

What a lane must do
-------------------

These rules bind the lane models. The lane AXI checkers hold the models to them in every
top-level run, and the lane model bench checks the state port, FLUSH and halted rules.

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - LN-1
     - A beat presented while ``lane_rready_i`` or ``lane_bready_i`` is low is taken as
       delivered, and ``LANE_RSP_LOW`` names the lane.
     - ``evlog_rsp_low_lanes`` 514 (each lane holds RREADY low and then BREADY low, by a force on
       its model; every beat shown then must post ``LANE_RSP_LOW`` for that lane and a strike,
       and ``CNT_LANE_RSP`` must equal the beats)
     - pass
     - ``cp_lane_rsp_low`` (per lane, R and B)
   * - LN-2
     - At most 16 reads and 16 writes outstanding, stable payload, no 4 KiB crossing, WRAP of
       2, 4, 8 or 16 beats.
     - lane AXI checkers in every run (stable payload, 4 KiB, WRAP). The limit of 16 is kept by
       the lane model's own count and is not checked.
     - partial (the limit of 16)
     - ``cp_lane_outstanding_16`` (16 reads or 16 writes open)
   * - LN-3
     - W beats may be presented before their AW.
     - ``traffic_s3`` 14, ``traffic_s2`` 21 with ``+w_before_aw``, ``egress_latency`` 93
     - pass
     - ``cp_w_before_aw`` (W waits at the port for its AW)
   * - LN-4
     - On halt the lane stops, waits for every response, then raises ``lane_halted_i``, and it
       resumes in the lane-relative cycle in which halt falls.
     - lane bench (halted never reported with a write open); restart monitor in every run
     - pass
     - none
   * - LN-5
     - State-port requests are answered in order, at most 8 in flight. FLUSH writes back every
       dirty line and invalidates the L1, and is answered after its last B.
     - lane bench (32 KiB flush, 8 reads in flight, vote and load); ``boot_checkpoint`` 301 to
       303 (512 READ, 512 WRITE and one FLUSH per lane)
     - pass
     - ``cp_state_eight_in_flight``
   * - LN-6
     - ``lane_reset_o`` resets the lane's state and L1, and the lane leaves reset halted.
     - lane bench (reset lane reports halted); ``dr2_cold_cache`` 271 to 273
     - pass
     - none

Request path
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RQ-1
     - Lane i's READY in lane-relative cycle c equals the common grant G(c).
     - lanetime and ingress checkers in every run
     - pass
     - none
   * - RQ-2
     - Grants are made only while the lanes run or in the halt and flush steps, never in HOLD or
       in the boot checkpoint.
     - voter checker (grants only when enabled, none in HOLD); ``resync_flush_upset`` 231 to 233
       (flush traffic voted); ``reset_por_flush`` 291 to 293 (READY low in reset); voter bench
       HOLD run
     - pass
     - ``cp_grant_in_flush``, ``cp_grant_first_cycle_after_flush`` (grant in the first cycle of
       the next step)
   * - RQ-3
     - At most 8 beats per channel granted or waiting in front of the egress release stage, and
       at most 16 W beats in front of the SRAM write merge. An unvoted beat counts toward both.
     - voter checker (slots and queued beats within each depth outside HOLD); router queue bench;
       backpressure in ``egress_latency`` 93
     - checker
     - ``cp_grant_full_boundary`` (grant refused with exactly 8 beats counted),
       ``cp_grant_w_sram_boundary`` (16 W beats counted)
   * - RQ-4
     - With no backpressure the AW and AR grants stay high and one beat per cycle is taken on
       each channel.
     - ``throughput`` 121 (96 AR, 16 AW and 64 W beats in as many cycles)
     - pass
     - none
   * - RQ-5
     - Grants follow the sequencer one cycle late, and the first grant after a restart is at
       R + 2.
     - voter checker (grant needs last cycle's enable); not checked at exactly R + 2 by a test
     - partial (R + 2 not checked)
     - ``cp_grant_r_plus_2``
   * - RQ-6
     - A W grant needs a voted AW. The AW taken at t allows W grants from t + S + 2.
     - voter checker (W grant only when owed); ``throughput`` 121 (first W grant no earlier than
       AW + S + 2)
     - pass
     - ``cp_w_grant_at_t_s_2`` (first W grant exactly at t + S + 2)
   * - RQ-7
     - While the egress AW channel stalls, a device AW allows W grants only after it is passed to
       the egress port, and no burst's W grants start before an older burst's.
     - router checker (W steering); ``reset_sup_awstall`` 75 stalls AW; no test checks the
       W grant cycle during the stall
     - checker
     - ``cp_w_grant_after_aw_stall``
   * - RQ-8
     - Every lane in the vote mask agrees: the beat is released. Two of three agree: the
       majority is released and ``ODD_LANE`` names the odd lane, channel and address, with the
       burst start address for W.
     - ``upset_aw_l0`` 31 to ``upset_ar_l2`` 39, ``upset_drop_w_l1`` 44, ``upset_drop_ar_l2`` 45,
       ``upset_ready_aw_l0`` 46, ``fifo_pointer_upset`` 113; voter bench corrupt AR and slipped
       lane runs. The event address is not read back by a test.
     - partial (event address not checked)
     - ``cp_vote_odd_lane`` (per channel and lane), ``cp_vote_majority_no_beat`` (odd lane has the
       only beat)
   * - RQ-9
     - No two agree: nothing is released, HOLD and ``NO_MAJORITY``. In DMR a mismatch gives HOLD
       and ``DMR_MISMATCH``.
     - voter bench HOLD run (two different W copies) and DMR run; ``three_differ`` 51 (AR),
       ``three_differ_aw`` 56 and ``three_differ_w`` 57 (the first AW or W beat of an SRAM store)
     - pass
     - ``cp_vote_no_majority`` (per channel), ``cp_vote_dmr_mismatch``
   * - RQ-10
     - In HOLD, and from the second cycle of a rollback's drain step, every grant is low, nothing
       is voted and open bursts are finished with null strobes and the right WLAST. A null beat
       waits while its destination queue is full. A write whose last W beat had not been voted and
       passed on by then gets no B. HOLD ends at the rollback's restart.
     - voter bench HOLD run (no open burst left, HOLD kept); router queue bench (beats held at a
       full queue); ``three_differ`` 51 (HOLD ends at the rollback's restart);
       ``hold_full_w_queues`` 601 to 603 (null beats wait at a full SRAM W queue and at a full
       device W queue, voted device beats leave intact and in order, then the null beats with
       WLAST on the last, and null beats change no SRAM byte); ``hold_open_writes`` 621, 1621,
       2621 and ``hold_open_older`` 622 (SRAM writes cut by HOLD get no B); voter proof
       (``finish_on_hold_or_drain``, ``finish_releases_nothing``); merge checker (``a_b_issue``, ``a_b_after_last_w``); lane
       model (a B before the last W handshake of its write fails every run) and reference model
       (a lane B for a write cut by a certain HOLD fails every run); ``hold_open_device`` 623 (ID
       2 is a device write, whose B is dropped, and the output-committed epoch ends in the
       full-reset request); ``three_differ_aw`` 56, ``three_differ_w`` 57, ``hold_late_in_halt``
       611 to 613, ``checkpoint_hold_flush`` 1268 and 2268 and ``ladder_dmr_mismatch`` 1709
       (writes cut by HOLD)
     - pass
     - ``cp_hold_null_beat``, ``cp_hold_null_at_full_queue``
   * - RQ-11
     - Two copies agree when both have no beat or every payload bit is equal, W check bits
       included.
     - voter checker; ``upset_w_l0`` 34 to ``upset_w_l2`` 36 (one data bit);
       ``w_check_bit_upset`` 116 (one check bit of the W beat at the head of lane 1's W FIFO, lane
       1 named and no HOLD)
     - pass
     - ``cp_vote_check_bits_only`` (copies differ only in check bits)
   * - RQ-12
     - Egress presentation P = max(t + S + 3, A + 1). SRAM beats, SRAM queues and per-ID order
       never delay a device beat.
     - ``egress_latency`` 93, ``latency_after_stall`` 92, ``sram_traffic`` 15, ``deadlock_merge``
       91; every run
     - pass
     - ``cp_latency_behind_stall``, ``cp_device_beat_beside_sram`` (device and SRAM beat voted in
       adjacent cycles)
   * - RQ-13
     - The exceptions to P: HOLD, the drain after a supervisor reset, held DMR writes, and write
       beats while the hold buffer owes committed writes.
     - hold ``tmr_after_commit`` 20, ``sup_reset_tmr`` 17; ``reset_sup_burst`` 73; ``three_differ``
       51 (HOLD); ``retire_lane`` 81 and ``dr13_posted_okay`` 275 (held writes)
     - pass
     - ``cp_latency_exception_held``
   * - RQ-14
     - Every voted AR and AW holds an order entry until its last response, so the order tables,
       SRAM read table, SRAM AW queue and burst records never fill for lanes that keep 16
       outstanding.
     - router checker (voted beats never wait while no majority of lanes has more than 16 open,
       counted at the lane ports) in every run; voter bench lanes exceed the limit
     - checker
     - ``cp_order_table_16`` (16 entries held on one channel)
   * - RQ-15
     - A majority of lanes with more than 16 outstanding makes a voted beat wait.
     - voter bench (burst queue full holds the AW); ``reads_over_limit`` 422 and
       ``writes_over_limit`` 423 at the top level, which check that READY falls and every request
       is answered. ``writes_over_limit`` also checks the wait itself on the write side, as cycles
       in which the router checker saw a voted AW wait with its write-side gate closed. The read
       side has no such check.
     - partial
     - ``cp_over_limit_wait``
   * - RQ-16
     - Addresses in the SRAM window go to the SRAM, every other address to the egress port, and
       a W beat goes where its AW went.
     - router checker (window compare, W steering); every mixed-traffic run
     - pass
     - ``cp_route_window_edge`` (first and last byte of the window)
   * - RQ-17
     - ``SRAM_BASE`` moves the window; change only while the lanes are halted.
     - not covered. ``reg_write_corners`` 78 reads the reset value and writes it back, so the
       window never moves.
     - not covered
     - ``cp_sram_base_write``
   * - RQ-18
     - Responses of one ID reach the lanes in voted order across destinations. Other IDs and R
       beats of other IDs may interleave.
     - response merge checker (order per ID) in every run; ``deadlock_merge`` 91
     - pass
     - ``cp_same_id_sram_then_device``, ``cp_r_interleave``
   * - RQ-19
     - A waiting device R beat stays in the two-beat R buffer, the other beat may pass it, and
       ``m_rready_o`` is low only while both wait.
     - ``deadlock_merge`` 91 (slow device); response merge checker
     - checker
     - ``cp_r_buffer_both_wait``, ``cp_r_buffer_pass``
   * - RQ-20
     - P holds for every device beat in mixed traffic: SRAM and device bursts on AW, W and AR,
       backpressure on every egress channel, partial SRAM writes, most SRAM requests in one bank
       and the patrol at ``SCRUB_INTERVAL`` 64.
     - ``mixed_traffic`` 401 to 403 (every device beat timed by the test against lane 0's
       handshakes and by the model; 401, run after the model stopped excusing beats behind a
       full SRAM queue, has none excused)
     - pass
     - ``cp_device_beat_beside_sram``, ``cp_bank_conflict`` (SRAM request to a busy bank)
   * - RQ-21
     - A W ``ODD_LANE`` event carries the start address of the burst.
     - ``odd_w_address`` 411 (third beat of the third of four 4-beat bursts, lane 1)
     - pass
     - none
   * - RQ-22
     - An AR ``ODD_LANE`` event whose odd lane has no beat carries the address the majority
       agreed on.
     - ``odd_ar_drop_address`` 412 (lane 2 drops a device AR)
     - pass
     - ``cp_vote_odd_lane`` (AR, lane 2)
   * - RQ-23
     - With the egress port frozen a channel takes at most 8 beats in front of the egress release
       stage and the 2 beats of the port, and the traffic finishes once the port moves again.
     - ``egress_frozen`` 421, 1421 and 2421 (the lanes run device accesses drawn from the seed, a
       block of 12 reads and 12 writes while the whole port is frozen and another while W alone
       is, with no cached access or fence; AR and W reach exactly 10 beats on every seed; AW is
       not filled, because the lane model does not run ahead with write addresses)
     - pass
     - ``cp_grant_full_boundary``
   * - RQ-24
     - Lanes over the outstanding limit: the voted beat waits for room, READY falls, and every
       read is still answered.
     - ``reads_over_limit`` 422, 1422 and 2422 (32 read bursts of 256 beats beyond every lane
       model's own traffic, AR READY low for 2,029 cycles). The stimulus does not depend on the
       seed, and the three runs are the same. ``writes_over_limit`` 423, 1423 and 2423 (24 to 40
       SRAM write bursts of 1 to 8 beats, with IDs and slots chosen by the seed, AW ahead of W;
       up to 24 writes open at lane 0, AW READY low for 30, 46 and 58 cycles, a voted AW held with
       the router checker's write-side gate closed for 66, 76 and 96 cycles, one OKAY B per burst
       in every lane, and every burst read back from its own slot with the rest of the slot
       unwritten)
     - pass
     - ``cp_over_limit_wait``

Response and interrupt path
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RP-1
     - One R beat and one B per common cycle, to every lane in the vote mask.
     - replicator and response merge checkers in every run; ``egress_errors`` 131 to 133
       (SLVERR and DECERR on device reads and writes, compared lane by lane at lane-relative
       cycles and with the egress port)
     - pass
     - ``cp_issue_r_b_same_cycle``
   * - RP-2
     - R data is corrected in each lane's outbound register, so one upset on the way does not
       reach a lane.
     - ``outbound_r_upset`` 127 (one code bit of each of four R beats flipped in the first stage
       of lane 2's outbound traffic delay, each beat corrected at the lane, lane data and model
       checks pass)
     - pass
     - ``cp_outbound_r_corrected``
   * - RP-3
     - A response accepted at a reaches the lanes at a + 2 at the earliest.
     - scoreboard in every run
     - pass
     - none
   * - RP-4
     - When both sources have an R beat ready, the source that lost the previous contest wins.
       Among B responses the oldest write goes first.
     - response merge checker (R contests) in every mixed-traffic run
     - checker
     - ``cp_r_contest`` (both sources ready, each winner), ``cp_b_two_ready``
   * - RP-5
     - ``m_rready_o`` and ``m_bready_o`` are low only while their buffer is full, and in reset.
     - egress checker; ``reset_por_mid`` 71
     - checker
     - ``cp_m_bready_low_full``
   * - RP-6
     - A rising edge of ``sys_irq_i`` in cycle c is delivered at lane-relative c + 4.
     - ``irq_same_cycle`` 61, ``irq_skew_window`` 62
     - pass
     - ``cp_irq_line`` (every line 0 to 14)
   * - RP-7
     - A rising edge of ``irq_error_o`` in cycle c is delivered on line 15 at c + 2.
     - replicator checker; ``irq_error_o`` rises only in ``seq_registers`` 311, because every other
       test leaves ``IRQ_ENABLE`` at 0
     - pass
     - ``cp_irq_line_15``
   * - RP-8
     - Every edge is delivered, and edges of one line delivered in the same cycle (pending
       together across a halt) make one pulse.
     - scoreboard (interrupt pulses against the model) in every run; ``irq_halted`` 63 (line 2
       rises twice while the lanes are halted and arrives once, at R + 1)
     - pass
     - ``cp_irq_edges_merged``
   * - RP-9
     - ``sys_irq_i`` is synchronized in three copies, so one upset neither makes nor loses an
       edge.
     - ``irq_sync_upset`` 64, 1064, 2064 (60 edges, each with one flop of one copy flipped from
       4 cycles before to 5 cycles after it, on its own line or another; every pulse at
       c + 4 + O_i in every lane as the model predicts, none added or lost)
     - pass
     - ``cp_irq_sync_upset``
   * - RP-10
     - Around a halt, an edge with d no later than H is delivered at d, a later one at the later
       of d and R + 1, and pending edges are delivered together.
     - ``irq_checkpoint_skew`` 251 to 253 (edges from 8 cycles before to 6 after the halt, the
       command written so that the halt falls where the first checkpoint put it; line 8 is due
       exactly at the halt and arrives then); ``irq_halted`` 63
     - pass
     - ``cp_irq_d_equals_h``, ``cp_irq_pending_several``
   * - RP-11
     - Halt, reset and state-port requests reach every lane at one lane-relative cycle, and
       state responses and halted flags are re-aligned.
     - lanetime checker and state-port monitor in every run
     - pass
     - none
   * - RP-12
     - Inside a sequence ``lane_reset_o`` rises only with halt high. The only rise with halt low
       outside a reset is a retirement.
     - sequencer checker; ``dr2_cold_cache`` 271 to 273; ``retire_lane`` 81
     - pass
     - ``cp_lane_reset_in_sequence``, ``cp_lane_reset_retire``

Shared SRAM
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - SM-1
     - Address bits 5:4 select the codeword, 8:6 the bank, the rest the row, and bit b of
       codeword k is physical bit 4b + k.
     - SRAM bench (map found from the RAMs), SRAM ``interleave``; top-level row upsets
     - pass
     - none
   * - SM-2
     - A read corrects a single-bit error, returns OKAY, writes the row back and posts
       ``SRAM_CE``.
     - SRAM ``random_upsets``, ``correction_race``; ``sram_correct_on_read`` 101 (data bit 10),
       ``sram_correct_check_bit`` 108 (c3) and ``sram_correct_c8`` 109, each with the syndrome
       reported in ``LAST_EVENT_INFO``
     - pass
     - ``cp_read_ce_check_bit`` (error in a check bit and in c8)
   * - SM-3
     - An uncorrectable codeword returns SLVERR for its beat and posts ``SRAM_UE``.
     - SRAM ``double_bit``, ``triple_bit``, ``burst_ue_early``; ``sram_uncorrectable`` 102 (the
       first beat of a 4-beat load is the only SLVERR beat, with one ``SRAM_UE`` record)
     - pass
     - ``cp_read_ue_in_burst``
   * - SM-4
     - Writes honor strobes. A partial write onto an uncorrectable codeword keeps its bits, answers
       SLVERR and posts ``SRAM_UE``. A fully written codeword is replaced.
     - SRAM ``random_traffic``, ``partial_on_ue``, ``double_bit``; ``sram_partial_on_ue`` 103.
       In every SRAM test the reference also refuses a hand-off of a row whose written beats all
       fall partly on uncorrectable codewords, because such a write makes no log entry
       (Protected memory in the architecture note).
     - pass
     - ``cp_partial_on_ue``, ``cp_full_write_on_ue``
   * - SM-5
     - Exclusive accesses get OKAY.
     - SRAM random tests (one access in 16 is exclusive); ``burst_kinds`` 141 (an exclusive SRAM
       write and read in each of four rounds, the lane models fail any answer but OKAY, and the
       read returns the written data)
     - pass
     - ``cp_exclusive``
   * - SM-6
     - The top 16 KiB is the system area. Lanes may read it, and a lane write there returns
       SLVERR and changes nothing.
     - SRAM ``system_area``; ``sram_system_area_write`` 107 (a lane write to the last 16 bytes of
       the window answers SLVERR and leaves both codewords as they were)
     - pass
     - ``cp_system_area_write``
   * - SM-7
     - INCR, WRAP and FIXED bursts up to 256 beats and narrow transfers.
     - SRAM ``random_traffic``, ``random_backpressure``; ``burst_kinds`` 141 (FIXED writes of 1 and
       16 beats and WRAP reads of 2 and 16 beats from the lanes, every beat read back against the
       lane models' memory image and compared with the model)
     - pass
     - ``cp_burst_kind_len`` (each kind at 1 and at its longest length), ``cp_narrow_size``
   * - SM-8
     - After ``rst_ni`` the SRAM is filled with zero codewords before ``SRAM_READY``, and the
       lanes start after it. A supervisor reset keeps the contents.
     - SRAM ``fill_reset``, ``supervisor_mid_traffic``; controller checker (fill before ready);
       ``SRAM_READY`` read after every top-level boot
     - pass
     - none
   * - SM-9
     - The patrol reads one row per bank every ``SCRUB_INTERVAL`` cycles, writes back a
       correctable error (``PATROL_CE``) and reports an uncorrectable one (``PATROL_UE``).
     - SRAM ``patrol_pass``, ``patrol_share``, ``double_bit``, ``handoff_sources``; scrubber
       checker
     - pass
     - ``cp_patrol_overdue`` (overdue patrol read ahead of a lane request)
   * - SM-10
     - A row with two or more erroneous codewords posts ``MBU``, and is not written back if any
       of them is uncorrectable.
     - SRAM ``interleave`` (four correctable codewords, written back); ``sram_mbu_with_ue`` 118 (a
       double error and a single error in one row: the patrol posts ``MBU`` and the single error
       stays)
     - pass
     - ``cp_mbu_with_ue``
   * - SM-11
     - The controller reports idle only with every queue empty and every response delivered.
       Patrol reads and queued events do not count.
     - idle check in every SRAM test
     - pass
     - ``cp_idle_with_patrol``
   * - SM-12
     - Patrol reads keep the same-row order of the row pipeline.
     - SRAM ``scrub_race``; controller checker (same-row order); ``sram_patrol_lane_race`` 107
       (the patrol and the lane write of one row taken into the row pipeline in each order, the
       second within 3 cycles of the first, the write-back of a patrol taken first landing ahead
       of the lane write, and no lane write landing between the patrol's bank read and its
       write-back)
     - pass
     - ``cp_patrol_same_row`` (``_write_first`` and ``_patrol_first``)
   * - SM-13
     - An uncorrectable queue entry is never used and posts ``QUEUE_UE`` with its queue. A lost
       AR, R, AW or B entry, a lost router AR table entry and a replay row that does not decode
       raise the full-reset request, a refused W beat answers SLVERR and requests a rollback, and
       a lost write-back is dropped. After a lost AR table entry no SRAM read starts until a
       reset. A single-bit error in an AR table entry is corrected and counted as a corrected
       copy of the router.
     - SRAM ``queue_ue_ar``, ``queue_ue_r``, ``queue_ue_fix``, ``queue_ue_aw``, ``queue_ue_w``,
       ``queue_ue_b``, ``queue_ue_replay``, ``queue_ue_slots``; queue and controller checkers;
       ``sram_queue_ue_ar`` 104, ``sram_queue_ue_aw`` 105 (full-reset request, then a supervisor
       reset and the program again) and ``sram_queue_ue_w`` 106 (SLVERR B, rollback to the
       committed image); ``router_table_ue`` 107, 1107 and 2107 (two bits of a parked read's
       table entry) and ``router_table_ue_held`` 109, 1109 and 2109 (two bits of the issue
       register while the SRAM holds the AR back), each with the full-reset request 3 or 4
       cycles after the flip, 16 R beats for every older read and none for the lost or any
       younger one, one ``QUEUE_UE`` record with queue 9, then a supervisor reset and the program
       again;
       ``router_table_ce`` 108, 1108 and 2108 (one bit, every read as the model predicts, no
       full-reset request, a ``TMR_CORRECTED`` record for the router); ``router_path_write``
       111, ``router_path_table`` 112, ``router_path_start`` 113, ``router_path_issue`` 114,
       ``router_path_held`` 116, ``router_path_taken`` 117 and ``router_path_after`` 118, each
       with second and third seeds 1000 and 2000 higher (two bits of one read flipped in the
       cycle its entry is written, its first cycle in the table, its start cycle, its first
       cycle in the issue register with the SRAM holding it back, a later such cycle, the cycle
       the SRAM takes it and the cycle after; a lost read gets no R beat, every other read all or none, one
       ``QUEUE_UE`` 9 and a supervisor reset, a read taken from the spare or untouched gets
       every beat, no ``QUEUE_UE`` and, from the spare, a ``TMR_CORRECTED`` record; every R beat
       judged by the reference model); router checker (no AR after the report, no start in the
       cycle of the report or after it, a presented AR withdrawn only with a report in the next
       cycle);
       SRAM ``queue_ue_word`` (a poisoned word-slot entry answered with an
       error, ``QUEUE_UE`` 8)
     - partial (no top-level test of an R, B, write-back or replay-row entry)
     - none
   * - SM-14
     - A byte that is re-encoded and fails its parity, or an old-row codeword whose parity no
       longer matches its syndrome, drops the row operation with ``QUEUE_UE`` 7: a lane write
       answers SLVERR and requests a rollback, a word write is answered with an error. An
       operation that took its row from a dropped one is dropped too. A replay row carries its
       check bits and is written with the flip. A lane write is not dropped for a clean old
       codeword that it does not re-encode, in a row without an uncorrectable codeword, and that
       codeword is written and logged with the flip. Its log entry then holds an error under mark
       0, so one more upset in it, or its mark turning to 2, stops a replay in that epoch.
     - SRAM ``data_upsets`` (one data or parity bit flipped in the open and candidate slots, row
       stages 1 to 3 and the stage-3 old row, for lane writes, word writes and replay rows, pairs
       of lane writes with the second forwarded from the dropped first, pairs of chained word
       writes, and the old row of a correction or patrol write-back; memory read back against the
       byte image); ``sram_row_upset_lane`` 108 (SLVERR, rollback to the committed image),
       ``sram_row_upset_word`` 107 (state word in the boot checkpoint, full-reset request);
       SRAM ``old_row_flips`` (one code bit of another codeword of the old row flipped under a
       partial lane write, in turn a clean codeword: OKAY, no ``QUEUE_UE``, no rollback request,
       the flip read back corrected; a codeword with a planted single error, and a clean codeword
       beside a planted uncorrectable one: SLVERR, ``QUEUE_UE`` 7, one rollback request);
       controller checker (the old-row check redone from the stage-3 row, the stage-2 syndromes
       and the write's strobes, a failing operation with no row write and no hand-off, and a
       kept codeword handed off bit for bit as the stage-3 row held it and one bit from the row
       stage 3 loaded)
     - partial (no flip in an event record or a word read, no replay of an entry with a kept
       flip)
     - none
   * - SM-15
     - The word port takes one request per cycle, and word writes to one row are chained.
     - SRAM ``word_rate`` (64 writes to 8 rows at 1.00 cycle each, read back), ``word_row``;
       ``sram_state_rate`` 109 (boot state step); controller checker (chain properties)
     - pass
     - none

We planted two faults in a copy of the row control to see the old-row check of lane writes fail.
These are deliberate test bugs, applied outside the tree and never to the design. In one the
codewords with a nonzero stage-2 syndrome were left out of those a lane write is held to, and in
the other the rows with an uncorrectable codeword were. SRAM ``old_row_flips`` 101, 99 and 100
fail with each fault. The controller checker stops every run at its first kept write, where the
dropped-write property and the hand-off class property fail in the same cycle. Run on past its
assertions with seed 101, the checker fires both properties in all 12 rounds of the case that
the fault opens, and the bench's own checks fail too, first on a B answered OKAY where SLVERR was
expected (99 errors with the first fault, 86 with the second). The rounds with a clean codeword
alone reach neither case.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - case
     - covered by
     - status
     - cover points
   * - RM-1
     - Same ID, one request to the SRAM and one to a device.
     - ``deadlock_merge`` 91
     - pass
     - ``cp_same_id_sram_then_device``
   * - RM-2
     - A read and a write to one SRAM address in flight together.
     - SRAM ``random_traffic`` (the reference accepts either order only where AXI allows it)
     - pass
     - ``cp_read_write_overlap``
   * - RM-3
     - Two SRAM writes to one row take effect in voted order.
     - SRAM ``random_traffic`` (hot rows), ``word_row``, ``rec_row``; ``sram_same_row_pair`` 108
       (overlapping bytes of one codeword written on consecutive cycles, the second write taken
       into the row pipeline before the first writes its row)
     - pass
     - ``cp_same_row_back_to_back``
   * - RM-4
     - A patrol or read correction of a row that a lane writes. The lane data stands.
     - SRAM ``scrub_race``, ``correction_race``; ``sram_patrol_lane_race`` 107 (patrol only, see
       Required corner cases)
     - pass
     - ``cp_writeback_dropped`` (``_correction`` and ``_patrol``)
   * - RM-5
     - W presented before its AW.
     - ``traffic_s3`` 14, ``egress_latency`` 93
     - pass
     - ``cp_w_before_aw``
   * - RM-6
     - HOLD in mid-burst.
     - voter bench HOLD run; ``three_differ`` 51
     - pass
     - ``cp_hold_null_beat``
   * - RM-7
     - Software writes an event counter in the cycle an event counts, and the counter reads 1.
     - ``evlog_clear_race`` 497 (``CNT_INJECTION`` written in the cycle a TMR injection posts its
       ``INJECTION`` event, by a write right behind the arming write, reads 1)
     - pass
     - ``cp_counter_write_with_event``
   * - RM-8
     - Software clears an ``IRQ_STATUS`` bit in the cycle its event arrives, and the bit stays
       set.
     - ``evlog_clear_race`` 497 (bit 8 cleared in the cycle the correction of an injected copy
       flip sets it again)
     - pass
     - ``cp_irq_clear_with_event``

Checkpoint, resync and rollback
-------------------------------

Triggers and the checkpoint sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - CK-1
     - The boot checkpoint runs steps 3 to 6 before the first restart and always writes slot 0.
     - ``boot_checkpoint`` 301 to 303; the slot compare in every run checks that the first commit
       after either reset writes slot 0 and leaves slot 1 alone, and that later commits alternate
     - pass
     - none
   * - CK-2
     - A timed checkpoint starts ``CKPT_INTERVAL`` cycles after the restart, and 0 turns the
       timer off.
     - ``seq_registers`` 311 (20,000-cycle interval, then 0)
     - pass
     - ``cp_ckpt_timer``
   * - CK-3
     - A write of 1 to ``SEQ_CMD.CHECKPOINT`` starts a checkpoint.
     - ``resync_flush_upset`` 231 to 233, ``irq_checkpoint_skew`` 251 to 253,
       ``reset_por_flush`` 291 to 293
     - pass
     - ``cp_trigger_software``
   * - CK-4
     - More than ``LOG_HIGH_WATER`` undo-log entries start a checkpoint.
     - ``log_high_water`` 281; undo ``undo_high_water``
     - pass
     - ``cp_trigger_high_water``
   * - CK-5
     - An ``ODD_LANE`` vote strikes the odd lane. The episode it opens with no sequence under
       way asks the sequencer for a resync at rung 1, and an episode opened during a sequence
       asks for none.
     - upset tests 31 to 46 (``CNT_RESYNC``); ``fifo_pointer_upset`` 113; ``seqreq_strike`` 809
       checks the second half with a ``STATE_ODD`` strike in the state step and with heartbeat
       strikes from one cycle after the start of a checkpoint, not with an odd vote
     - partial (odd vote inside a sequence)
     - ``cp_odd_vote_in_sequence``
   * - CK-6
     - A request that arrives during a sequence is taken after its restart, and a request for the
       lane being reset is dropped.
     - ``rollback_in_checkpoint`` 265 (a software rollback); ``seqreq_checkpoint`` 801 and
       ``seqreq_rollback`` 802 (``SEQ_CMD.CHECKPOINT`` or ``SEQ_CMD.ROLLBACK`` written once in
       every step of a checkpoint, a resync, a resync with a lane reset and a rollback, the
       one-cycle steps aimed at from the last WRITE of the step before, and the sequence after
       the restart checked against the ladder model); ``seqreq_strike`` 809 (lane 2's heartbeat
       bent from 5 cycles before to 3 after a ``SEQ_CMD.CHECKPOINT`` write completes, so the
       watchdog's resync request meets the start of the checkpoint); ``seqreq_retire`` 810, 1810,
       2810 (lane 0 or 1, drawn from the seed, retired through ``CTRL.LANE_ENABLE`` once in every
       step of a checkpoint, a resync of lane 2 and a rollback, each checked against the ladder
       model: the lane leaves the sequence, the two others restart in DMR with no full-reset
       request and no sequence after the restart, ``CNT_RETIRED`` counts it, and the lane joins
       again at the next checkpoint). A request for the lane being reset is not covered.
       ``SEQ_CMD`` offers no software resync or lane reset. A retirement in a resync with a lane
       reset is not run, because the specification leaves open whether the lane being reset
       counts toward the two lanes that a ``CTRL`` write must leave enabled (the vote mask
       excludes it, while Two lanes in the vote keeps it a member). The design answers such a
       write with PSLVERR, and the register model expects it to be taken
     - partial (request for the lane being reset, retirement in a resync with a lane reset)
     - ``cp_request_during_sequence``
   * - CK-7
     - Halt step. A lane that does not report halted within 4,096 cycles has missed the step and
       is reset within the sequence, left out of the flush and the state vote, and written with
       the voted state.
     - ``dr2_cold_cache`` 271 to 273
     - pass
     - ``cp_missed_halt``
   * - CK-8
     - Lane reset step: ``lane_reset_o`` high for ``LANE_RESET_LEN`` cycles (16 from reset) from
       the second cycle of the step, after the last grant.
     - sequencer checker; ``dr2_cold_cache`` 271 to 273
     - pass
     - none
   * - CK-9
     - Flush step with the grants open, the write-back voted like any traffic, and the two
       remaining lanes compared as in DMR when a lane is in the reset set.
     - ``resync_flush_upset`` 231 to 233; ``dr2_cold_cache`` 271 to 273
     - pass
     - ``cp_flush_with_reset_lane``
   * - CK-10
     - A lane that does not answer FLUSH within 32,768 cycles has missed the step.
     - ``checkpoint_missed_flush`` 269 (lane 1 silent from its FLUSH, reset in the checkpoint,
       lockstep and one ``CNT_LANE_RESET`` after it)
     - pass
     - ``cp_missed_flush``
   * - CK-11
     - State step: READ k before WRITE k for 512 words, up to 8 in flight, the voted word written
       into every active lane and into the spare slot at offset 8k.
     - ``boot_checkpoint`` 301 to 303; state-port monitor and slot compare in every run;
       ``sram_state_rate`` 109 (the step within 2 x 512 + 64 cycles, two state-port requests per
       word); ``resync_slot_contention`` 225, 1225, 2225 (slot writes held back by ring reads
       while the lane writes go on, every lane WRITE checked against the voted word)
     - pass
     - ``cp_state_eight_in_flight``
   * - CK-12
     - A word on which one lane is outvoted posts ``STATE_ODD`` and is written back from the
       majority.
     - ``resync_state_upset`` 221 to 223 (write-back checked; the event is not read)
     - partial (``STATE_ODD`` not checked)
     - ``cp_state_odd``
   * - CK-13
     - A word with no majority, or a DMR mismatch, turns the sequence into a rollback without a
       second halt.
     - ``log_flush_unrecoverable`` 282 (failed vote in an unrecoverable epoch, full-reset request
       instead); ``rollback_restart_drain`` 263 (failed vote in the boot checkpoint).
       No test rolls back after a failed vote.
     - partial (rollback after a failed vote)
     - ``cp_state_vote_fail``
   * - CK-14
     - A lane that does not answer within 256 cycles of a state request has missed the step, and
       is reset and loaded from the spare slot before the commit.
     - not covered
     - not covered
     - ``cp_missed_state``
   * - CK-15
     - Fewer than two voting lanes raise the full-reset request.
     - ``checkpoint_missed_dmr`` 248 (DMR, lane 1 silent in the state step)
     - pass
     - ``cp_state_too_few``
   * - CK-16
     - Commit in one cycle: slot flip, log emptied, held writes committed, interrupt record
       cleared, epoch flags cleared, and ``CHECKPOINT`` or ``RESYNC`` posted.
     - ``seq_registers`` 311 for slot, log and flags; upset tests read ``CNT_RESYNC``;
       ``boot_checkpoint`` 301 to 303 read ``CNT_CHECKPOINT``; hold ``commit_drain`` 4
     - pass
     - ``cp_commit_with_held``
   * - CK-17
     - Restart: offsets, skew and vote mask loaded, FIFOs cleared, halt falls at one lane-relative
       R, and pending interrupts arrive at R + 1.
     - restart monitor in every run; ``irq_halted`` 63, ``irq_checkpoint_skew`` 251 to 253
     - pass
     - none
   * - CK-18
     - A restart into TMR mode waits until every committed held write is sent and answered.
     - ``dmr_to_tmr_drain`` 262, ``dmr_to_tmr_register`` 276; ``sup_reset_restart_waits`` 268 (a
       committed held write's B is held for 4,000 cycles after a supervisor reset in DMR mode, and
       no lane runs or hands over a write until it is answered); hold ``tmr_after_commit`` 20,
       ``sup_reset_tmr`` 17
     - pass
     - ``cp_tmr_restart_waits``
   * - CK-19
     - A second missed step, or missed steps by two lanes, turn the sequence into a rollback. A
       missed step in DMR raises the full-reset request.
     - ``checkpoint_missed_twice`` 249 (lanes 1 and 2 silent in one state step of an
       output-committed epoch: the rollback is refused and the full-reset request raised);
       ``checkpoint_missed_dmr`` 248 (DMR). No test shows a completed rollback after two missed
       steps
     - partial (rollback completed)
     - ``cp_missed_twice``, ``cp_missed_in_dmr``
   * - CK-20
     - HOLD before the commit turns a checkpoint into a rollback at once.
     - ``checkpoint_hold_flush`` 268 (a write-back beat with three different copies in the flush
       step, so HOLD; the rollback's drain step follows and, the epoch being output-committed,
       the full-reset request); ``flush_hold_rollback_dmr`` 631, 1631, 2631 and
       ``flush_hold_rollback_tmr`` 632, 1632, 2632 (a failed write-back vote in the flush step of
       an epoch that can roll back, rollback completed); ``flush_refused_rollback`` 633, 1633, 2633
       (a refused W beat instead)
     - pass
     - ``cp_hold_in_checkpoint``
   * - CK-21
     - A checkpoint-slot access answered with an error runs its step again once and posts
       ``STEP_RETRY`` with the step's phase. A second error turns a checkpoint into a rollback and
       raises the full-reset request in a rollback.
     - ``ckpt_slot_retry`` 112, 1112, 2112 (one state word flipped in a row stage during a
       checkpoint of an output-committed epoch: the state step runs again, the checkpoint
       commits, and the slot compare holds); ``ckpt_slot_retry_twice`` 113, 1113, 2113 (a second
       flip in the second run of an epoch that can roll back: rollback);
       ``rollback_load_retry`` 114, 1114, 2114 (a committed-slot read flipped in the load step);
       ``sram_row_upset_word`` 107, 1107, 2107 (the boot checkpoint). The load of a late lane
       after the state step is not retried by any test
     - partial (late-lane load)
     - ``cp_slot_write_error``
   * - CK-22
     - A lane re-enabled by software joins at the next checkpoint through a lane reset.
     - ``dmr_to_tmr_drain`` 262, ``dmr_to_tmr_register`` 276, ``rejoin_mixed`` 277, 1277, 2277
       (mixed traffic, so the rejoined lane reads memory the others wrote while it was out);
       ``seqreq_enable`` 808 (lane 2 enabled again in every step of a checkpoint and a rollback
       stays out at that sequence's restart and joins at the next checkpoint, which the reference
       model takes as the first checkpoint to begin after the write)
     - pass
     - ``cp_rejoin``
   * - CK-23
     - Lanes take no AXI transfer while halted outside the halt and flush steps, and the first
       transfer after a reset follows R.
     - lanetime checker; ``reset_por_flush`` 291 to 293 (READY low in reset)
     - pass
     - none
   * - CK-24
     - A failure that would roll back during the boot checkpoint raises the full-reset request.
     - ``rollback_restart_drain`` 263 (failed state vote in the boot checkpoint after a supervisor
       reset, full-reset request and no rollback)
     - pass
     - ``cp_boot_failure``
   * - CK-25
     - Halted flags are trusted only 10 cycles after halt rises or a lane reset falls.
     - not covered
     - not covered
     - ``cp_stale_halted``
   * - CK-26
     - Every step ends by the latest end given under Step lengths: 10 cycles after its last
       halted flag, answer, slot response or idle flag, 1 cycle for commit and discard, 521 for
       the replay, and the specified limit when a lane or unit does not answer.
     - step-time check in every top-level run; the first seed of every test name in the
       top-level list on the bench without counters, ``recovery_ext`` 201 and ``recovery_sram``
       211
     - pass
     - none
   * - CK-27
     - HOLD, the watchdog's full-reset and fault requests and the SRAM controller's full-reset
       request are taken in the second of two successive high cycles, so a one-cycle upset on one
       of these nets starts nothing.
     - ``hold_net_glitch`` 296, 1296, 2296 (HOLD forced high for one cycle while the lanes run in
       an output-committed epoch and in the halt step of a checkpoint: no rollback, no full-reset
       request). No test pulses the other three nets
     - partial (full-reset and fault nets)
     - none

Rollback sequence
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RB-1
     - HOLD, a failed state vote and ``SEQ_CMD.ROLLBACK`` start a rollback.
     - ``replay_log_ce`` 241 (software); ``three_differ`` 51 (HOLD); no test rolls back after a
       failed state vote
     - partial (state-vote trigger)
     - ``cp_trigger_rollback`` (each source)
   * - RB-2
     - An unrecoverable or output-committed epoch raises the full-reset request instead.
     - ``three_differ_committed`` 52, ``log_flush_unrecoverable`` 282
     - pass
     - ``cp_rollback_refused``
   * - RB-3
     - Drain step, with the full-reset request after 4,096 cycles. State-port answers still owed
       are not waited for.
     - ``replay_log_ce`` 241 (drain ends); ``rollback_drain_timeout`` 247 (a device read held at
       the egress port by the fabric, full-reset request after 4,096 cycles of drain);
       ``flush_hold_rollback_dmr`` 631, ``flush_hold_rollback_tmr`` 632 and
       ``flush_refused_rollback`` 633 (FLUSH answers owed); step-time check; sequencer checker
       (``engine_idle_in_drain``, ``stale_answer_while_idle``, ``slot_answered_before_start``)
     - pass
     - ``cp_drain_timeout``
   * - RB-4
     - Reset step: ``LANE_RESET_LEN`` cycles (16 from reset) in every active lane.
     - sequencer checker; ``replay_log_ce`` 241
     - pass
     - none
   * - RB-5
     - Replay newest first, memory equal to its image at the last commit, correctable entry
       errors corrected.
     - ``replay_log_ce`` 241; image compare; undo ``undo_replay_order``,
       ``undo_correctable_entry``
     - pass
     - ``cp_replay_ce``
   * - RB-6
     - An uncorrectable entry posts ``REPLAY_ERROR``, stops the replay and raises the full-reset
       request.
     - undo ``undo_uncorrectable_entry``, ``undo_uncorrectable_address``; ``replay_log_ue`` 242
     - pass
     - ``cp_replay_ue``
   * - RB-7
     - Load step: the committed slot is written into every active lane. An uncorrectable slot word
       raises the full-reset request.
     - ``replay_log_ce`` 241 (lockstep after the load); ``rollback_slot_ue`` 246 (two bits flipped
       in one codeword of the committed slot, full-reset request in the load step)
     - pass
     - ``cp_slot_ue``
   * - RB-8
     - Discard: uncommitted held writes dropped, epoch flags cleared, interrupts delivered since
       the commit set pending again.
     - hold ``discard`` 5; ``dr11_rollback_draining`` 274; ``rollback_irq_replay`` 245 (an edge
       delivered before a software rollback arrives again at R + 1 in every lane, and the
       reference model expects it)
     - pass
     - ``cp_irq_replayed``
   * - RB-9
     - Restart as in the checkpoint, ``ROLLBACK`` posted.
     - ``replay_log_ce`` 241 (``CNT_ROLLBACK``)
     - pass
     - none
   * - RB-10
     - A lane that does not halt after the reset step or answer a load WRITE is left out, and the
       other two run in DMR mode until it rejoins at the next checkpoint. Fewer than two lanes, or
       a replay longer than 4,096 cycles, raise the full-reset request.
     - ``rollback_lane_lost`` 250 to 2250 (lane 1 silent in the load step of a software
       rollback, so lanes 0 and 2 restart in DMR mode and lane 1 rejoins at the next
       checkpoint); ``rollback_lost_no_halt`` 807, 1807, 2807 (lane 1 or 2 does not report halted after
       the reset step, is left out, and a CTRL write that would leave one lane of the vote is
       refused); ``rollback_lost_held_write`` 806 (a device write of the DMR pair is held until the
       commit of the checkpoint at which lane 1 rejoins, then leaves once with egress ID bit 4);
       ``rollback_lost_strike_r1`` to ``_r3`` 803 to 805, 1803 to 1805 (lane 0 or 2 has none, one
       or two episodes in TMR before the rollback, and after it its heartbeat differs from the
       other lane's or it misses the halt step of a checkpoint, which opens an episode at rung 1,
       2 or 3 and raises the full-reset request with no retirement); watchdog ``left_out_retire`` and
       ``left_out_rung1`` (the left-out lane's strike on the TMR ladder, a strike on a voting lane
       raises the full-reset request); ``rollback_two_lanes_lost`` 298 to 2298 (lanes 1
       and 2 silent, full-reset request); ``rollback_dmr_lane_lost`` 299 to 2299 (lane 2 retired
       and lane 1 silent, full-reset request); ``rollback_lost_rejoin`` 251 (checkpoint timer off
       and no ``SEQ_CMD``, lane 1 must rejoin within 8,000 cycles of the restart; fails, since no
       checkpoint comes).
       No test lets the replay run past 4,096 cycles
     - partial (the long replay is not covered)
     - ``cp_rollback_lane_lost``
   * - RB-11
     - The restart waits until the SRAM controller is idle, and requests that arrive during a
       rollback are dropped.
     - ``seqreq_rollback`` 802 (``SEQ_CMD.ROLLBACK`` in every step of a rollback);
       ``seqreq_checkpoint`` 801 (``SEQ_CMD.CHECKPOINT`` in every step of a rollback is taken
       after the restart); ``seqreq_ladder_rollback_r2`` 814 (lane 2 misses a load WRITE of a
       software rollback at rung 2, the rollback drops its lane-reset request, and lane 2 stays
       out until the next checkpoint); ``rollback_restart_command`` 252, 253
       (``SEQ_CMD.ROLLBACK`` with its access phase in the cycle before a rollback's restart or in
       the restart cycle is dropped); ``ckpt_slot_retry_twice`` 115 (``SEQ_CMD.ROLLBACK`` written
       in the halt step of a checkpoint that turns into a rollback is dropped). The watchdog
       cannot ask for a resync in the drain, replay or load step, see Coverage
     - pass
     - ``cp_request_during_rollback``, ``cp_command_during_rollback``
   * - RB-12
     - A restart that waits more than 65,536 cycles for committed held writes raises the
       full-reset request.
     - ``restart_wait_timeout`` 270 (lane 0 enabled again in DMR, the fabric holding back the B
       responses of the committed held writes)
     - pass
     - ``cp_restart_wait_timeout``
   * - RB-13
     - The full-reset request: ``sup_fault_o`` 10, ``STATUS.FULL_RESET``, every lane halted, and
       ``FULL_RESET`` posted.
     - ``three_differ_committed`` 52, ``replay_log_ue`` 242, ``log_flush_unrecoverable`` 282
     - pass
     - ``cp_fault_rail_request``
   * - RB-14
     - ``LAST_RECOVERY`` counts from halt to restart, and from the end of the reset for the
       boot sequence.
     - ``seq_registers`` 311 (checkpoint and rollback); boot case not covered
     - partial (boot case)
     - none
   * - RB-15
     - Under HOLD the halt step of a rollback ends in the first cycle in which halted flags can be
       trusted and HOLD is high, with no missed step, and the drain step waits for the queues that
       HOLD left full.
     - step-time check; ``hold_full_w_queues`` 601 to 603 and ``three_differ`` 51 (halt steps of
       10 cycles, drain steps of 474 to 1,579 cycles that follow the time the SRAM queue is held);
       ``hold_late_in_halt`` 611 to 613 (a software rollback halts the lanes behind a held SRAM
       W queue, and three different copies of a W beat raise HOLD 142 to 431 cycles into the
       halt step, which ends within two cycles of HOLD; not rerun since that bound was set)
     - pass
     - none

Undo log
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - UL-1
     - Every lane write into the lane area logs the whole old row, corrected, and a row written
       again in one epoch is logged again.
     - hand-off check in every SRAM test; ``log_high_water`` 281; ``seq_registers`` 311 reads two
       entries for one row
     - pass
     - ``cp_row_logged_twice``
   * - UL-2
     - Beats of one burst within one row make one entry, and a WRAP burst that comes back to a row
       makes a second.
     - SRAM ``random_traffic`` (reference groups beats by row)
     - pass
     - ``cp_wrap_reenters_row``
   * - UL-3
     - A row that a burst reaches only with zero strobes gets no entry.
     - SRAM ``zero_strobe_row`` (24 bursts, INCR over three rows and WRAP over two, each with
       every beat of one row at zero strobes); the SRAM reference refuses a hand-off of such a
       row in every SRAM test
     - pass
     - ``cp_zero_strobe_row``
   * - UL-4
     - Checkpoint words, event records, correction and patrol write-backs and replay rows are
       never logged.
     - SRAM ``handoff_sources``
     - pass
     - none
   * - UL-5
     - A full log logs nothing more, makes the epoch unrecoverable and posts ``LOG_OVERFLOW`` once
       with the row's byte offset. Lane writes never stall for log space.
     - undo ``undo_overflow``; ``log_flush_unrecoverable`` 282
     - pass
     - ``cp_log_overflow``
   * - UL-6
     - The old row is handed over in the cycle its row write issues, one per cycle, and the write
       waits while the log is not ready.
     - SRAM ``handoff_pair``, ``handoff_stall``; hand-off timing check in every SRAM test. The
       wait is reached only in the SRAM bench, whose log model stalls. The undo log takes every
       hand-off, because a low ready would stall the bank pipeline, and its checker asserts ready
       in every cycle out of reset, so no top-level run can show a refused hand-off and that case
       has no cover point
     - pass
     - ``cp_handoff_two_banks``
   * - UL-7
     - A replay row is taken only when no lane write waits in the controller.
     - SRAM ``replay_order``. The case has no cover point, because in the block the drain step
       waits for an idle SRAM controller and the lanes are halted and reset before the replay, so
       no lane write can wait beside a replay row, and the SRAM bench binds no cover points
     - pass
     - none
   * - UL-8
     - The row address is kept under six check bits of its own.
     - undo ``undo_correctable_entry``, ``undo_uncorrectable_address``
     - pass
     - none
   * - UL-9
     - A full log replays in at most 520 cycles through the one-row replay slot.
     - undo ``undo_full_replay`` (517 cycles), ``undo_replay_backpressure``
     - pass
     - none
   * - UL-10
     - An uncorrectable entry stops the replay. Newer rows are written and no older row is.
     - undo ``undo_uncorrectable_entry``; ``replay_log_ue`` 242
     - pass
     - ``cp_replay_ue``
   * - UL-11
     - A finished replay leaves the log empty, and only a commit clears the epoch flags.
     - undo ``undo_full_replay``, ``undo_empty_replay``; undo-log checker
     - pass
     - none
   * - UL-12
     - A row logged in the cycle of a commit is the first entry of the new epoch, and an output
       commit in that cycle belongs to the new epoch.
     - undo ``undo_commit``, ``undo_output_commit``
     - pass
     - none
   * - UL-13
     - A row handed over while a replay runs is treated as a row that finds the log full.
     - not covered. The case cannot occur in the block, because the lanes are halted and reset
       before the replay (Undo log, case table), so it has no cover point, and the undo bench
       does not drive it
     - not covered
     - none
   * - UL-14
     - ``REPLAY_ERROR`` carries the offset of the lowest failing codeword and its syndrome, or 0
       for a marked codeword, or the address code's syndrome for a bad address.
     - undo ``undo_uncorrectable_entry``, ``undo_uncorrectable_address``, ``undo_marked_upset``
     - pass
     - none
   * - UL-15
     - An old row that holds an uncorrectable codeword is logged as read with the syndrome class
       of each codeword, and the replay writes it back unchanged without an error.
     - SRAM ``handoff_ue`` and the hand-off check of every SRAM test; undo
       ``undo_marked_codeword``; SRAM and undo-log checkers; ``replay_marked_ue`` 243, a known
       issue, in which the rows come back bit for bit but the controller posts ``QUEUE_UE`` 6 and
       raises the full-reset request for the replayed marked codewords
     - partial (the top-level rollback is a known issue)
     - ``cp_log_old_ue``
   * - UL-16
     - Events of one cycle leave one per cycle in the order ``REPLAY_ERROR``, ``LOG_OVERFLOW``,
       ``OUTPUT_COMMIT``.
     - undo ``undo_output_commit`` (overflow with output commit); ``log_overflow_commit`` 283
       (three epochs, each with a full log, one more row write and, after a delay of 6 to 8, the
       first device write, so the two records leave close together). At the top level a
       ``REPLAY_ERROR`` stops the replay while the lanes are halted, so no other undo-log event can
       come with it there
     - partial (``REPLAY_ERROR`` with another event)
     - ``cp_log_events_same_cycle``
   * - UL-17
     - In TMR mode the first device AW of an epoch posts ``OUTPUT_COMMIT`` with address 0, once.
     - undo ``undo_output_commit``; ``seq_registers`` 311
     - pass
     - ``cp_output_commit``
   * - UL-18
     - A reset in mid-replay empties the log.
     - undo ``undo_reset_mid_replay``; ``reset_sup_replay`` 294
     - pass
     - none
   * - UL-19
     - A marked codeword whose syndrome is no longer of its class stops the replay, two log
       upsets that make a valid or a correctable codeword included.
     - undo ``undo_marked_upset``; ``replay_marked_upset`` 244 (one log upset, known issue for the
       ``QUEUE_UE`` 6 of the newer marked row)
     - pass
     - none
   * - UL-20
     - One upset of the mark of a clean codeword leaves the replay unchanged.
     - undo ``undo_marked_codeword``, ``undo_inject_entry``
     - pass
     - none
   * - UL-21
     - One copy of the SRAM stage-4 mark register or of the replay's mark-error register is
       outvoted.
     - SRAM ``mark_upsets``; undo ``undo_mark_error_upset``
     - pass
     - none

DMR hold buffer and the order on the egress port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - HB-1
     - With one lane retired, device writes are held, 16 writes and 64 beats. The posted OKAY
       comes when the last beat is placed, and a write keeps its slot until its B returns.
     - hold ``dmr_hold`` 3, ``dmr_random`` 12 to 16; ``dr13_posted_okay`` 275
     - pass
     - ``cp_hold_16_writes``, ``cp_hold_64_beats``
   * - HB-2
     - In TMR mode every device beat passes the buffer in the cycle it arrives.
     - hold ``tmr_pass`` 1 and 2; egress latency in every top-level run
     - pass
     - none
   * - HB-3
     - Device reads are not held, so a read can return data older than a held write.
     - ``dr13_posted_okay`` 275
     - pass
     - ``cp_read_passes_held``
   * - HB-4
     - Commit marks held writes committed, and they leave in order with ID bit 4 while the next
       epoch runs. Their B is taken by the buffer, and a B other than OKAY posts
       ``HELD_B_ERROR``.
     - hold ``commit_drain`` 4, ``b_error`` 9
     - pass
     - ``cp_held_b_error``
   * - HB-5
     - A rollback discards uncommitted writes only, after its drain.
     - hold ``discard`` 5; ``dr11_rollback_draining`` 274
     - pass
     - ``cp_discard_with_committed``
   * - HB-6
     - Held beats are corrected on the way out, and an uncorrectable beat leaves with null
       strobes.
     - hold ``ram_upset`` 11 (one flip in each of 8 stored beats), ``ram_ue`` 46 (two flipped data
       bits in one stored beat, which leaves with null strobes and the right ``WLAST``)
     - pass
     - ``cp_held_beat_ue``
   * - HB-7
     - A buffer full of uncommitted writes releases its oldest early, one at a time, each after
       the B of the one before. The epoch becomes output-committed.
     - hold ``early_full_writes`` 6, ``early_full_beats`` 7; ``held_write_after_retire`` 261,
       ``supervisor_reset_keeps_held`` 264; ``early_release_beats`` 267 (five 16-beat writes in
       DMR, the oldest held write leaves before any commit)
     - pass
     - ``cp_early_release_slots``, ``cp_early_release_beats``
   * - HB-8
     - A write of more than 64 beats waits for every older held write and goes out directly,
       without ID bit 4.
     - hold ``long_write`` 10; ``long_write_dmr`` 266 (an 80-beat write at the top level leaves
       without ID bit 4)
     - pass
     - ``cp_long_write``
   * - HB-9
     - A posted OKAY waits while an older device write of its ID, released before the
       retirement, waits for its B.
     - hold ``retire_mid_burst`` 18 and 19; ``posted_okay_waits`` 278 (a direct write of ID 5
       keeps its B through the retirement of lane 2, and the voting lanes see no B of ID 5 until
       it is let go, then both)
     - pass
     - ``cp_posted_okay_waits``
   * - HB-10
     - Device reads pass held writes. Held writes leave in placement order, each AW ahead of its
       W beats on the port, and the next AW may go before the last W beats of the one ahead.
     - hold ``commit_drain`` 4, ``dmr_random`` 12 to 16; ``dr13_posted_okay`` 275 (reads);
       ``a_held_w_after_aw`` in every run, reached with the AW channel stalled by hold
       ``dmr_random`` 13 and 16 and by ``evlog_held_b_error`` 542
     - pass
     - ``cp_held_aw_ahead_of_w``
   * - HB-11
     - A held write leaves only when no direct device write waits for its B, and in TMR a direct
       write passes only when no committed or released held write waits.
     - hold ``retire_mid_burst`` 18 and 19, ``tmr_after_commit`` 20; ``held_write_after_retire``
       261. The TMR half is reached in the hold bench only. At the top level every restart into
       TMR mode, the one after a supervisor reset included, waits until every committed or
       released held write is answered (see CK-18), so no direct write meets one, and the plan
       names no cover point for it.
     - pass
     - ``cp_held_waits_direct_b``
   * - HB-12
     - A supervisor reset discards uncommitted held writes and their owed OKAYs. Committed writes
       and their drain are reset only by ``rst_ni``, a cut held write keeps sending its beats,
       and its B is taken without ``RSP_DROPPED`` or ``STRAY_RSP``.
     - hold ``sup_reset`` 8, ``sup_reset_tmr`` 17; ``supervisor_reset_keeps_held`` 264
     - pass
     - ``cp_sup_reset_cuts_held``

Where recovery meets traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - case
     - covered by
     - status
     - cover points
   * - RT-1
     - Interrupt edge while halt is on its way to the lanes.
     - ``irq_checkpoint_skew`` 251 to 253
     - pass
     - ``cp_irq_d_equals_h``
   * - RT-2
     - Interrupt delivered, then a rollback: delivered again at R + 1.
     - ``rollback_irq_replay`` 245
     - pass
     - ``cp_irq_replayed``
   * - RT-3
     - Resync request during a sequence.
     - ``seqreq_strike`` 809 (the watchdog's request in the first cycles of a checkpoint is taken
       after the restart or with the checkpoint; a ``STATE_ODD`` strike in the state step at rung 1
       asks for none, at rung 2 resets the lane within the checkpoint and at rung 3 retires it)
     - pass
     - ``cp_request_during_sequence``
   * - RT-4
     - Rollback request during a checkpoint.
     - ``rollback_in_checkpoint`` 265 (software rollback written in the halt step; the checkpoint
       reaches its state step first and one rollback is counted)
     - pass
     - ``cp_rollback_in_checkpoint``
   * - RT-5
     - Two logged writes to one row in one epoch replay with the older old row last.
     - undo ``undo_replay_order`` (repeated addresses); ``seq_registers`` 311
     - pass
     - ``cp_row_logged_twice``

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RS-1
     - ``rst_ni`` resets every register, raises reset and halt in every lane and starts the fill.
     - ``reset_por_mid`` 71, ``reset_por_flush`` 291 to 293
     - pass
     - none
   * - RS-2
     - A supervisor request is honored after 4 consecutive synchronized cycles and lasts while
       the request stays high.
     - ``reset_sup_mid`` 72 and the other supervisor tests (12-cycle requests);
       ``reg_write_corners`` 78 (a 3-cycle request resets nothing, a 4-cycle request is honored);
       the length of the reset is not covered
     - partial (length)
     - ``cp_sup_pulse_3``, ``cp_sup_pulse_4``
   * - RS-3
     - A supervisor reset keeps ``RESET_CAUSE`` and the SRAM contents.
     - ``reset_sup_mid`` 72, ``reset_sup_after_por`` 76; SRAM ``fill_reset``
     - pass
     - none
   * - RS-4
     - Every beat voted into the egress port is kept and stays presented until accepted.
     - ``reset_sup_awstall`` 75; egress checker (port stability through every reset but
       ``rst_ni``)
     - pass
     - ``cp_sup_reset_aw_stalled``
   * - RS-5
     - The egress port keeps its owed counts, finishes a cut burst with null strobes and drops owed
       responses with ``RSP_DROPPED``, and a response with nothing open posts ``STRAY_RSP``.
     - ``reset_sup_burst`` 73, ``reset_sup_read`` 74, ``reset_sup_stray`` 77
     - pass
     - ``cp_sup_reset_mid_burst``, ``cp_sup_reset_reads_open``
   * - RS-6
     - Voted beats in the device queues are dropped, and no W beat of a device burst passes
       toward the port before its AW.
     - router and egress checkers during the supervisor tests; ``reset_sup_queue_full`` 79 (AR
       frozen until the device AR queue holds 8 voted reads, then a supervisor reset, and every
       egress beat after it matches the model)
     - partial (the W order only by the checkers)
     - ``cp_sup_reset_queue_full``
   * - RS-7
     - The reset synchronizers and the filter are held in three copies, so one upset flop resets
       nothing.
     - ``reset_sync_upset`` 111 (``rst_ni`` synchronizer); ``sup_filter_upset`` 117 (one filter
       copy set to its honoring count with the request low, and no reset follows). A copy that
       loses its count while a request is honored is not tested. The port gate, voted on its
       own from the same copies, equals the system reset in every cycle (reset-control checker
       in every run, and the reset bench's pin skew and filter tests)
     - partial (filter copy cleared during a request)
     - ``cp_sup_filter_upset``
   * - RS-8
     - In reset no port takes a transfer, and an access in the first cycle after a reset is
       served normally.
     - ``evlog_reset_por`` 441 to 443, ``evlog_reset_sup`` 451 to 453, ``evlog_time_pair`` 455 to
       457 (``TIME_HI`` and ``TIME_LO`` as the first access), ``ladder_reset_por``
       712, 1712, 2712 and ``ladder_reset_sup`` 713, 1713, 2713 (an APB read with its setup phase
       in the first cycle after the reset, which the fall of lane 0's reset confirms, completes in
       the next cycle; after ``rst_ni``, ``m_rready_o`` is low in the last reset cycle and high in
       the first one after); ``reset_por_mid`` 71, ``reset_por_flush`` 291 to 293,
       ``reset_sup_stray`` 77; ``stray_at_reset_end`` 406 (a stray B timed to reach the egress
       port in the first cycle after a supervisor reset is taken there); APB checker; SRAM
       ``fill_reset``, ``supervisor_mid_traffic``
     - pass
     - ``cp_access_first_cycle`` (per reset and port)
   * - RS-9
     - Reset and halt rise in the same absolute cycle in every lane, and reset falls 16 cycles
       after the reset at one lane-relative cycle.
     - lanetime and sequencer checkers at every boot
     - pass
     - none
   * - RS-10
     - Clearing an enable bit retires the lane at once, and the skew holds until the restart. A
       write leaving fewer than two lanes is ignored with PSLVERR, and a set bit acts at the next
       restart. A lane retired in a sequence gets no further state-port request.
     - voter bench DMR run (mask and reset at once); ``retire_lane`` 81 (skew, PSLVERR),
       ``dmr_to_tmr_drain`` 262 (re-enable); ``evlog_dmr_rsp_low`` 511 to 513 (retirement in the
       state step, recovery check and replicator checker)
     - pass
     - ``cp_retire_mid_burst``, ``cp_ctrl_one_lane``
   * - RS-11
     - During the supervisor-reset drain a response is judged per ID. A response for an ID with
       nothing open posts ``STRAY_RSP`` while another ID is still owed, and the drain lasts until
       every owed response is back.
     - ``stray_per_id`` 404 (ID 1 owed a B, a B for ID 3 arrives; counters, ``LAST_EVENT_INFO``
       for the stray B, the ``RSP_DROPPED`` record of the owed B in the ring, and the egress port
       are checked); ``stray_at_reset_end`` 406 (two stray B responses for ID 3 while ID 1 is
       owed, the second in the first cycle after a second supervisor reset, both recorded in the
       ring)
     - pass
     - ``cp_sup_reset_stray_other_id``
   * - RS-12
     - The reset control's correction flag reports a filter copy that disagrees once the request
       copies have agreed for 4 cycles out of reset, and never a pin edge that the synchronizer
       copies take one cycle apart.
     - reset ``pin_skew_001`` to ``pin_skew_110`` (each edge of ``rst_ni`` and
       ``sup_reset_req_i`` with one or two copies a cycle late, the flag low in every cycle);
       reset ``filter_set_0`` to ``filter_set_2`` and ``filter_clear_0`` to ``filter_clear_2``
       (one filter copy set to its honoring count or cleared during a request, the flag rises and
       the reset is unchanged); reset-control checker in every run
     - pass
     - ``cp_filter_skew_masked``

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RG-1
     - Two-cycle transfers with ``pready_o`` high in every access phase outside reset.
     - APB and register-file checkers in every run
     - pass
     - none
   * - RG-2
     - An unmapped offset returns zero with PSLVERR.
     - ``evlog_inject_refusals`` 461 (nine unmapped offsets, read and written)
     - pass
     - ``cp_apb_unmapped``
   * - RG-3
     - A write to a read-only register answers PSLVERR and changes nothing, and byte strobes are
       honored.
     - ``evlog_inject_refusals`` 461 (every read-only register written with its inverted value);
       ``reg_write_corners`` 78 (``SCRUB_INTERVAL`` written with one byte strobe at a time and with
       none)
     - pass
     - ``cp_apb_ro_write``, ``cp_apb_partial_strobe``
   * - RG-4
     - Reset values and the ``ID`` register.
     - ``ID`` read after every boot; ``CKPT_INTERVAL``, ``LOG_HIGH_WATER`` and ``SEQ_CMD`` in
       ``seq_registers`` 311; the others are not read before a write
     - partial
     - none
   * - RG-5
     - ``SCRUB_INTERVAL`` below 64 reads back 64, and ``LOG_HIGH_WATER`` above 256 reads back 256.
     - ``log_high_water`` 281; SRAM ``patrol_share`` (interval 8 acts as 64, at the unit port);
       ``reg_write_corners`` 78 (8 reads back 64)
     - pass
     - ``cp_scrub_floor``
   * - RG-6
     - ``STATUS`` fields: vote mask, skew, HOLD, running, SRAM_READY, full-reset request, DMR.
     - every boot (mask, skew, running, SRAM_READY); HOLD in ``three_differ`` 51 and 52; full-reset
       request in the full-reset tests; DMR in ``retire_lane`` 81 and after the restart of a
       rollback that lost a lane in ``rollback_lane_lost`` 250, and DMR low with a lane left out
       inside the boot checkpoint in ``boot_missed_step`` 321 to 323
     - pass
     - none
   * - RG-7
     - ``RESET_CAUSE`` bits and their clear.
     - ``reset_por_mid`` 71, ``reset_sup_mid`` 72, ``reset_sup_after_por`` 76; the W1C clear is
       not covered
     - partial (W1C)
     - none
   * - RG-8
     - ``IRQ_STATUS`` bits set by their events, W1C, and ``irq_error_o`` as their level with
       ``IRQ_ENABLE`` or the full-reset request.
     - bits 0 to 3 and 6 to 10, the clear and ``irq_error_o`` in passing tests; bits 4 and 5 not
       covered
     - partial (bits 4 and 5)
     - ``cp_irq_status_bit`` (each bit set)
   * - RG-9
     - Counters count their events, saturate at 2^32 - 1 and clear on any write. Events of one
       cycle all count.
     - odd-lane, TMR, dropped-response, SRAM and recovery counters in passing tests; saturation
       and same-cycle events not covered; the clear in ``seq_registers`` 311
     - partial
     - ``cp_counter_saturate``, ``cp_events_same_cycle``
   * - RG-10
     - ``LAST_EVENT_*`` keeps the first source in the stated order, with type, lane, syndrome and
       address.
     - ``sram_correct_on_read`` 101 (type and syndrome); priority and address not covered
     - partial
     - ``cp_last_event_two_sources``
   * - RG-11
     - ``SEQ_STATUS`` phase, slot, flags, log entries and held writes.
     - ``boot_checkpoint`` 301 to 303 (run phase, flags); ``log_high_water`` 281 (entries);
       ``seq_registers`` 311 (phases, slot, output-committed flag); ``log_flush_unrecoverable`` 282
       (unrecoverable flag); ``dr13_posted_okay`` 275 (held writes)
     - pass
     - ``cp_phase_seen`` (each phase read while busy)
   * - RG-12
     - Configuration and counters are held in three copies with self-voting refresh.
     - ``tmr_copy_upset`` 112 upsets the voter and egress copies, not the register file
     - not covered
     - ``cp_regfile_copy_upset``
   * - RG-13
     - An upset of one TMR copy in the response merge is counted in ``CNT_TMR_CORRECTED``.
     - ``merge_copy_upset`` 413 (one copy of the R issue register, then one of the B issue
       register)
     - pass
     - none
   * - RG-14
     - An upset of one copy of a device queue's empty flag, pointers or count changes no beat
       and is counted in ``CNT_TMR_CORRECTED`` with a ``TMR_CORRECTED`` record for the router.
     - ``device_queue_upset`` 115, 1115 and 2115 (four upsets a run, each while the egress holds
       the queue's channel)
     - pass
     - none

Event log and error injection
-----------------------------

The event-log tests tell the reference model what they did or saw at the ports: the injections
they armed, the lane handshakes they watched, the sequences seen at the lane ports and the ring
reads they made, each with the cycles in which its event can have been posted. Where the
specification gives the cycle, the model takes it exactly: ``INJECTION`` in the cycle after the
firing, a TMR injection firing in the cycle after its arming write, and ``WDT_TIMEOUT`` at
h + ``WDT_TIMEOUT`` + 2. The model applies the rank order, the two-a-cycle and queue-room rules,
the closed record port during the fill, and the ring size, and predicts the ring in order
together with ``RING_HEAD``, ``RING_WRAPS`` and ``RING_DROPS``. Every record read back must be
the model's next record in code, lane and, where the specification gives them, address and
syndrome, and its timestamp must be ``TIME`` of a cycle in which the event can have been posted.
``TIME`` is counted from the first cycle after the power-on reset, which the tests take from the
fall of lane 0's reset 16 cycles later. The record port's latency is not specified, so the model
assumes that a record at the head of the queue leaves within 64 cycles, and an event whose fate
depends on it stays open until ``RING_DROPS`` shows that nothing was dropped. Where the
specification does not give an address or syndrome
(``CHECKPOINT``, ``RESYNC``, ``ROLLBACK``, ``FULL_RESET``, ``STATE_ODD``, ``NO_MAJORITY``,
``WDT_TIMEOUT``), only code, lane and time are checked. The address of an SRAM error is taken as
the codeword's or the row's byte offset or window address, and one or two events are taken for
the two word reads of one ring record. An ``MBU`` may name either upset codeword, and a row with
two correctable codewords may also post ``PATROL_CE`` for them. The statuses of this section
come from a run of the ``evlog_`` tests alone on the top-level build without coverage counters,
not from a full top-level run.

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - EL-1
     - Record i is the codeword at SRAM size - 8 KiB + 16 i with timestamp, code, lane, address
       and syndrome in their fields, and ``RING_BASE`` gives the offset.
     - every ``evlog_`` test; ``evlog_selftest`` 401 to 403 matches every record of the run
     - pass
     - none
   * - EL-2
     - A record for every event type.
     - ``ODD_LANE``, ``SRAM_CE``, ``SRAM_UE``, ``CHECKPOINT``, ``RESYNC``, ``ROLLBACK``,
       ``TMR_CORRECTED`` and ``INJECTION`` in ``evlog_selftest`` 401 to 403; ``STATE_ODD``,
       ``NO_MAJORITY``, ``OUTPUT_COMMIT``, ``REPLAY_ERROR`` and ``FULL_RESET`` in
       ``evlog_event_types`` 471 to 473; ``PATROL_CE``, ``PATROL_UE`` and ``MBU`` in
       ``evlog_patrol`` 481 to 483; ``RSP_DROPPED`` and ``STRAY_RSP`` in ``evlog_dropped_rsp``
       491 to 493; ``LANE_RSP_LOW`` and ``DMR_MISMATCH`` in ``evlog_dmr_rsp_low`` 511 to 513;
       ``LANE_RESET`` in ``evlog_lane_reset`` 521 to 523; ``LOG_OVERFLOW`` in
       ``evlog_log_overflow`` 531; ``HELD_B_ERROR`` in ``evlog_held_b_error`` 541 to 543;
       ``STRIKE`` with its cause at rung 1 in ``evlog_selftest`` 401 to 403 (odd vote),
       ``evlog_event_types`` 471 to 473 (``STATE_ODD``), ``evlog_lane_reset`` 521 to 523
       (missed step) and ``evlog_dmr_rsp_low`` 511 to 513 (RSP_LOW);
       ``LANE_RETIRED`` after a software retirement in
       ``evlog_held_b_error`` 541 to 543; ``WDT_TIMEOUT`` in ``evlog_wdt_timeout`` 551 to 553
       (every heartbeat frozen at one lane-relative cycle, the record with lane 0 and the
       timestamp of h + ``WDT_TIMEOUT`` + 2, followed by ``ROLLBACK``)
     - pass
     - ``cp_record_code`` (each code written)
   * - EL-3
     - ``TIME`` is 0 after the power-on reset and steps every cycle. A ``TIME_LO`` read keeps the
       high half for ``TIME_HI``, through a supervisor reset between the reads, and ``rst_ni``
       between them makes ``TIME_HI`` read 0.
     - every ``evlog_`` test reads ``TIME`` against the cycle count; ``evlog_time_pair`` 455 to
       457 moves ``TIME`` to a few cycles before a carry into the high half and reads pairs in
       mid-traffic with a supervisor reset between the reads (``TIME_HI`` in the first cycle
       after it, and 20 to 60 cycles after resets of 4 to 23 cycles), ``TIME_LO`` in the first
       cycle after a supervisor reset, and ``rst_ni`` between the reads
     - pass
     - none
   * - EL-4
     - Ring order is posting order, and events of one cycle share a timestamp.
     - timestamps never decrease in ring order in every ``evlog_`` test, and strictly increase
       where every event has its own cycle (``evlog_ring_wrap`` 411 to 413, ``evlog_drop_burst``
       421 to 423, ``evlog_reset_por`` 441 to 443); same-cycle events not covered
     - partial (same cycle)
     - ``cp_events_same_cycle``
   * - EL-5
     - ``RING_HEAD`` steps after each record and wraps from 511 to 0, ``RING_WRAPS`` counts the
       wraps, and the record at ``RING_HEAD`` is then the oldest.
     - ``evlog_ring_wrap`` 411 to 413 (541 to 579 records, all 512 read oldest first, the
       overwritten ones absent); saturation not covered
     - partial (saturation)
     - ``cp_ring_wrap``
   * - EL-6
     - The queue holds 8 records, every other staged event is dropped and counted in
       ``RING_DROPS``, and the controller takes no record before its power-on fill ends.
     - ``evlog_drop_burst`` 421 to 423 (12 to 19 injections during the fill: exactly the first 8
       records reach the ring, ``RING_DROPS`` is the rest and the counters count all);
       ``evlog_dropped_rsp`` 491 to 493 (64 dropped R beats on consecutive cycles: 28 to 31
       records reach the ring and ``RING_DROPS`` counts the rest, because the ring takes fewer
       than one record a cycle); more than two events in one cycle not covered
     - partial (more than two in one cycle)
     - ``cp_queue_full``, ``cp_drop_same_cycle``
   * - EL-7
     - ``RING_READ`` starts a read, ``RING_READ_STATUS`` shows busy, uncorrectable and valid,
       ``RING_DATA0..3`` hold the record, and a write while busy answers PSLVERR.
     - ``evlog_inject_refusals`` 461 (second read while busy); every ring read of the
       ``evlog_`` tests
     - pass
     - ``cp_ring_read_busy``
   * - EL-8
     - A ring read corrects a single-bit error, writes the row back and posts ``SRAM_CE``, and an
       uncorrectable record sets the flag and posts ``SRAM_UE``.
     - ``evlog_ring_upset`` 431 to 433 (bit flipped in the bank model, data as before, bit
       written back, no second correction); ``evlog_selftest`` 401 to 403 (one and two injected
       bits)
     - pass
     - none
   * - EL-9
     - ``TIME``, ``RING_HEAD``, ``RING_WRAPS`` and ``RING_DROPS`` are reset only by ``rst_ni``. Either
       reset discards staged and queued records without counting them, and an access in the
       first cycle after the reset is served.
     - ``evlog_reset_por`` 441 to 443 and ``evlog_reset_sup`` 451 to 453 (reset 0 to 11 cycles
       after the last injection, the ``RING_HEAD`` read presented in the first cycle after it and
       completing in the next, ``TIME_LO`` read after it, older records kept through the
       supervisor reset, every index below ``RING_HEAD`` holding a predicted record and
       ``RING_DROPS`` within the model's bounds)
     - pass
     - ``cp_reset_with_records``
   * - EL-9a
     - A record handed to the SRAM controller before a supervisor reset is either written or
       counted in ``RING_DROPS``. A lost record steps ``RING_HEAD`` back, and ``RING_WRAPS`` where
       it crosses the wrap unless a wrap step found it saturated.
     - ``evlog_sup_reset_sweep`` 458, 1458, 2458 (one supervisor reset per point, first reset cycle
       1 to 49 cycles and 155 cycles after a TMR injection's arming write; at each point the fates
       of ``INJECTION`` and ``TMR_CORRECTED`` against the model, the written records at the old
       head in posting order, the next index still empty, ``RING_WRAPS`` unchanged; over the sweep
       every fate seen and in the order discarded, dropped, written); evlog ``sup_reset`` 7, 19,
       20 and ``wrap_hold`` 25 to 27 (records written 2 to 8 cycles after the handshake, resets at
       random and across the wrap below and at saturation, every counter checked each cycle);
       event log checker (records in the controller, step back of head and wrap count, drops)
     - pass
     - none
   * - EL-10
     - Injection is locked after reset, the key unlocks it, any other value locks it and cancels
       an armed injection, firing locks it, and nothing fires while it is locked.
     - ``evlog_inject_refusals`` 461; the relock after every firing in ``evlog_selftest`` 401 to
       403
     - pass
     - none
   * - EL-11
     - ``INJECT_CTRL`` refuses writes while locked or armed, kinds 6 and 7, lane 3 and invalid
       targets, and the target registers refuse writes while armed.
     - ``evlog_inject_refusals`` 461 (each case once)
     - pass
     - none
   * - EL-12
     - A beat injection flips the next handshake of the lane on the channel, which is outvoted
       (``ODD_LANE`` with the beat's address) and resynced.
     - ``evlog_selftest`` 401 to 403 (AW, W and AR with a random lane, word and mask)
     - pass
     - ``cp_inject_beat`` (per channel)
   * - EL-13
     - An SRAM injection flips one or two bits of the next row write to its row.
     - ``evlog_selftest`` 401 to 403 (the next ring record, read back corrected or
       uncorrectable)
     - pass
     - none
   * - EL-14
     - A TMR injection flips one copy, the value is kept, one cycle is counted, ``IRQ_STATUS``
       bit 8 is set, and ``INJECTION`` and ``TMR_CORRECTED`` (unit 13) are posted.
     - ``evlog_selftest`` 401 to 403, ``evlog_ring_wrap`` 411 to 413 (about 280 injections of
       random registers, copies and bits)
     - pass
     - ``cp_inject_tmr_register``
   * - EL-15
     - An undo injection flips the next entry. One bit is corrected in the replay, two bits of a
       codeword stop it with ``REPLAY_ERROR`` and the full-reset request, which raises
       ``irq_error_o``.
     - ``evlog_selftest`` 401 to 403 (one bit, lane area against its image after the rollback);
       ``evlog_event_types`` 471 to 473 (two bits)
     - pass
     - none
   * - EL-16
     - A heartbeat injection holds the lane's heartbeat for the given cycles.
     - ``evlog_selftest`` 401 to 403 (the ``INJECTION`` record only); no test checks the held
       heartbeat as the watchdog sees it
     - partial
     - none

SECDED(137,128)
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - EC-1
     - Code positions, check bits and the overall parity bit c8.
     - C model self-test; SRAM bench against its own codec; undo bench reference code
     - pass
     - none
   * - EC-2
     - Decoder outcomes: clean, single error at the syndrome's position, position above 136
       uncorrectable, double error.
     - SRAM ``random_upsets``, ``double_bit``, ``triple_bit``; ``sram_position_ue`` 110 (three
       flips reported at position 155, refused with SLVERR)
     - pass
     - ``cp_decode_outcome`` (each outcome, c8 included)
   * - EC-3
     - The reported syndrome is {p, position}.
     - ``sram_correct_on_read`` 101
     - pass
     - none

SEFI watchdog and escalation ladder
-----------------------------------

Expected actions come from the reference model's ladder, which the tests drive with every strike
and fault they provoke and every restart they see. Every top-level run, these tests included, also
replays each ``STRIKE`` record into a second ladder model and compares the record's opened bit and
rung with it. The tests provoke odd votes by flipping an AW
address bit in one lane, stalls by holding lane heartbeats, and missed steps by holding a lane's
halted flag low. The ladder model self-test in ``cv_ref_selftest`` runs the same cases without the
design.

Strike prediction
~~~~~~~~~~~~~~~~~

In every top-level run the reference model predicts the watchdog's strikes from what it sees at
the ports, and each ``STRIKE`` record is matched against the predictions by lane and cause. A
record with no prediction of its lane and cause that holds its cycle fails the run ("design strike
with no predicted strike"), and so does a prediction with no record of its lane in its window
("predicted strike with no design strike"). Several causes in one cycle give one record with the
lowest code, so a prediction is also met by a record of its lane with a lower code in its window.
The rung and opened bit of each record still come from the second ladder model above. The model
self-test ``cv_strike_selftest`` shows the matching fail on a missing, an invented and a late
strike.

The table gives the window of each cause. Heartbeats and timeouts follow from the heartbeats at the
lane ports, re-aligned to common time as the watchdog sees them, so their cycle is exact. The
other causes are events of other units, whose posting cycle the specification does not give, so
they are matched by lane and cause within a window that covers the posting delay and the two
cycles of the strike.

.. list-table::
   :header-rows: 1

   * - cause
     - predicted from
     - window (cycles)
   * - ODD_VOTE
     - the model's vote of the beats handed over at lane-relative t
     - t + S + 1 to t + S + 17; to t + S + 65,537 when an older beat of the channel still waits,
       because the vote itself then waits
   * - HEARTBEAT
     - one lane against two that agree, or both of two lanes, in a running common cycle c
     - exactly c + 2
   * - TIMEOUT
     - the re-aligned heartbeat unchanged for ``WDT_TIMEOUT`` running cycles from h, not every
       lane at once
     - exactly h + ``WDT_TIMEOUT`` + 2, one cycle either side when the count started at a restart
   * - STEP
     - a lane that has not reported halted 4,096 cycles after the halt rose, a READ or WRITE
       unanswered for 256 cycles or a FLUSH for 32,768, as the testbench counts them
     - 16 cycles before to 64 after the testbench's count
   * - RSP_LOW
     - an R or B presented at lane-relative c with RREADY or BREADY low
     - c to c + 16
   * - STATE_ODD
     - a state word on which one of three voting lanes is outvoted, at its last answer a
     - a - 4 to a + 64

The windows are wide enough for the posting delays we see and short against the distance between
unrelated strikes of one cause on one lane. Some strikes cannot be required or refused:

- A prediction whose cycle lies within one cycle of a restart, of a halt rise or of a vote-mask
  change, or within two of the start or end of an injected heartbeat hold, may or may not be met,
  because the specification leaves the edge cycles of running time open.
- A missed step is required only in a checkpoint. In a rollback the halt step may not wait, and
  whether a lane that does not answer there is struck is not specified, so it may or may not be.
- After an upset that the model cannot follow (a beat flipped inside the block, an upset in a
  lane's own logic, READY or outbound delay, or in its inbound monitor delay, which carries the
  heartbeat and the state answers that the watchdog sees), the lane's ODD_VOTE, RSP_LOW,
  HEARTBEAT and STATE_ODD strikes are neither required nor refused until the end of the first
  recovery after it. Its timeout and step strikes stay checked.
- Predictions still open at the end of a run, and every prediction after either reset begins,
  are not judged. Strikes after the full-reset request halts the lanes are not required.
- The matching does not count. One record in a window meets every prediction of its lane and
  cause there, so two odd votes close together and one record pass.

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - WD-1
     - Three episodes on one lane inside ``RECOVERY_WINDOW`` climb resync, lane reset and resync,
       and retirement. The lane reset lasts ``LANE_RESET_LEN`` cycles (values below 4 act as 4).
       Retirement masks the lane at once, sets DMR, raises the full-reset request on
       ``sup_fault_o``, ``STATUS`` and ``irq_error_o``, and the two lanes keep running.
       ``CNT_STRIKE_LANE*``, ``CNT_RESYNC``, ``CNT_LANE_RESET``, ``CNT_RETIRED`` and
       ``WDT_STATUS`` follow each step.
     - ``ladder_climb_l0`` 701, 1701, 2701, ``ladder_climb_l1`` 702, 1702, 2702,
       ``ladder_climb_l2`` 703, 1703, 2703
     - pass
     - ``cp_rung`` (each rung on each lane)
   * - WD-2
     - A lane's rung reads in ``WDT_STATUS`` until its window runs out and 0 after, and the next
       episode is at rung 1. An episode inside the new window climbs again.
     - ``ladder_window`` 704, 1704, 2704 (window of 30,000 cycles, read 2,000 cycles either side
       of its end)
     - pass
     - ``cp_window_expired``
   * - WD-3
     - A fault that strikes in every cycle makes one episode and one recovery, and the lane stays
       at rung 1. ``CNT_STRIKE_LANE1`` counts the logged strikes too.
     - ``ladder_pc_upset`` 705, 1705, 2705 (PC and retired count of lane 1 flipped; the lane model's
       heartbeat does not follow the PC alone)
     - pass
     - ``cp_logged_strike``
   * - WD-4
     - A frozen heartbeat in one lane strikes that lane alone and resyncs it, with no
       ``WDT_TIMEOUT`` event.
     - ``ladder_heartbeat_freeze`` 706, 1706, 2706
     - pass
     - none
   * - WD-5
     - Every lane stalled at one lane-relative cycle times out in one cycle, posts
       ``WDT_TIMEOUT``, strikes no lane and rolls back. A second stall inside the rollback window
       raises the full-reset request with the lanes halted.
     - ``ladder_all_stalled`` 707, 1707, 2707, ``ladder_stall_twice`` 708, 1708, 2708
     - pass
     - ``cp_rollback_refused``
   * - WD-6
     - A DMR mismatch after a retirement by the ladder stops the lanes with the full-reset request.
     - ``ladder_dmr_mismatch`` 709, 1709, 2709
     - pass
     - none
   * - WD-7
     - Retiring lane 2 with offsets 0, 1 and 2 in mid-traffic changes the vote mask at once and the
       skew at the next restart, and every device write the lanes were told of reaches the device
       once and in order.
     - ``ladder_retire_offsets`` 710, 1710, 2710 (device profile, checkpoint after the program)
     - pass
     - none
   * - WD-8
     - A struck lane that misses the halt step of its own resync is reset within the same sequence.
     - ``ladder_missed_step`` 711, 1711, 2711
     - pass
     - none
   * - WD-9
     - ``rst_ni`` or a supervisor reset alone, with a rung-2 lane reset under way, clears every
       episode, rung, window and counter. A ``WDT_STATUS`` read presented in the first cycle after
       the reset completes in the next cycle with 0, and the next episode is at rung 1.
     - ``ladder_reset_por`` 712, 1712, 2712, ``ladder_reset_sup`` 713, 1713, 2713
     - pass
     - none
   * - WD-10
     - Strike causes other than an odd vote, a heartbeat and a missed step (TIMEOUT of one lane,
       RSP_LOW, STATE_ODD), the cause and rung fields of ``STRIKE`` records, ``LANE_RETIRED``
       records, and a rung-2 episode opened inside a checkpoint or a rollback.
     - ladder model self-test; watchdog ``timeout_lane`` (TIMEOUT of two lanes), ``ladder``
       (RSP_LOW, cause and rung of the rung-2 and rung-3 records, ``LANE_RETIRED`` after rung 3),
       ``busy`` (STATE_ODD, rung 2 during a sequence, against a behavioral sequencer); at the top
       level ``STRIKE`` records at rung 1 and ``LANE_RETIRED`` after a software retirement (see
       EL-2), and the lane and cause of every record against the model's prediction (see Strike
       prediction), among them RSP_LOW in ``evlog_rsp_low_lanes`` 514 and STEP in
       ``ladder_missed_step`` 711
     - not covered
     - none
   * - WD-11
     - With ``RECOVERY_WINDOW`` 1 the window after a restart is the cycle after it, so a strike 2
       cycles after the restart opens an episode at rung 1 and resyncs the lane again.
     - ``ladder_hold_restart`` 714, 1714, 2714 (lane 1's heartbeat held across its own resync)
     - fail (known issue: the watchdog gives rung 2 and resets the lane)
     - none

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``formal/`` and prints one line per property
with its result, then ``N passed, N failed``. It fails when a property fails, is undecided or was
not reported, and when a cover point is not reached. It is part of ``ci``. One proof,
``hold_order_wide``, runs only in ``make regress``, outside CI, and its properties run in CI at a
smaller size (see below). The runner starts at most one proof per core, the long ones first, so a
proof's time limit of 3,600 s is spent on that proof and not on waiting for the others. The
properties live in the checkers ``cv_voter_channel_sva``, ``cv_voter_hold_sva``,
``cv_egress_stage_sva``, ``cv_egress_release_sva``, ``cv_hold_release_sva``,
``cv_hold_parts_sva``, ``cv_hold_answered_sva``, ``cv_order_idle_sva`` and
``cv_rollback_rule_sva``. Each is one clocked expression, because the
Yosys front end takes no implication or sequence, so SymbiYosys and Verilator read the same text.
The voter bench binds the two voter checkers, and the hold bench binds the egress stage, egress
release and hold release checkers. The hold bench and the top-level bench bind
``cv_hold_parts_sva`` to the hold buffer, and the hold-buffer proofs read it as well. The top-level bench binds the egress release checker to the
egress, the placed-and-answered and order-idle checkers to the top level, and the rollback-rule
checker to the sequencer. Every top-level build of ``make test`` and the hold bench carry these
binds, so every run of ``make test`` checks them. The CI run of a clean clone of the current RTL (commit 287489c)
passed ``make test`` with them. A harness
drives the unit's inputs from free signals, holds reset in the first cycle and adds only the
assumptions and narrowings named below.

In the ``make formal`` of the CI run of a clean clone of the current RTL (commit 287489c), all 161
properties and cover points passed; the run times of that run are not on record. In the
``.ci/run`` rehearsal on a clean clone of commit 23530fb, whose RTL and proofs are those of commit
f2d6808, before the reset port gate, all 161 passed as well, and the longest proof took 485 s
beside two to four layouts. On the RTL of commit 627f1fe, run one proof at a time
(``scripts/formal.py --jobs 1``) beside other builds at a load average of 33 to 44, the 159 then
written passed, three of them bounded, in 1,874 s of wall time, the longest being
``egress_release`` (489 s), ``hold_release`` (425 s) and ``hold_answer`` (329 s), and
``hold_order_wide`` (``make regress``) proved its 38 properties in 2,918 s alone in the same
conditions. On the RTL before the hold buffer's re-cut it reached the 3,600 s limit undecided.
The run times in the table below come from runs on earlier RTL, none of them on the current
RTL.

The voter rule is proved with ``abc pdr`` on one channel with 4-bit payloads and a 4-deep token
queue, and on the whole voter at its shipped sizes, where it is proved for the AW, W and AR
channels. The rule binds with two or three lanes in the vote mask. With one lane the channel
passes that lane's beat by design, so the properties exclude such a mask.

The hold buffer is proved on one harness, which watches one held write chosen freely at intake.
The write is found on the device side by counting the held AWs and bursts that must leave ahead
of it, and the ring pointers are read only at intake, to tell a dropped write from a freed one,
and to catch a second AW from its slot. Two unbounded runs (k-induction, ``smtbmc`` with yices,
induction depth 3) prove the nine single-release properties.

- At the smallest sizes where held writes collide: 2 writes, 2 beats and 2 open writes, writes
  of 1 or 2 beats, 2 IDs and a 2-bit length field (``hold_order``, in ``make formal``).
- At 4 writes, 8 beats and 4 open writes, with the package's field widths and writes of 1 to
  4 beats (``hold_order_wide``, in ``make regress`` only). Its induction step took from 388 s to
  about 53 minutes in earlier CI runs, depending on the load of the machine, so it could miss
  the limit on a small or busy CI machine.

Together the properties say that every held write leaves the device side of the hold buffer
exactly once, in order, unchanged, and only once committed and wholly placed, or is dropped by a
discard or a supervisor reset only while uncommitted or not wholly placed, and that its slot is
freed only after its last beat has left. Strengthening invariants make the properties
inductive. The invariants of the RTL alone are the bench checker ``cv_hold_parts_sva``: the ring
pointers in age order (``a_ring_age_order``), the W steering queue with one held entry per write
not yet wholly placed (``a_steer_count``, ``a_steer_holds_unplaced``), and the state that the
parts keep in step, namely the same intake in the control and payload parts (``a_same_intake``),
the payload's own issue pointer (``a_issue_pointer``), the issue register equal to the payload
slot it copies (``a_issue_stage``), the output-queue credits (``a_beat_credits``) and the same
RAM-port choice (``a_same_ram_choice``). The harness adds the invariants that name its own
counts or the watched write: the first beat of every write in the ring and the beat pointers,
the counts of sent AWs, sent last beats and answered writes, the shape of the beats in flight,
and the watched write's flags and counters, down to where its compared beat sits (store, read
register or output queue). Cover runs at both sizes show a
watched write freed after its B, a watched write taken behind an older one after the ring has
wrapped, and the other cases listed below.

Before the invariants were written, ``abc pdr`` at the smallest sizes proved only
``watched_aw_once`` and ``watched_aw_in_turn``. The rest did not converge, run together for
15 minutes and one at a time for 150 seconds each. At 8 writes and 16 beats the induction step
did not finish in 10 minutes, and at the shipped 16 writes and 64 beats it did not finish in
10 minutes for the AW properties alone. The earlier bounded run at depth 14 is dropped, because
both unbounded runs cover its properties and sizes.

Every run takes its sizes from a copy of the package that the runner writes with only the named
constants changed. The harness abstracts the traffic as follows.

- Every write has the same length L, chosen at the start, and every W burst has L + 1 beats.
  Writes longer than the buffer, which go direct, are therefore not in the proof.
- The three voter copies are equal. AW fields other than the ID, the length and one address bit
  are zero, and W data and strobes are zero. One lane check bit is free and tags each beat, so the
  SECDED decoder is outside the proof. One free bit is enough to show a misplaced write or beat,
  because the solver can give the wrong one a value that differs from the watched one.
- The device returns held B responses in the order the writes were sent, each after the last
  beat of its write. This is narrower than AXI, which allows IDs to be answered out of order.
- A discard comes only when every held write is wholly placed and its posted OKAY has gone, as a
  rollback does after its drain step (the rollback rule, below). Without this assumption a
  discard that meets a burst still arriving lets the burst's last beat advance the placed pointer
  onto the next write, which is then sent before its beats are placed.
- Commit, supervisor reset, DMR mode and all ready signals are free. The R channel, which the
  buffer only passes on, is tied off.

Two properties bound the release of a committed write. They count the serviced cycles, in which
the device side takes AW and W and no direct write owes its B, from the cycle the watched write is
committed and wholly placed. ``watched_aw_released_in_bound`` fails when its AW has not left after
``HOLD_WRITES`` of them, because held AWs leave in order, one per serviced cycle, with at most
``HOLD_WRITES`` - 1 ahead. It is proved with the others, and a cover point reaches the longest
wait. ``watched_released_in_bound`` fails when the last beat has not left after
3 x ``HOLD_BEATS`` + ``HOLD_WRITES`` + 8 of them. That bound is the sum of the older AWs and beats
ahead, the write's own beats, one placement of a newer beat per beat read out, and the read
pipeline. The run ``hold_release`` proves it unbounded with ``abc pdr`` at the smallest sizes
(bound 16), together with every property of ``hold_order``, on the same harness and package. Run
alone, ``abc pdr`` did not converge on it in 20 minutes. Run with the others it was proved after
542 s of a 578 s run, in ``make formal`` beside other builds. At 4 writes and 8 beats it is not
proved: ``abc pdr`` on the whole set, with the neighbours' rules below, was stopped undecided
after 25 minutes with 3 of its 36 properties proved, and an earlier start was stopped after
3 minutes. K-induction was not tried, because no invariant ties the count to the beats left ahead
of the write. Both bounds are checked in the hold bench, where they are 16 and 216 cycles. The
cover run ``hold_release_cover`` (depth 10) reaches a write that is due, with its AW sent, after
4 serviced cycles (``due_after_aw_waits``, step 8), so the count does grow while beats are owed.

The bounds count serviced cycles, so a trace in which no cycle is serviced meets them trivially.
In ``hold_order`` and ``hold_order_wide`` the device may return a B without ID bit 4 that no
direct write owes, and more device writes may be open than the order tables hold. Both wrap the
buffer's count of open direct writes and end the serviced cycles. ``hold_release``,
``hold_release_cover`` and ``hold_answer`` add the neighbours' rules (``cv_hold_b_rule_fv``) that
close this: every B answers a write of its own kind and ID whose last beat has left the device
side and that has no B yet, and no direct B comes during or after a supervisor reset for a write
sent before it, because the egress drops those in its drain. A list of the AWs sent tells which
write a last beat ends. Its assertion ``rule_list_fits`` says that the list never overflows, so
the rule forgets no write. ``abc pdr`` did not prove it within 18 minutes in ``hold_release``, so
that run leaves it out, and ``hold_answer`` checks it to depth 12. The rules also keep at most
``MAX_OUTSTANDING`` device writes open between the buffer's intake and its B to the merge, as the
order tables do, because more open direct writes wrap the same count.

The rollback rule is proved on the sequencer at its shipped sizes by k-induction (``smtbmc`` with
yices, depth 3), with every input free and one strengthening invariant, ``quiet_through_restore``:
from the reset step of a rollback to its discard the checker's flag stays set. ``abc pdr`` proved
the rule without the invariant in 28 s to 86 s, but one run went on for more than 10 minutes, so
the run uses k-induction. A discard comes only when the drain step before it ended with the egress port and
both order tables idle (``egress_idle`` and ``resp_idle``) and no lane has been granted since, and
it lasts one cycle. A cover run at 2 state words and a 2-cycle boot reset reaches a discard at
step 78.

The step from these flags to the hold buffer, that idle order tables mean every device write the
buffer took since the last supervisor reset is wholly placed and answered, is split in two parts
that meet at the B responses the buffer hands to the merge. Only ``resp_idle`` is needed for it.

- ``idle_means_answered`` (run ``order_idle``, ``abc pdr``, 2 order-table entries and 2 IDs):
  with the merge's order tables idle, every device write allocated since reset has had its B
  from the buffer. The harness drives the router's allocations freely and lets a B of an ID come
  only while a device write of that ID is open. This part is proved.
- ``answer_owed`` and ``answer_after_place`` (run ``hold_answer``, ``smtbmc`` with Bitwuzla, at
  2 writes and 2 beats): the buffer hands the merge a B of an ID only while a write of that ID
  that it took since the last supervisor reset is unanswered, a last beat comes only for a taken
  write, and every answered write is wholly placed. This part is bounded at depth 12. Its harness
  uses the buffer's ports only and discards only when nothing taken is unanswered, as the first
  part and the router's rule give.

With the router's rule that the buffer takes a device write only after its order-table entry is
allocated, the B responses then equal the writes taken, so nothing taken is unanswered or
unplaced. The top-level bench checks the router's rule (``intake_allocated``), the merge
harness's rule (``answer_allocated``) and the conclusion (``answered_when_idle``) in every run.
That these port-level counts equal the hold buffer's pointers, in which the hold harness and
M36's proof state the discard rule, follows from the posted pointer advancing exactly with a
posted OKAY and the placed pointer exactly with a placed last beat. We read that from the RTL and
did not prove it.

The hold part did not close unbounded in three attempts with ``abc pdr``: a composed run of the
buffer and the merge (stopped undecided after 18 minutes with two IDs and after 4 minutes with
one), the port-level harness above (10 minutes, and 6 more with the three copies of every
triplicated register merged), and the two properties added to the hold harness with all its
strengthening invariants (18 minutes, in which all the others but ``rule_list_fits`` were
proved). An inductive proof needs invariants that tie the counts to the ring and steering
pointers, which the port-level harness cannot name.

The egress stage is proved with a 4-bit payload. The whole egress port (``cv_egress``) is proved
unbounded by ``abc pdr`` in the run ``egress_release``, at the smallest sizes where device writes
collide in it: 2 open bursts (``MAX_OUTSTANDING``), bursts of 1 or 2 beats (``AXI_LEN_W`` 1),
2 IDs, a 1-bit address and 8 data bits, one of them free. The harness watches one device write
chosen freely at the egress input, and the checker ``cv_egress_release_sva`` finds it on the port
by counting the AWs and bursts ahead of it. Two models run beside the port. One lists the bursts whose device beats
are still owed upstream, and the other the bursts whose last beat has not left the port. The
properties say the following.

- The k-th AW on the port is the k-th AW taken, unchanged in every field and with ID bit 4 as
  taken, and it leaves within two AW-ready cycles (``watched_aw_intact``, ``watched_aw_in_bound``,
  ``aw_in_flight``).
- Every W beat on the port belongs to an owed burst and carries WLAST exactly on the last beat of
  its AW's length, so bursts leave whole and in AW order (``port_w_owed``), and at most
  ``MAX_OUTSTANDING`` + 2 bursts are owed (``bursts_owed``).
- The watched write's chosen beat leaves unchanged, within two W-ready cycles of its intake. A
  beat of a lane burst cut by a supervisor reset before the beat came leaves as a null beat with
  zero data and strobes, and a held burst is never cut (``watched_w_intact``,
  ``watched_w_in_bound``).
- A held burst shows no beat on the port before its AW has been shown
  (``watched_held_w_after_aw``).

The harness adds these rules for the device side, and leaves every other input free, supervisor
reset, responses, strays and reads included.

- W beats come after their AW, burst by burst in AW order, with WLAST on the last beat of the
  length. A supervisor reset ends every lane burst still owed upstream, and held bursts keep
  coming.
- Held and lane bursts are never owed at the egress input together (Order on the egress port in
  the interface specification).
- In any cycle one of the three copies of AW and W may differ from the others in every bit. The
  two good copies are narrowed to the ID, the length, one address bit, one data bit and the
  strobe, and their other fields are zero. One free bit is enough to show a misplaced write or
  beat, as in the hold-buffer harness, and the egress stage proof covers the carrying of wider
  payloads.

The bench checker asserts the first two rules (``upstream_w_after_aw``, ``upstream_one_kind``) in
the hold bench and the top-level bench, and the harness builds its inputs to them. Together with
the hold-buffer runs this proves that every held write leaves the egress port exactly once, in
order, unchanged, and only once committed and wholly placed, or is dropped by a discard or a
supervisor reset only while uncommitted or not wholly placed, and that every lane write leaves
the port whole or, when a supervisor reset cuts it, is finished with null strobes. The joint
between the two proofs is an assume-guarantee step. The egress proof's rules for held bursts are
among the hold buffer's proved properties (W after AW, beats once each and in order, WLAST on the
last), while the rules for lane bursts and the rule that the two kinds are never owed together
are checked in simulation only. The run took 472 s in ``make formal`` beside other builds, and
136 s alone. The cover run ``egress_release_cover`` (``smtbmc`` with Bitwuzla, depth 20) reaches
a compared beat of a 2-beat burst, a null beat of a cut lane burst, a held beat sent during the
drain, a held beat waiting for its AW, a write taken behind two AWs, 4 bursts owed and a watched
write finished, at steps 3 to 6.

.. list-table::
   :header-rows: 1
   :widths: 26 16 12 14 10 10

   * - property
     - unit
     - engine
     - depth
     - result
     - run time
   * - ``release_two_agree``: a released beat equals the heads of two active lanes, and the three
       copies are equal
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``release_dmr_both_agree``: in DMR both active lanes hold the released beat
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``release_pops_agreeing_lanes``: a taken beat pops every lane that voted for it
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``pop_only_valid_heads``
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``no_majority_no_release``: without a majority nothing is released or popped
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``no_majority_reported``: a slot without a majority raises the channel error
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``error_only_without_majority``
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``hold_stops_channel``: in HOLD no grant, pop, release or error
     - voter channel, voter
     - abc pdr
     - unbounded
     - proved
     - 1 s, 3 s
   * - ``voted_aw_agreed``, ``voted_w_agreed``, ``voted_ar_agreed``: the voted outputs carry a
       beat that two active lanes hold, outside finish mode for W
     - voter
     - abc pdr
     - unbounded
     - proved
     - 3 s
   * - ``no_majority_holds``: HOLD follows a channel error unless a restart comes
     - voter
     - abc pdr
     - unbounded
     - proved
     - 3 s
   * - ``hold_kept_until_restart``
     - voter
     - abc pdr
     - unbounded
     - proved
     - 3 s
   * - ``finish_on_hold_or_drain``: HOLD, and the cycle after a drain-step cycle, put the voter
       in finish mode unless a restart comes
     - voter
     - abc pdr
     - unbounded
     - proved
     - 4 s
   * - ``finish_kept_until_restart``
     - voter
     - abc pdr
     - unbounded
     - proved
     - 4 s
   * - ``finish_releases_nothing``: in finish mode only null W beats leave
     - voter
     - abc pdr
     - unbounded
     - proved
     - 4 s
   * - ``nothing_given_unless_taken``, ``never_over_full``
     - egress stage
     - abc pdr
     - unbounded
     - proved
     - 1 s
   * - ``watched_beat_intact``: a watched beat is the next one given after the older beats, with
       its voted value
     - egress stage
     - abc pdr
     - unbounded
     - proved
     - 1 s
   * - ``watched_beat_in_bound``: it leaves within one READY cycle per older beat, plus one
     - egress stage
     - abc pdr
     - unbounded
     - proved
     - 1 s
   * - ``watched_aw_once``: no second held AW from the watched write's slot
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``watched_aw_in_turn``: the watched AW leaves after every older held AW and before every
       newer one
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``watched_aw_intact``, ``watched_aw_committed``: the watched AW leaves unchanged, committed
       and wholly placed
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``watched_w_once_each``, ``watched_w_intact``, ``watched_w_after_aw``: its L + 1 beats leave
       once each, in order, after its AW, with WLAST on the last, the chosen beat unchanged
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``committed_write_kept``: a committed, wholly placed write is never dropped, by a discard or
       a supervisor reset
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``freed_after_beats``: its slot is freed only after all its beats left
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - strengthening invariants: ``a_ring_age_order``, ``a_steer_count``,
       ``a_steer_holds_unplaced``, ``a_same_intake``, ``a_issue_pointer``, ``a_issue_stage``,
       ``a_beat_credits``, ``a_same_ram_choice``, ``sent_counts_issued``, ``sent_counts_read``,
       ``answered_prefix``, ``beat_queue_count``, ``beat_read_started``, ``beats_in_bursts``,
       ``beats_in_order``, ``beats_placed_in_turn`` and the twelve ``watched_*`` invariants
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``watched_aw_released_in_bound``: the AW of a committed, wholly placed write leaves within
       ``HOLD_WRITES`` serviced cycles
     - hold buffer
     - smtbmc yices, k-induction
     - unbounded at 2 writes (CI) and 4 writes (``make regress``)
     - proved
     - 19 s, 2,918 s
   * - ``watched_released_in_bound``: a committed, wholly placed write has sent its last beat
       within 3 x ``HOLD_BEATS`` + ``HOLD_WRITES`` + 8 serviced cycles
     - hold buffer
     - abc pdr
     - unbounded at 2 writes
     - proved
     - 350 s
   * - ``rule_list_fits``: the device-side rule's list of sent AWs never overflows
     - hold buffer harness
     - smtbmc bitwuzla
     - 12, at 2 writes
     - bounded
     - 274 s
   * - ``answer_owed``: a B reaches the merge only for a write of its ID that the buffer took
       since the last supervisor reset and has not answered, and a last beat only for a taken
       write; ``answer_after_place``: every answered write is wholly placed
     - hold buffer
     - smtbmc bitwuzla
     - 12, at 2 writes
     - bounded
     - 274 s
   * - ``idle_means_answered``: with the order tables idle, every device write allocated since
       reset has had its B from the buffer
     - response merge
     - abc pdr
     - unbounded
     - proved
     - 7 s
   * - ``aw_in_flight``, ``watched_aw_intact``, ``watched_aw_in_bound``: the k-th AW on the port
       is the k-th taken, unchanged with ID bit 4, within two AW-ready cycles
     - egress
     - abc pdr
     - unbounded at 2 open bursts
     - proved
     - 472 s
   * - ``port_w_owed``, ``bursts_owed``: every W beat belongs to an owed burst, with WLAST on its
       last beat, and at most ``MAX_OUTSTANDING`` + 2 bursts are owed
     - egress
     - abc pdr
     - unbounded at 2 open bursts
     - proved
     - 472 s
   * - ``watched_w_intact``, ``watched_w_in_bound``: the chosen beat leaves unchanged within two
       W-ready cycles, or as a null beat when a supervisor reset cut its lane burst; a held beat
       is never null
     - egress
     - abc pdr
     - unbounded at 2 open bursts
     - proved
     - 472 s
   * - ``watched_held_w_after_aw``: a held burst shows no beat before its AW
     - egress
     - abc pdr
     - unbounded at 2 open bursts
     - proved
     - 472 s
   * - ``discard_after_quiet_drain``: a discard comes only after a drain step that ended with the
       egress port and both order tables idle, with no lane granted since
     - sequencer
     - smtbmc yices, k-induction
     - unbounded
     - proved
     - 3 s
   * - ``discard_once``: a discard lasts one cycle, and the invariant ``quiet_through_restore``
     - sequencer
     - smtbmc yices, k-induction
     - unbounded
     - proved
     - 3 s

The cover runs at depth 15 at both hold-buffer sizes show a watched write's whole life and the
cases around it: the write is freed after its B (reached at step 10), it is taken behind an older
write after the ring has wrapped, its chosen beat is compared with L above 0, its AW leaves while
an older burst still sends beats, it is committed when a supervisor reset or a discard comes, and
an uncommitted watched write is dropped.

We planted faults in copies of the units to see the proofs fail. These are deliberate test bugs,
applied to copies outside the tree and never to the design.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - planted fault
     - proof
     - result
   * - ``cv_hold_buffer``: a held AW taken by the device does not advance ``aw_issue`` when a beat
       is placed in the same cycle
     - k-induction run at the smallest sizes, and a bounded run of it at depth 12
     - the induction step fails, and the bounded run fails ``watched_aw_in_turn``,
       ``watched_aw_committed`` and ``watched_aw_intact`` from step 5
   * - ``cv_hold_buffer``: ``beat_read`` does not advance when the last beat of a write is read,
       so that beat is read twice
     - k-induction run at the smallest sizes, and a bounded run of it at depth 12
     - the induction step fails, and the bounded run fails ``watched_w_intact`` at step 8
   * - ``cv_hold_buffer``: a held AW is offered only while no voted AW waits
     - bounded runs at the smallest sizes, of the proved set at depth 10 and of
       ``watched_released_in_bound`` alone at depth 26
     - ``watched_aw_released_in_bound`` fails at step 6, ``watched_released_in_bound`` at
       step 21
   * - ``cv_sequencer``: the drain step ends without waiting for ``egress_idle``
     - k-induction run, and a bounded run at depth 100 at the cover sizes
     - the induction step fails on ``quiet_through_restore``, and the bounded run fails
       ``discard_after_quiet_drain`` at step 78
   * - ``cv_hold_buffer``: a discard that also drops committed writes not yet sent, an AW pointer
       that does not advance when a beat read is issued in the same cycle, and a beat read twice
     - the earlier bounded hold-buffer run, before the tags were narrowed
     - each caught within 12 cycles
   * - ``cv_egress``: a held burst takes null beats in the drain like a lane burst
     - ``egress_release``
     - ``watched_w_intact`` fails at step 6, ``watched_held_w_after_aw`` at 8, ``port_w_owed``
       and ``bursts_owed`` at 17 and ``watched_w_in_bound`` at 69. In the hold bench, on a
       copy, ``sup_reset`` 8, 32 and 33 fail ``port_w_owed`` (and 32 ``watched_w_intact``)
       beside the older egress checker
   * - ``cv_egress``: a held W beat enters without waiting for its AW to reach the output stage
     - bounded run of ``egress_release`` at depth 14
     - ``watched_held_w_after_aw`` fails at step 6
   * - ``cv_egress``: every null beat carries WLAST
     - bounded run of ``egress_release`` at depth 14
     - ``port_w_owed`` fails at step 6
   * - ``cv_hold_buffer``: a posted OKAY goes once a write is taken, before it is placed
     - bounded run of ``hold_release`` at depth 12 with only ``answer_owed`` and
       ``answer_after_place``
     - ``answer_after_place`` fails at step 4
   * - ``cv_resp_merge``: ``resp_idle`` ignores the write table
     - ``order_idle``
     - ``idle_means_answered`` fails at step 3
   * - ``cv_hold_buffer``: the beat store is read only while no voted W beat waits
     - bounded run of ``hold_release`` at depth 26 with only ``watched_released_in_bound``
     - fails at step 21. An earlier ``abc pdr`` run of the whole set found no trace in 33 minutes
   * - ``cv_voter_channel`` takes lanes 0 and 1 as agreeing whatever their payloads,
       ``cv_voter`` leaves W errors out of HOLD, ``cv_egress_stage`` keeps its output after a
       handshake
     - unbounded voter and egress stage runs
     - caught. The voter fault also fails ``no_majority_holds`` in the voter bench

The sequencer fault's counterexample needs a whole boot and rollback, so only the bounded run
shows it as a trace.

Rules fixed for the recovery units
----------------------------------

The rules that the protocol models fixed for the recovery units are covered as follows. The
watchdog and its ladder are covered by WD-1 to WD-11, and the event log and error injection by
EL-1 to EL-16.

.. list-table::
   :header-rows: 1
   :widths: 6 30 32 9 23

   * - id
     - rule
     - covered by
     - status
     - cover points
   * - RU-1
     - Every restart into TMR mode waits for committed held writes.
     - see CK-18
     - partial
     - ``cp_tmr_restart_waits``
   * - RU-2
     - A held write leaves only when no voted device write waits for its B.
     - see HB-11
     - pass
     - ``cp_held_waits_direct_b``
   * - RU-3
     - A lane reports halted only after the B of every device write it issued.
     - lane bench (held B responses keep the lanes from reporting halted)
     - pass
     - none
   * - RU-4
     - A full buffer of uncommitted writes releases its oldest early, and the new write waits.
     - see HB-7
     - pass
     - ``cp_early_release_slots``
   * - RU-5
     - A supervisor reset discards uncommitted held writes only.
     - see HB-12
     - pass
     - ``cp_sup_reset_cuts_held``
   * - RU-6
     - In DMR mode any strike on a voting lane raises the full-reset request.
     - see WD-6; a strike after a software retirement in watchdog ``dmr_heartbeat``, after a lane
       left out by a rollback in watchdog ``left_out_retire`` and ``left_out_rung1``, and the
       ladder model self-test
     - partial
     - ``cp_missed_in_dmr``
   * - RU-7
     - A lane reset asked for by the ladder during a recovery is applied at once.
     - see WD-1 and WD-9 for a ladder lane reset asked for while the lanes run; for a rung-2
       episode opened inside a checkpoint, watchdog ``busy`` checks the request and
       ``seqreq_strike`` 809 the lane reset within the checkpoint after a ``STATE_ODD`` strike in
       its state step; ``rollback_lost_no_halt`` 2807 (``+climb``) gives a lane that a rollback
       leaves out a rung-2 strike, whose request the rollback drops; ``seqreq_ladder_checkpoint_r2`` 813 (lane 2
       misses the halt step of a checkpoint at rung 2 and is reset within it);
       ``seqreq_ladder_rollback_r2`` 814 (the same miss in the load step of a rollback, whose
       lane-reset request is dropped); ``seqreq_ladder_checkpoint_r3`` 811 and
       ``seqreq_ladder_rollback_r3`` 812 (the miss at rung 3 retires lane 2 inside the checkpoint
       or the rollback, which restarts with lanes 0 and 1 in DMR and the full-reset request
       raised, and lane 2 does not come back at the next checkpoint; 811 failed while the
       sequencer still waited for the retired lane in the lane-reset step)
     - partial (rung-2 strikes in the flush and state steps)
     - none
   * - RU-8
     - A state vote with fewer than two voting lanes raises the full-reset request, and a failed
       vote turns into a rollback without a second halt.
     - see CK-13 and CK-15
     - partial
     - ``cp_state_vote_fail``

Single-lane upset classification
--------------------------------

The ``classify`` test puts 128 single-lane upsets into one running system, and seeds 401 to 408
make 1,024. For each upset a generator seeded by the test seed picks a lane, one of 17 target
kinds and a site (bit, word, line, slot or tap). The upset is applied between two clock edges at a
random cycle up to 511 cycles after a quiet gap, while the lanes run the mixed random program
without end.

Upsets are kept independent. The test writes 512 to ``RECOVERY_WINDOW``, and each upset waits
for the recovery of the one before, its closing checkpoint and a gap of 612 cycles, so two upsets
never meet in one episode of the escalation ladder. After its recovery an upset must leave the
lanes 600 cycles in lockstep, and a closing checkpoint then votes out any difference left in the
upset lane's state.

Each upset is classified once, by the worst outcome seen:

- data corruption: a lane-area row or an external-memory beat unlike the memory image of a lane
  that ran clean, compared in the state step of every sequence; a read by a clean lane unlike its
  image; a device write repeated or out of serial order; any reference-model error;
- hang: a sequence not ended within 150,000 cycles, a clean lane whose retired count stands still
  through the settle period, or more than four recoveries for one upset;
- full reset: ``sup_fault_o`` at 10 or ``STATUS.FULL_RESET`` set;
- rollback: ``CNT_ROLLBACK`` moved or a rollback seen at the lane ports;
- masked without rollback: none of these, with or without odd votes, resyncs or lane resets.

Every miss prints a ``MISS`` line with its target, lane, cycle and outcome, and each part prints a
``CLASSIFICATION`` line. A part fails below 99% masked or on any corruption, so the eight parts
cannot pass together below 99%. At the end of a part the program is cut at one retired count, a
last checkpoint is taken, the lane area is compared with the model's committed image, and every
device write acknowledged to the lanes must have landed exactly once.

An upset in a stage of one lane's READY or outbound delay changes that lane's outputs for a few
cycles, which is the very rule that the lane-time, ingress and replicator checkers and the model
compare. For that lane alone these comparisons are suspended for 10 cycles. An upset FIFO pointer
or count keeps that lane's FIFO checks off until the restart clears the FIFO, and the upset lane's
AXI checker and read checks stay off until the closing checkpoint. Everything the lanes hand over
is still voted and checked.

In the ``.ci/run`` rehearsal on a clean clone of commit 23530fb, which carries the RTL of commit
f2d6808, before the reset port gate, every part passed and all 1,024 upsets were masked without
rollback, full reset, corruption or hang. In the CI run of a clean clone of the current RTL
(commit 287489c) every part passed again, which needs at least 99% masked and no corruption in
each; its counts are not on record.
An upset can leave a lane diverging after its resync, so the watchdog opens a second episode on
that lane within the window and asks for a lane reset. The harness follows such a reset outside
the ladder tests when the model's ladder holds the rung-2 episode, taking the lane out of the
lane-time checker and the model at the halt. It also opens a sequence on the halt, and closes it
on the halt fall, of a lane that no outbound-delay upset drives, because an upset of a lane's
presented halt can move that lane's halt edge. Many masked upsets move no counter. They include flops that held no
live value (an empty FIFO slot, a delay stage beyond the lane's offset, an unused state word) and
differences outvoted in the state vote of the closing checkpoint, which has no counter. The test
does not count these cases apart.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - target group
     - covered by
     - status
   * - PC, registers and state words of the lane (``pc``, ``register``, ``state_word``)
     - ``classify`` 401 to 408
     - pass
   * - L1 data and tags (``l1_data``, ``l1_tag``)
     - ``classify`` 401 to 408
     - pass
   * - heartbeat output (``heartbeat``)
     - ``classify`` 401 to 408
     - pass
   * - ingress channel FIFO slots, pointers and counts, and the handshake register (``aw_fifo``,
       ``w_fifo``, ``ar_fifo``, ``fifo_pointer``, ``handshake``)
     - ``classify`` 401 to 408
     - pass
   * - inbound delays (``arrive_delay``, ``monitor_delay``)
     - ``classify`` 401 to 408
     - pass
   * - READY and outbound delays (``ready_delay``, ``traffic_delay``, ``control_delay``,
       ``presented_delay``)
     - ``classify`` 401 to 408
     - pass

Required corner cases
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - case
     - covered by
     - status
   * - an upset during resync
     - ``resync_state_upset`` 221 to 223 (state word of lane 2 changed during the state step of a
       resync), ``resync_flush_upset`` 231 to 233 (dirty line changed during the flush)
     - pass
   * - three mutually different lanes
     - voter bench HOLD run; ``three_differ`` 51 and ``three_differ_committed`` 52
     - pass
   * - an upset in the undo log during replay
     - ``replay_log_ce`` 241 (correctable), ``replay_log_ue`` 242 (uncorrectable); undo
       ``undo_correctable_entry``, ``undo_uncorrectable_entry``, ``undo_uncorrectable_address``
     - pass
   * - the scrubber correcting a word a lane is writing
     - ``sram_patrol_lane_race`` 107, 1107 and 2107 at ``SCRUB_INTERVAL`` 64. In 99 cases per
       seed a row holds a single-bit upset in one codeword, and a lane writes the whole line, 4
       bytes of that codeword or 8 bytes of the next one, aimed at every cycle from 24 before to
       8 after the patrol's write-back of the row. Each case compares the row with the model's
       memory and reads ``CNT_PATROL_CE``, ``CNT_SRAM_CE``, both UE counters and ``CNT_MBU``, and
       the rows are read back at the end. In these runs every lane write aimed up to the
       write-back's due cycle landed first. The patrol then found nothing after a whole-line or
       same-codeword write, and after a write to the next codeword it found the upset and wrote
       it back up to 3 cycles late. Writes aimed 1 or 2 cycles after the due cycle landed 3
       cycles after the write-back. The test also takes the cycles at which the SRAM
       controller's row pipeline takes the patrol and the lane write of the row, from the link
       between the controller's requesters and its row pipeline. A write-back of a patrol taken
       first must land before the lane write, and a patrol taken after a whole-line or
       same-codeword write must write nothing back and post no ``PATROL_CE``. For each kind of
       write the sweep must also take the patrol within 3 cycles behind the lane write, before
       the write has written its row, and the lane write within 3 cycles behind the patrol. The
       test also takes the cycle of the patrol's bank read of the row and fails if a lane write
       lands after it and before the patrol's write-back, or within 3 cycles of it when there is
       none. In runs 107, 1107 and 2107 each kind had three or four cases of each order, no take
       of a row followed another of that row by 1 or 2 cycles, because a same-row operation waits
       for the last stage-3 cycle of the one ahead, and every lane write landed at least 1 cycle
       before the patrol's bank read or 7 cycles after it, 3 cycles after the write-back. A lane
       write therefore never landed between the patrol's read and its write-back in these runs,
       and the patrol taken behind a write read the row as the write left it, so the write-back
       it was due to make before the write was not made. A partial write into the upset codeword
       posts ``SRAM_CE``, which the specification leaves open. SRAM ``scrub_race``,
       ``correction_race``
     - pass
   * - an interrupt inside the skew window at a checkpoint
     - ``irq_checkpoint_skew`` 251 to 253; ``irq_skew_window`` 62 while running
     - pass

Protocol-model cases
--------------------

Each counterexample of the protocol models has a test. The planted faults are in the protocol
models note.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - counterexample and case
     - covered by
     - status
   * - no drain before a TMR restart (``dmr_to_tmr_drain``)
     - ``dmr_to_tmr_drain`` 262, ``dmr_to_tmr_register`` 276; hold ``tmr_after_commit`` 20
     - pass
   * - rollback restart skips the drain (``rollback_restart_drain``)
     - ``rollback_restart_drain`` 263
     - pass
   * - held write passes voted write (``held_write_after_retire``)
     - ``held_write_after_retire`` 261; hold ``retire_mid_burst`` 18 and 19
     - pass
   * - supervisor reset clears held writes (``supervisor_reset_keeps_held``)
     - ``supervisor_reset_keeps_held`` 264; hold ``sup_reset`` 8, ``sup_reset_tmr`` 17
     - pass
   * - bank pipeline without forwarding (``same_row_back_to_back``)
     - ``sram_same_row_pair`` 108, 1108 and 2108: two single-beat lane writes to one row whose
       AW and W handshakes fall on consecutive cycles, to two codewords, to overlapping bytes of
       one codeword, a whole codeword and then part of it, and part and then all of it, each with
       no upset, a single-bit upset in the codeword written first or one in a codeword neither
       writes. The row is compared with the model's memory, ``SEQ_STATUS`` and the model count
       two more undo-log entries per pair, the row is read back, and a rollback at the end brings
       the lane area back to the boot checkpoint. The test also takes the cycles at which the
       SRAM controller's row pipeline takes the two writes, and fails unless the second is taken
       within 3 cycles of the first, before the first has written its row, so that it must take
       the row forwarded from the write stage, which the controller checker requires of a row
       operation in stage 1 beside a write of its row in stage 4. In runs 108, 1108 and 2108
       every second write was taken 3 cycles after the first, the closest two writes of one row
       can enter the pipeline, and the two row writes land 3 cycles apart, against 1 cycle for
       two neighbouring rows of the bank.
       SRAM ``scrub_race`` (single-beat writes to one row, 0 to 4 cycles apart, every hand-off
       checked), ``random_traffic`` (hot rows)
     - pass
   * - no limit on logged RMW starts (``two_bank_log_start``)
     - SRAM ``handoff_pair``
     - pass
   * - partial write to an uncorrectable row (``partial_write_uncorrectable``)
     - SRAM ``partial_on_ue``; ``sram_partial_on_ue`` 103. Both plant the upset before the write
       is issued, not while it is queued.
     - pass
   * - a dropped write's row taken without the taint (``dropped_row_untainted``)
     - SRAM ``data_upsets`` (pairs of lane writes to one row, the second forwarded from the
       dropped first); ``sram_row_upset_lane`` 108
     - pass

Summary
-------

The tables hold 235 rows of rules and cases, counting the recovery-unit rules, seven of which
point to another row.

.. list-table::
   :header-rows: 1

   * - status
     - rows
   * - pass
     - 167
   * - pass at unit level
     - 0
   * - checker
     - 7
   * - partial
     - 35
   * - known issue
     - 0
   * - not covered
     - 26

The five required corner cases pass at the top level. Of the eight protocol-model cases, the four
recovery cases pass at the top level, and three of them also pass in the hold buffer testbench.
The four bank cases pass. The cover points are measured under Code coverage.

Code coverage
-------------

``make test`` builds every bench that holds RTL with Verilator's line and user coverage
(``--coverage-line --coverage-user``) and writes one coverage file per run, and ``make coverage``
merges the files with ``verilator_coverage`` and prints one table per RTL file. The lane model
bench and the C self-tests hold no RTL and write none. The counters make the top-level bench
1.6 to 3.5 times slower in the runs we timed, so only the first seed of each top-level test name in
``dv/tests/tests.list`` runs on the counting build. Its other seeds, and every run of the long
latency and classification tests in ``dv/tests/tests_long.list``, run on builds without counters
and count nothing. The classification and mixed-traffic runs use builds that hold their own test
area only, which run them about twice as fast with the same output. Every unit list and the 32 KiB list run on counting builds. Testbench and checker code carries no
counters (``dv/coverage.vlt``), apart from the cover points. We count as follows:

- A line is a source line under ``rtl/`` that Verilator places in a statement block or in one arm
  of an ``if``, ``case`` or ``?:``. It is hit when that block or arm ran at least once, in any
  instance and any bench. Declarations and continuous assignments outside a ``?:`` carry no
  counter, so they are not lines. The RTL holds 1,866 such lines.
- A branch is one arm of an ``if`` (the ``else`` arm counts even where it is not written), one
  ``case`` item or ``default``, or one arm of a ``?:``, summed over every instance and parameter
  set.
- A cover point is one ``cover property`` in a checker file named
  ``dv/checkers/cv_cover_points*.sv``. The points of ``cv_cover_points.sv`` and
  ``cv_cover_points_seq.sv`` are bound into ``cv_top`` and the replay point of
  ``cv_cover_points_replay.sv`` into ``cv_undo_replay`` inside it, so only top-level runs count
  them. Those of ``cv_cover_points_sram.sv`` are bound into ``cv_sram_ctrl`` and those of
  ``cv_cover_points_hold.sv`` into the hold buffer's beat store (``cv_hold_beats``), so the SRAM
  or hold bench counts them as well as the top-level bench.

The target fails when lines or branches fall below 90% after the exclusions, when a test fails,
when a run leaves no coverage file, or when an exclusion matches no counted point. It also fails
on a cover point that no run hit, unless ``dv/cover_point_exclusions.txt`` lists it, and on a
cover point name in the cover-point column of the tables above that is not written. A name is
written when a point carries it or when points carry it with a case appended (``cp_rung`` as
``cp_rung_l0_1`` to ``cp_rung_l2_3``).

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds one line range of an RTL file per line, with its reason. The
three ranges are the bodies of register-map functions whose counters Verilator never increments:
``counter_offset`` and ``counts_event`` in ``cv_reg_counters`` and ``config_offset`` in
``cv_regfile`` are called only with an unrolled loop index and fold to constants, and
``config_width`` in ``cv_reg_inject`` is called from a continuous assignment, where its ``default``
arm reads zero although it is taken from reset on. In the run on commit 1b82998 they removed 58
lines and 8 branches.

``dv/cover_point_exclusions.txt`` holds one cover point or plan name per line with its reason, in
at least three words. A listed point that is hit, or a listed name that is neither a written point
nor an unwritten plan name, fails the target, so an entry cannot outlive its reason. Two points
are listed because they cannot be hit: ``cp_counter_saturate``, because a counter saturates only
after 2^32 - 1 events of its kind, far more than any simulated run gives, and
``cp_request_during_rollback`` (see Cover points). The saturation rule of RG-9 therefore stays
unchecked. The other entries are coverage gaps, kept in the README known issues: one written point
that no test of ``make test`` hits yet and one plan name with no point written yet. Listing them
keeps the target able to fail on a new gap.

Results
~~~~~~~

The figures after exclusions and the cover points come from the counts of the CI run of a clean
clone of the current RTL (commit 287489c), which passed ``make test``. The figures
without exclusions and the table of files below come from a CI run on the RTL of commit 1b82998,
before the SRAM row-stage check, the router AR table check and the rollback halt under HOLD, and
were not measured on the current RTL.

.. list-table::
   :header-rows: 1

   * - measure
     - hit
     - total
     - percent
     - target
   * - lines, after exclusions
     - 2,121
     - 2,159
     - 98.2
     - 90
   * - branches, after exclusions
     - 812
     - 826
     - 98.3
     - 90
   * - lines, no exclusions (commit 1b82998)
     - 1,930
     - 2,001
     - 96.5
     -
   * - branches, no exclusions (commit 1b82998)
     - 743
     - 762
     - 97.5
     -
   * - cover points
     - 272
     - 275
     - 98.9
     - all, or listed

In that run on commit 1b82998 every other RTL file reached 100% of its lines and branches, and the
files below missed the rest.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - file
     - lines
     - branches
     - what is missed
   * - ``cv_sequencer``
     - 207/224
     - 82/92
     - error paths: a lane reset due but not halted in a resync, fewer than two voting lanes, a
       spare-slot write error, the drain and restart-wait time-outs, and a fatal missed step
       inside a checkpoint
   * - ``cv_seq_counter``
     - 6/8
     - 3/4
     - the carry into the upper half of the 64-bit counter, which needs 2^32 cycles
   * - ``cv_regfile``
     - 69/70
     - 13/14
     - the read of ``SRAM_BASE``
   * - ``cv_seq_state_engine``
     - 178/179
     - 56/56
     - the ``default`` arm of the issue mode, which no mode reaches
   * - ``cv_egress_rsp``
     - 23/23
     - 8/10
     - not analysed; no written line is at zero, so the two arms are unwritten ``else`` arms
   * - ``cv_event_log``
     - 10/10
     - 7/8
     - not analysed; no written line is at zero, so the arm is an unwritten ``else`` arm

Cover points
~~~~~~~~~~~~

The cover-point column of the tables above names 162 cover points, counting a case named on its
own (such as ``cp_irq_line_15``) as a name. 161 of them are written, as 275 points, because the
per-lane, per-channel, per-kind and per-value names are split into one point per case (for example
``cp_vote_odd_lane_w_l1`` or ``cp_record_code_strike``). The points sit in the checker files
``dv/checkers/cv_cover_points*.sv``, each bound to the unit whose ports or links it reads. In the
run of the results table 272 of the 275 points were hit. The points no run reaches, and the one
name that is not written, are listed in ``dv/cover_point_exclusions.txt`` with their reasons:

- ``cp_counter_saturate`` needs 2^32 - 1 counted events of one kind.
- ``cp_request_during_rollback`` cannot be reached. The watchdog asks for a resync only for an
  episode opened while no sequence is under way, two cycles after the strike's cause, so its last
  requests meet the first cycles of a halt step (``seqreq_strike`` 809) and never a drain, replay
  or load step. ``cp_command_during_rollback`` covers the ``SEQ_CMD.ROLLBACK`` writes in those
  steps. ``seqreq_ladder_rollback_r2`` 814 and ``seqreq_ladder_rollback_r3`` 812 open a rung-2
  and a rung-3 episode in the load step of a rollback. Both ran on the counting build in the run
  of the results table, and the point was not hit.
- ``cp_grant_first_cycle_after_flush``: the lane models answer FLUSH only after the B of their
  last write-back, and halted lanes start nothing else.
- ``cp_classify_upset_site`` is not written. The classification upsets are placed by the lane
  models and the testbench, and the classification runs only on the build without counters.

``cp_direct_waits_held`` was taken out of the plan, because every restart into TMR mode waits for
the committed held writes (Interface, Order on the egress port), and so were
``cp_handoff_in_replay``, ``cp_replay_behind_lane_write`` and ``cp_handoff_not_ready``, because the
lanes are halted and reset before a replay and the undo log takes every hand-off.

Tests written only to reach points were checked once with a broken expectation on a copy of the
testbench, and each failed. ``log_overflow_commit`` places the first device write of an epoch 6
to 8 cycles behind the overflowing row (``+overflow_gap``), a gap taken from its own runs, so a
change of the write or egress latency can leave ``cp_log_events_same_cycle`` unhit while the test
still passes, and its epochs run on fixed delays, not in step with the checkpoints.

Several points read the rule through what the ports, status and event records show, and are
narrower or wider than the rule as follows.

- ``cp_lane_outstanding_16``, ``cp_w_before_aw``, ``cp_r_interleave``, ``cp_read_ue_in_burst``,
  ``cp_route_window_edge``, ``cp_system_area_write``, ``cp_over_limit_wait`` and the burst and
  exclusive points watch lane 0 only.
- ``cp_record_code`` is taken where events enter the log, before the queue, so an event dropped
  at a full queue also counts.
- ``cp_slot_ue``, ``cp_state_too_few``, ``cp_drain_timeout`` and ``cp_restart_wait_timeout`` are
  the full-reset request rising right after a cycle of the load, state, drain or restart step,
  because the phase already reads stopped in the cycle of the rise, the last two only after 4,096
  and 65,536 cycles in the step. ``cp_state_too_few`` counts, one cycle after the rise, the lanes
  of the vote less those that missed a step of the sequence. ``cp_rollback_refused`` is the
  full-reset request rising while the rollback window is closed or the epoch is unrecoverable or
  output-committed.
- ``cp_row_logged_twice`` and ``cp_log_old_ue`` are read at the log's hand-off port: a row handed
  over again since the log was last emptied (commit, replay or either reset), and a hand-off with
  a codeword marked uncorrectable. ``cp_log_events_same_cycle`` is two undo-log records on
  consecutive cycles in rank order, which also counts events raised one cycle apart.
- ``cp_replay_ce`` decodes each entry that the replay reads, in the cycle after the read, and
  counts a corrected codeword with mark 0. An address error is not counted.
- ``cp_early_release_slots`` and ``_beats`` are the hold buffer's early-release condition with 16
  writes held, or with fewer (so the beats ran out). ``cp_hold_null_at_full_queue`` is HOLD with
  the device W queue full, and ``cp_grant_full_boundary`` a lane 0 beat refused with 8 in the
  device queue.
- ``cp_inject_beat`` is split per channel, not per word.
- ``cp_mbu_with_ue`` is an ``MBU`` record for the row of the last ``SRAM_UE`` or ``PATROL_UE``
  record.
- ``cp_grant_in_flush`` and ``cp_grant_first_cycle_after_flush`` compare the sequencer's phase,
  which is in common time, with handshakes at the lane ports, which lag it by the lane's offset.
- ``cp_discard_with_committed`` is a discard of held writes in an epoch whose commit found held
  writes, because committed writes must drain before any discard.
- ``cp_trigger_rollback_watchdog`` is the sequencer's rollback request for a fault that names no
  lane, taken only without HOLD, because that request also rises in runs that hold.
- ``cp_latency_idle`` (one point per S) and ``cp_w_grant_at_t_s_2`` time a device AR or AW, or
  any AW, from lane 0's handshake. The idle case needs a beat presented on an egress channel that
  showed nothing in the cycle before. ``cp_latency_behind_stall`` is an AR or AW presented in the
  cycle after a beat that waited at least one cycle was accepted.
- ``cp_latency_exception_held`` is the first presentation of an AW with egress ID bit 4, and
  ``cp_held_aw_ahead_of_w`` such an AW accepted while an earlier burst still owes W beats.
- ``cp_w_grant_after_aw_stall`` is the W grant rising in the cycle after a device AW was passed
  to the egress port, with the egress AW channel stalled two cycles before. It does not tell
  whether that AW waited for the stall.
- ``cp_vote_majority_no_beat`` is exactly one lane handing over a beat at one lane-relative cycle
  in TMR outside a supervisor reset, read from the lane ports with the loaded offsets. ``cp_vote_check_bits_only`` is two
  lanes whose W heads leave together with equal data, strobes and last and different check bits.
- ``cp_order_table_16`` counts voted reads and writes from their order entry to their last R
  beat or B issued to the lanes, cleared by a supervisor reset. ``cp_same_id_sram_then_device``
  is a device entry taken for an ID whose older open entries include an SRAM one, for reads or
  writes. ``cp_device_beat_beside_sram`` takes the destination from the majority address of the
  voted AR or AW.
- ``cp_r_contest`` is split by winner and counts an egress R beat that waits for its ID's order as
  ready. ``cp_b_two_ready`` is an SRAM and an egress B valid in one cycle.
- ``cp_irq_edges_merged`` is a second rising edge of a line while lane 0 has not had the pulse of
  the first, within 3 cycles of it or while lane 0's halt is high. ``cp_irq_d_equals_h`` is a
  pulse in the cycle in which halt rises, at lane 0. ``cp_irq_sync_upset`` is the outputs of the
  three ``sys_irq_i`` synchronizer copies differing.
- ``cp_held_waits_direct_b`` is the B of the last open direct write taken while committed held
  writes are not drained, and ``cp_posted_okay_waits`` a write taken into the hold buffer while a
  direct write of its ID is open on the egress port.
- ``cp_sup_reset_stray_other_id`` is a ``STRAY_RSP`` record during a supervisor reset or the
  drain after it, while another egress ID is owed, from per-ID counts at the egress port.

The points of the SRAM controller watch its lane port and the links between its parts: the row
pipeline's requests and takes, the bank read ports, the row write, the undo-log hand-off, the
row pipeline's access events and the pushes and pops of the read pipeline's correction queue.
None of them names a signal inside the row pipeline.

- ``cp_bank_conflict`` is two of the row pipeline's read, the lane read and the row write at one
  bank in one cycle.
- ``cp_partial_on_ue`` is an ``SRAM_UE`` event of the row pipeline for a codeword in the lane
  area within 16 cycles of a lane write to its row being taken. ``cp_full_write_on_ue`` is a
  hand-off with an uncorrectable mark beside a row write in which that codeword decodes clean.
- ``cp_handoff_two_banks`` is two hand-offs on consecutive cycles from different banks.
- ``cp_read_write_overlap`` compares the first codewords of a read and a write that are in flight
  together at the controller's lane port, not every beat.
- ``cp_patrol_same_row`` is split into ``_write_first`` and ``_patrol_first``: the patrol and a
  row write of one row taken into the row pipeline within 3 cycles of each other, in that order.
- ``cp_same_row_back_to_back`` is a lane write taken while a lane write to its row, taken up to 3
  cycles earlier, has not written its row, so the younger one needs the row forwarded from the
  write stage. Two lane writes to one row never enter the row pipeline on consecutive cycles,
  because the younger one waits for the last stage-3 cycle of the older (Protected memory in the
  architecture note), so 3 cycles apart is the closest they come.
- ``cp_writeback_dropped`` is split into ``_correction``, a correction write-back taken after a
  lane write to its row that was itself taken after the correction was queued, and ``_patrol``,
  a patrol taken while a lane write to its row has not written it, so the patrol reads the row as
  the write leaves it. Neither point sees the error. The tests that reach them check that the lane
  data stands and that no write-back lands over it.
- ``cp_wrap_reenters_row`` is a logged lane write of a burst that comes back to the burst's first
  row after another row, and ``cp_zero_strobe_row`` a lane write to the lane area with no strobe
  set.
- ``cp_patrol_overdue`` is an overdue patrol read granted while a lane read waits for its bank,
  or taken while a lane write waits. ``cp_idle_with_patrol`` is the idle flag while the patrol
  asks for a bank read.
- ``cp_patrol_wrap`` is split per bank: a patrol read of row 0 of the bank after one of its last
  row.

The names that are not written need state that the top-level ports, event records and status do
not show, or cycle arithmetic that the scoreboard holds. They are listed here by what they need.

- An upset placed by the testbench: ``cp_classify_upset_site`` (the classification upsets sit in
  the lane models and the testbench, and the classification runs only on the build without
  counters).

Mutants
-------

``dv/mutants.tsv`` holds one-line faults, drawn by ``scripts/mutants.py draw`` from the RTL under
``rtl/core`` and ``rtl/sram`` with a fixed list of operators (``==`` to ``!=``, ``&&`` to ``||``,
a constant bit flipped, ``<`` to ``<=`` and a few more), half of them on control lines. They are
deliberate test bugs. ``make mutants`` applies each row to a copy of the tree, builds the row's
bench without coverage counters and runs the one test the row names. A row is killed when that
test fails, which includes the testbench's 400,000-cycle watchdog. A build error, or a run past
the 20-minute wall-clock limit, is never a kill.

A row that no test kills must be noted in ``dv/mutant_notes.tsv`` as one of the following.

- **proved**: the row's test runs and survives, and a tool then proves the mutated copy
  equivalent to the tree, in the same run. A proof that fails, times out or cannot run fails
  ``make mutants``.
- **waived**: at most two rows of the table. A row that does not build can only be waived.
- **known issue**: a survivor that stays listed.

Any other outcome fails ``make mutants``, and so does a noted row that is killed, so a note cannot
outlive its reason. The run prints one line per row and then the counts.

Rows that no test kills
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 12 56

   * - row
     - fault
     - outcome
     - how
   * - M17
     - size guard of ``cv_sram_ctrl``, ``<`` to ``<=``
     - proved
     - yosys elaborates ``cv_top`` from both trees to the same netlist at 1 MiB and at 64 KiB,
       because the guard is false at both shipped sizes. The check fails if the two sizes give the
       same netlist, which shows that the size reaches it.
   * - M18
     - credit check of ``cv_voter_channel``, ``< DEPTH`` to ``<= DEPTH``
     - proved
     - yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` prove the flattened ``cv_voter``
       (shell ``formal/cv_voter_eq.sv``) equivalent, with every named signal matched except the
       three ``credit_ok`` wires. Each channel's grant already needs its pending count plus the
       queued count below ``DEVICE_QUEUE_DEPTH``, which equals the channel depth, so the credit
       check never decides a grant.
   * - M36
     - discard branch of ``cv_hold_ring``, ``placed_age > commit_age`` to ``>=``
     - proved, under the rollback rule
     - sby proves by induction (``formal/hold_place.sby``, shell ``formal/cv_hold_buffer_eq.sv``)
       that a beat is placed only while ``placed`` is behind ``tail``, assuming that a discard
       comes only when every held write is wholly placed and its OKAY has gone, as the rollback
       sequence requires. One step of the flattened unit and of its mutated copy is then proved
       equal, outputs and next state, from every state that meets the proved properties. The
       rule itself is checked by ``a_discard_after_placed`` in every top-level run. Its
       sequencer part is proved (``discard_after_quiet_drain``, see Formal proofs), and the step
       from the drain flags to the hold buffer's pointers is not. Without it the two differ: a discard in the cycle that places the last beat of an
       uncommitted write leaves the unmutated buffer with ``placed`` one past ``tail`` and an OKAY
       for the discarded write (an sby cover trace).
   * - M33
     - loop bound of ``g_correct`` in ``cv_undo_replay``, ``<`` to ``<=``
     - waived
     - does not build: slang rejects the index one past the row.

Each control was run once by hand: M18's proof fails with the gate check changed to
``< DEPTH - 1``, M17's gate does not elaborate at 32 KiB, and M36's step check fails with the
killed M37 as the gate and with the placement invariants removed.

Rows that came back
~~~~~~~~~~~~~~~~~~~

M05, M06 and M20 left the table when the sequencer was rewritten and their lines were gone, and
M33 left because it does not build. All four are back with their ids and original faults. M20
(the enable of the sequencer's control register tied low) and M33 sit on the present form of
their lines. M06 inverted the test that every enabled lane has halted and now inverts the same
test in ``halt_seen``. M05 inverted the comparison of the next state with the lane-reset state,
which raised every lane reset. That comparison no longer exists, so the same inversion is placed
on the comparison that sends a sequence into the lane-reset step
(``control_d.reset_due != '0``), and this row's fault is rewritten in that sense. Rows whose lines
only moved were pointed at the same text on the new line. No row was redrawn.

Results
~~~~~~~

In the CI run of a clean clone of the current RTL (commit 287489c), ``make mutants`` judged all 50
rows: 46 killed, 3 proved equivalent, 1 waived and no failure. The ``.ci/run`` rehearsal on a
clean clone of commit 23530fb and the run on a clean clone of commit b6e9057, which carry the RTL
and tests of commit f2d6808, before the reset port gate and the mutant rows' moved lines, gave the
same counts.

Some kills are weaker than the count suggests.

- M05 sends an ordinary checkpoint through an empty lane-reset step and flushes a lane that is
  due for reset before its reset. Before the step-order monitor and the step-time check were
  added to the testbench, its row named ``seq_registers`` 311, which the empty step failed. The row now names ``dmr_to_tmr_register`` 276, which the
  step-order monitor fails on the mutated sequencer, and the row was run alone through
  ``scripts/mutants.py`` after the change (killed). Before the monitor's last change, a copy
  built by hand also failed ``ladder_climb_l0`` 701. The script finds a test's area only where the test has a case label of
  its own, so a test that shares its label, such as ``ladder_climb_l0`` or ``replay_log_ce``,
  cannot be named in a row.
- M06 ends a halt step at once when the lanes are slow to halt, and otherwise keeps it to its
  4,106-cycle limit. ``boot_checkpoint`` 301, its former test, failed only through the first
  kind. The row now names ``seq_registers`` 311, in which every halt step is of the second kind,
  and the step-time check fails it: six halt, rollback-halt and reset-wait steps over their
  bounds and no other error, on a copy built by hand and again through ``scripts/mutants.py``
  with the row run alone (killed).
- M20 stops the sequencer at its reset state, so its test runs to the testbench's 400,000-cycle
  watchdog, which takes about eight minutes on a loaded machine.
- M39 sends the lanes the head of the slot-write stage instead of the voted word in the state
  step of a checkpoint or resync. The two differ only while a slot write is held back at the
  word port, which no test arranged until ``resync_slot_contention`` 225. That test gives every
  scratch state word a value of its own, changes 96 unread words in lane 2 during the state step
  of a resync, and starts ring reads back to back until the resync ends. The ring reads share the
  word port with the slot writes, which then wait (84 cycles on seed 225), and the faulty copy
  leaves upset words unrepaired in lane 2 and some words unwritten in every lane. The row was run
  alone through ``scripts/mutants.py`` (killed). The test then runs on to the testbench's cycle
  limit, because the lanes no longer agree.
