# Covellite-TMR

Covellite-TMR is a triple-lane lockstep, voting and rollback safety subsystem for three 64-bit
application-core lanes. Every request the lanes issue is voted 2-of-3 before it leaves on one
128-bit AXI4 manager port, and every response and interrupt goes back to the three lanes at the
same lane-relative cycle. The lanes run up to 3 cycles apart, so a transient shared by all of them
corrupts at most one copy of a beat. A 1 MiB shared SRAM holds SECDED(137,128) codewords, four to
a row and bit-interleaved, and a patrol scrubber walks it. The block targets one 450 MHz clock on
ASAP7.

```
 lane 0 ─► ingress ─┐                               ┌─► egress (3 copies) ──► voted AXI4
 lane 1 ─► ingress ─┼─► voter ─► router ────────────┤
 lane 2 ─► ingress ─┘    │         │ order tables   └─► SRAM controller ── 8 banks, scrubber
                         │         ▼                            │
 lanes ◄── replicator ◄── response merge ◄───────────────────────┘
              ▲    ▲
      sequencer    interrupts          register file (APB4)     reset control (3 copies)
```

## Features

| feature | state |
|---|---|
| per-lane channel FIFOs with re-alignment of 0 to 3 cycles of skew | built |
| per-beat 2-of-3 vote on AW, W and AR with odd-lane signature, DMR compare, HOLD | built |
| triplicated egress release and output stages, latency exactly S + 3 on an idle channel | built |
| per-ID response order across SRAM and device, no internal wait on device beats | built |
| replication of R, B and interrupt pulses at one lane-relative cycle | built |
| supervisor reset that keeps the egress port legal (owed beats and responses) | built |
| SECDED SRAM, 8 banks, 4-way interleave, correct on read with write-back, power-on fill | built |
| patrol scrubber with multi-bit upset detection | built |
| triplicated configuration and counters with self-voting refresh, APB4 | built |
| triplicated reset synchronizers and supervisor filter | built |
| boot sequence (lanes released from halt at one lane-relative cycle) | built |
| checkpoint, resync, rollback, undo log, DMR hold buffer | not built |
| SEFI watchdog and escalation ladder, event log ring, error injection | not built |

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file list `rtl/cv_top.f`, lint waivers `rtl/lint.vlt` |
| `dv/` | testbench, C reference model, checkers, SRAM unit testbench, test lists, mutant table |
| `doc/` | interface specification, architecture, design review, protocol models |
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
| `make test` | model self-tests, voter unit test, SRAM unit tests (64 KiB and 1 MiB), top-level tests; closes with `N passed, N failed` |
| `make elab` | Yosys reads both builds and finds no latch, loop, undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` to a copy and runs its test |
| `make model` | rumur on both protocol models and on their planted faults (outside CI) |
| `make synth` | full-size (1 MiB) synthesis on ASAP7 and post-synthesis timing (outside CI, needs `FLOW_HOME`) |
| `make pnr` | layout of the 64 KiB build from the same configuration (outside CI) |

The 64 KiB build is the same RTL with `SRAM_BYTES = 65536`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| egress latency variation over 100,000 random transactions with backpressure | 0 cycles | 0 cycles over 102,590 transactions (209,911 beats); every beat presented at its presentation cycle | `make test` (`egress_latency`) |
| sustained throughput with no backpressure | one beat per cycle on AW, W and AR | 96 AR in 96 cycles, 16 AW in 16, 64 W in 64 | `make test` (`throughput`) |
| full 1 MiB patrol pass at SCRUB_INTERVAL 1024 | 10 ms | 2,096,436 cycles, 4.66 ms | `make test` (SRAM `patrol_pass`) |
| patrol share of bank cycles at SCRUB_INTERVAL 1024 | at most 1/64 | 1/1024 | `make test` (SRAM `patrol_share`) |
| recovery within 8,000 cycles | 8,000 cycles | not measured, recovery not built | |
| single-lane upsets masked without rollback | 99 % | not measured, classification run not built | |
| cells, 1 MiB build | | 270,077 cells, 439,287 um2 with 120 macros; three copies of every triplicated register | `make synth` |
| clock, 1 MiB build, slow corner, after the floorplan repair | 450 MHz (2,220 ps) | worst setup slack +55.8 ps, no negative slack | `make synth` |
| layout of the 64 KiB build | every net routed, no DRC or slack violation | not run | `make pnr` |
| mutants | 30 drawn, at most 2 waived | 24 killed, 1 waived (M17), 5 survive and stand as known issues | `make mutants` |

## Known issues

Each line is a feature not yet built, a missed target or a failing test kept in the suite.

| item | reason |
|---|---|
| checkpoint, resync, rollback, undo log and DMR hold buffer | not built. No state-port request is issued, HOLD lasts until a reset and raises the full-reset request |
| SEFI watchdog and escalation ladder | not built. Heartbeats are re-aligned and not checked |
| event log ring and error-injection registers | not built. Events are counted in registers only |
| recovery target (8,000 cycles) and classification target (99 % masked) | not measured, because recovery is not built |
| recovery protocol cases `held_write_after_retire`, `dmr_to_tmr_drain`, `rollback_restart_drain`, `supervisor_reset_keeps_held` | found by the recovery model; no RTL to run them on yet |
| bank model: the write-back drop rule | never acts in the modelled pipeline, so no planted fault shows it can fail |
| `make pnr` not run | the 64 KiB build has about 268,000 cells, far above the 40,000 cells a whole-block layout takes here, and the unit-by-unit layout configuration is not written |
| cell count | 270,077 cells at 1 MiB against about 55,000 planned. Most sit in the lane FIFOs, the three copies of the egress stages and control state, and the SRAM queues and row pipeline |
| synthesis timing | measured after the floorplan repair and before placement, so wire load is estimated; no layout timing exists |
| formal proofs and coverage | the 2-of-3 release and single-release proofs (SymbiYosys) and the coverage target are not written yet |
| stray responses during the supervisor-reset drain | the egress judges "nothing open" from total counts, not per ID, so a response of an ID with nothing open is counted as dropped while another ID is owed |
| single-copy logic | the `sys_irq_i` synchronizer, the ID, response and last fields of buffered R beats, and addresses, strobes and IDs in the SRAM queues are single copies |
| SRAM stage-1 freeze | while a logged row write waits for the hand-off, the bank's read data is assumed to hold; true of the model, not checked on the ASAP7 macros |
| testbench reach | each test runs on one seed, the interconnect model never runs at 40 cycles of latency, its SLVERR knob is unused, and the testbench is compiled without Verilator's lint warnings |
| gate-level simulation | the synthesized netlist has not been simulated, so the reset-from-X check of the netlist in Icarus is not done |
| surviving mutants M03, M10, M18, M19, M25 | no test kills them yet; each gap is named in `dv/mutant_notes.tsv` |
