# Covellite-TMR

Covellite-TMR is a triple-lane lockstep, voting and rollback safety subsystem for three 64-bit
application-core lanes. Every request the lanes issue is voted 2-of-3 before it leaves on one
128-bit AXI4 manager port, and every response and interrupt goes back to the three lanes at the
same lane-relative cycle. The lanes run up to 3 cycles apart, so a transient shared by all of them
corrupts at most one copy of a beat. A 1 MiB shared SRAM holds SECDED(137,128) codewords, four to
a row and bit-interleaved, and a patrol scrubber walks it. A sequencer repairs one lane forward
(resync) or every lane backward (rollback to the last checkpoint, with a 16 KiB undo log), and a
hold buffer keeps device writes until commit while one lane is retired. The block targets one
450 MHz clock on ASAP7.

```
 lane 0 ─► ingress ─┐                 device queues ┌─► hold buffer ─► egress (3 copies) ─► AXI4
 lane 1 ─► ingress ─┼─► voter ─► router ────────────┤
 lane 2 ─► ingress ─┘    │         │ order tables   └─► SRAM controller ── 8 banks, scrubber
                         │         ▼                            │   ▲
 lanes ◄── replicator ◄── response merge ◄──────────────────────┘   │ hand-off, replay
              ▲    ▲                                            undo log
      sequencer    interrupts          register file (APB4)     reset control (3 copies)
  (checkpoint, resync, rollback over the lanes' state ports)
```

## Features

| feature | state |
|---|---|
| per-lane channel FIFOs with re-alignment of 0 to 3 cycles of skew | built |
| per-beat 2-of-3 vote on AW, W and AR with odd-lane signature, DMR compare, HOLD | built |
| triplicated egress release and output stages, latency exactly S + 3 on an idle channel | built |
| per-ID response order across SRAM and device, no internal wait on device beats | built |
| device queues behind the vote and grants against destination room, so an SRAM beat never delays a device beat | built |
| replication of R, B and interrupt pulses at one lane-relative cycle | built |
| supervisor reset that keeps the egress port legal (owed beats and responses) | built |
| SECDED SRAM, 8 banks, 4-way interleave, correct on read with write-back, power-on fill | built |
| patrol scrubber with multi-bit upset detection | built |
| triplicated configuration and counters with self-voting refresh, APB4 | built |
| triplicated reset synchronizers and supervisor filter | built |
| boot checkpoint, checkpoint and resync (halt, flush, state vote, commit, restart on one cycle) | built |
| rollback (drain, lane reset, undo-log replay, slot load, interrupt redelivery) | built |
| 16 KiB undo log with checked row addresses, correction on replay | built |
| DMR hold buffer with posted OKAY, commit, ordered drain and early release | built |
| recovery registers (CKPT_INTERVAL, LOG_HIGH_WATER, SEQ_CMD, SEQ_STATUS, counters) | built |
| SEFI watchdog and escalation ladder | not built; an odd-lane vote asks for a resync and HOLD for a rollback directly |
| event log ring, error injection | not built |

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file list `rtl/cv_top.f`, lint waivers `rtl/lint.vlt` |
| `dv/` | testbench, C reference model, checkers, SRAM unit testbench, test lists, mutant table |
| `doc/` | interface specification, architecture, design review, protocol models, test plan |
| `model/` | Murphi models of the recovery protocol and the bank pipeline |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/cv_regs.h` | register header for software |

## Use

The test command is `make -j3 ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run`
installs the system packages and calls it. Verilator 5.052, slang, Yosys with `read_slang`, gcc
and Python 3 must be on the path.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 1 MiB and the 64 KiB build |
| `make test` | model self-tests, unit benches (voter, undo log, hold buffer, router queue, lane model), SRAM unit tests (64 KiB and 1 MiB), top-level tests with 4 KiB and 32 KiB lane caches; closes with `N passed, N failed` |
| `make elab` | Yosys reads both builds and finds no latch, loop, undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` to a copy and runs its test |
| `make model` | rumur on both protocol models and on their planted faults (outside CI) |
| `make synth` | full-size (1 MiB) synthesis on ASAP7 and post-synthesis timing (outside CI, needs `FLOW_HOME`) |
| `make pnr` | layout of the 64 KiB build from the same configuration (outside CI) |

The 64 KiB build is the same RTL with `SRAM_BYTES = 65536`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| egress latency variation over 100,000 random transactions with backpressure | 0 cycles | 0 cycles over 208,026 device beats of at least 100,000 transactions; every beat presented at its presentation cycle | `make test` (`egress_latency`) |
| sustained throughput with no backpressure | one beat per cycle on AW, W and AR | 96 AR in 96 cycles, 16 AW in 16, 64 W in 64 | `make test` (`throughput`) |
| recovery, one lane diverged, 32 KiB dirty per lane in external memory, 40-cycle interconnect | 8,000 cycles | 3,614 cycles from the first divergent lane request to the restart | `make test` (`recovery_ext`, 32 KiB list) |
| recovery, as above with the dirty lines in the shared SRAM | 8,000 cycles | 3,577 cycles | `make test` (`recovery_sram`, 32 KiB list) |
| full 1 MiB patrol pass at SCRUB_INTERVAL 1024 | 10 ms | 2,096,436 cycles, 4.66 ms | `make test` (SRAM `patrol_pass`) |
| patrol share of bank cycles at SCRUB_INTERVAL 1024 | at most 1/64 | 1/1024 | `make test` (SRAM `patrol_share`) |
| undo-log replay of 256 entries | | 517 cycles through the SRAM replay slot | `make test` (undo-log bench) |
| single-lane upsets masked without rollback | 99 % | not measured, classification run not built | |
| cells, 1 MiB build | | 387,581 cells, 462,707 um2 with the macros; three copies of every triplicated register (172 each) | `make synth` |
| clock, 1 MiB build, slow corner, data paths after the floorplan repair | 450 MHz (2,220 ps) | missed: worst setup slack -306.3 ps (total -79.8 ns), on the SRAM bank address behind the corrected AR queue head; -684.3 ps with the unbuffered reset tree included | `make synth` |
| layout of the 64 KiB build | every net routed, no DRC or slack violation | not run | `make pnr` |
| mutants | 30 drawn, at most 2 waived | 38 rows: 30 killed, 2 waived (M17, M36), 6 survive and stand as known issues | `make mutants` |

The recovery figures are the same on the three seeds of each test, because the scripted program
that dirties the lines does not depend on the seed.

## Known issues

Each line is a feature not yet built, a missed target or a failing test kept in the suite.

| item | reason |
|---|---|
| SEFI watchdog and escalation ladder | not built. Heartbeats are re-aligned and not checked, an odd-lane vote asks for a resync of its lane and HOLD for a rollback, with no episode count or rung |
| event log ring and error-injection registers | not built. Events are counted in registers only |
| classification target (99 % masked) | not measured, because the campaign needs the watchdog |
| top-level tests that fail on the reference model | `retire_lane`, `held_write_after_retire`, `dmr_to_tmr_drain`, `rollback_restart_drain`, `supervisor_reset_keeps_held`, `dr11_rollback_draining`, `dr13_posted_okay` and `dmr_to_tmr_register`: the cycle model has no DMR hold buffer on its egress path, so it expects held device writes at P with egress ID bit 4 clear. Each test's own checks pass; the reason of each is in `dv/tests/tests.list` |
| `boot_missed_step` (three seeds) | the reference model expects STATUS.DMR set while a lane is left out of the vote inside the boot checkpoint; the specification now says DMR marks a retired lane only. The test's own checks (lane reset, load of the 512 voted words, commit, lockstep run) pass |
| bank model: the write-back drop rule | never acts in the modelled pipeline, so no planted fault shows it can fail |
| `make pnr` not run | the 64 KiB build is far above the 40,000 cells a whole-block layout takes here, and the unit-by-unit layout configuration is not written |
| cell count | far above the 55,000 planned. Most sit in the lane FIFOs, the three copies of the egress stages and control state, the device queues, and the SRAM queues and row pipeline |
| clock target missed | the SRAM bank address path fails by 306 ps at the slow corner, because the check bits added to the SRAM request queues are corrected at the queue head in the same cycle that arbitrates and drives the macro address. Registering the corrected head costs a cycle of SRAM latency and is not done. The corrected-copy counter path that failed by 418 ps before is fixed |
| synthesis timing | measured after the floorplan repair and before placement with the reset tree cut, because its nets are unbuffered then; wire load is estimated and no layout timing exists |
| formal proofs and coverage | the 2-of-3 release and single-release proofs (SymbiYosys) and the coverage target are not written yet. `doc/testplan.rst` names the cover points, none measured |
| stray responses during the supervisor-reset drain | the egress judges "nothing open" from total counts, not per ID, so a response of an ID with nothing open is counted as dropped while another ID is owed |
| single-copy logic | the ID, response and last fields of buffered egress R beats, the merged strobes in the write-merge slots and the row pipeline's data stages are single copies |
| testbench reach | the mixed SRAM and device random test with egress backpressure that measures every device beat, HOLD with full device and SRAM W queues, and lanes past 16 outstanding have no test; the testbench is compiled without Verilator's lint warnings |
| state-word throughput | checkpoint-slot writes take about 2.9 cycles each on the SRAM word port, so the state step takes about 1,480 cycles instead of about 1,040 |
| gate-level simulation | the synthesized netlist has not been simulated, so the reset-from-X check of the netlist in Icarus is not done |
| surviving mutants | M08, M10, M18, M19, M25, M42 are killed by no test; each gap is named in `dv/mutant_notes.tsv` |
