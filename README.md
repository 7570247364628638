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
| supervisor reset that keeps the egress port legal (owed beats and responses, judged per ID) | built |
| SECDED SRAM, 8 banks, 4-way interleave, correct on read with write-back, power-on fill | built |
| check bits on the SRAM queue fields and the router's parked SRAM reads; an uncorrectable entry is never performed and posts `QUEUE_UE` (a lost W beat answers SLVERR and asks for a rollback, any other lost entry raises the full-reset request) | built |
| byte parity on SRAM write data from its source to the re-encoding merge and an old-row check before the row write; an upset write is dropped with `QUEUE_UE` 7, SLVERR or an error answer, and so is a write that took its row from it | built |
| SRAM word port at one request per cycle, with word writes to one row chained through the row pipeline | built |
| patrol scrubber with multi-bit upset detection | built |
| triplicated configuration and counters with self-voting refresh, APB4 | built |
| triplicated reset synchronizers and supervisor filter | built |
| boot checkpoint, checkpoint and resync (halt, flush, state vote, commit, restart on one cycle) | built |
| rollback (drain, lane reset, undo-log replay, slot load, interrupt redelivery) | built |
| 16 KiB undo log with checked row addresses, correction on replay, rows with an uncorrectable codeword logged as read with per-codeword syndrome marks | built |
| DMR hold buffer with posted OKAY, commit, ordered drain and early release | built |
| SEFI watchdog: strikes from odd-lane votes, heartbeats, timeouts, missed steps and low RREADY or BREADY | built |
| escalation ladder (resync, lane reset, retirement to DMR and full-reset request) within RECOVERY_WINDOW | built |
| event log: 128-bit records into an 8 KiB ring in the SRAM system area, drop and wrap counts | built |
| error injection behind an unlock key (lane beats, SRAM writes, TMR registers, undo entries, heartbeats) | built |
| register file with every counter, status and configuration register of the map, `sw/cv_regs.h` | built |

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file list `rtl/cv_top.f`, lint waivers `rtl/lint.vlt` |
| `dv/` | testbench, C reference model, checkers and cover points, unit benches, test lists, mutant table |
| `formal/` | SymbiYosys harnesses and their `.sby` files |
| `doc/` | interface specification, architecture, design review, protocol models, test plan |
| `model/` | Murphi models of the recovery protocol and the bank pipeline |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/cv_regs.h` | register header for software |

## Use

The test command is `make -j$(nproc) ci`, which runs `lint`, `test`, `elab`, `mutants`, `formal` and
`coverage`, and ends with a table of the wall-clock seconds of each job (lint, each bench
build, each test list, the whole test run, elab, mutants, formal and coverage), which overlap
because the jobs run side by side. `.ci/run` installs the system packages and calls it. Verilator 5.052 with
`verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla and ABC, gcc and
Python 3 must be on the path.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 1 MiB and the 64 KiB build |
| `make test` | model self-tests, unit benches (voter, router queue, undo log, hold buffer, event log, register file, watchdog, reset control, lane model), the 1 MiB SRAM test, the long latency and classification runs of `dv/tests/tests_long.list`, and the first seed of each test name in the top-level (`dv/tests/tests.list`), 32 KiB and 64 KiB SRAM lists; every RTL bench counts coverage except the long runs, which use builds without counters (the classification and mixed-traffic runs each on a build of their own test area); prints the wall-clock time of each list and closes with `N passed, N failed` |
| `make regress` | `make test` with every seed of every list, the second and third seeds of the top-level, 32 KiB, SRAM and latency tests included, and the hold-buffer proof at 4 writes and 8 beats (`hold_order_wide`), all outside CI |
| `make elab` | Yosys reads both builds and finds no latch, loop, undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` to a copy and runs its test; a top-level row builds the bench with only the test area that holds its test; a row noted as proved in `dv/mutant_notes.tsv` is proved equivalent again by yosys or SymbiYosys on its copy; prints the counts |
| `make formal` | SymbiYosys on the voter, egress stage, egress port, hold buffer, response merge and sequencer properties, at most one run per core, the long ones first |
| `make coverage` | runs `make test` and merges its line, branch and cover-point counts; fails below 90 % of lines or branches, on a cover point that no run hit unless `dv/cover_point_exclusions.txt` lists it with a reason, and on a cover point named in `doc/testplan.rst` that is not written |
| `make model` | rumur on both protocol models and on their planted faults (outside CI) |
| `make synth` | full-size (1 MiB) synthesis on ASAP7 and post-synthesis timing (outside CI, needs `FLOW_HOME`) |
| `make netlist` | synthesis of the 64 KiB build with its cells by unit and by part of the split units (outside CI, needs `FLOW_HOME`); `UNIT=<instance>` synthesizes one unit or part alone, as `make pnr` does, with its cells by part |
| `make budgets` | port budgets of the units (`syn/port_budgets.tcl`) from the timing of the `make netlist` netlist (outside CI) |
| `make pnr` | with `UNIT=<instance>`, one unit or part of `UNITS` or `PARTS` in `syn/config.mk` synthesized and laid out alone, with its port budgets, the copy stripes and the report of `syn/report.py` (setup and hold at both corners, DRC count), failing on any miss; without `UNIT`, the cell table of the whole build and then every unit and part, `PNR_JOBS` side by side (one per 10 GB of memory), each to its end, with a summary line for each and a failure at the end if any missed. It does not pass today (Layout results) (outside CI, needs `FLOW_HOME`) |
| `make copy_distance` | with `UNIT=<instance>`, the distance between the closest flops of two copies of each triplicated register and synchronizer in that unit's `make pnr` layout (`COPY_ODB=3_place.odb` for the placed one), the five closest registers and the count below `COPY_DISTANCE_UM` of `syn/config.mk`; fails on a register below it, a unit with no triplicated register, a copy it cannot name or a flop not placed (outside CI, needs OpenROAD) |
| `make gls` | Icarus run of the `make netlist` netlist from unknown flops and RAM contents through reset, checking the control outputs for unknown values (outside CI, needs `FLOW_HOME`) |
| `make gls_rtl` | the same reset check on the RTL, which yosys reads into generic cells that also start unknown; needs no flow and runs in one to two minutes (outside CI) |
| `make gls_test` | the top-level testbench on the `make netlist` netlist in Verilator, with the cells written from their Liberty functions by `scripts/gls_cells.py`; runs one test, `GLS_TEST` with seed `GLS_SEED` (by default `irq_same_cycle` 61), and passes on its `PASS` line (outside CI, needs `FLOW_HOME`) |

The 64 KiB build is the same RTL with `SRAM_BYTES = 65536`.

## Measured results

The figures below that name no other commit were measured on the RTL, testbench and proofs of
commit f2d6808, which the clean clones of commits 23530fb, b6e9057 and 3e285dc named below carry
unchanged (they differ from it only in the layout scripts and their make target). The current RTL
(commit 287489c) differs from it only in the reset port gate (`rst_gate_no`, Port budgets), with
its benches and proof harnesses driving the new input. A figure measured on other RTL names its
commit.

| figure | target | measured | make target |
|---|---|---|---|
| egress latency variation over 100,000 random transactions with backpressure | 0 cycles | 0 cycles over 208,347 device beats on seed 93 in a rehearsal of `.ci/run` on a clean clone of commit 23530fb, every beat presented at its presentation cycle. Seeds 1093 and 2093 (208,531 and 207,980 beats, 0 cycles) were measured on the RTL of commit 1b82998 | `make test` (`egress_latency` 93), `make regress` (1093, 2093) |
| sustained throughput with no backpressure | one beat per cycle on AW, W and AR | 96 AR in 96 cycles, 16 AW in 16, 64 W in 64 | `make test` (`throughput`) |
| recovery, one lane diverged, 32 KiB dirty per lane in external memory, 40-cycle interconnect | 8,000 cycles | 3,203 cycles at worst from the first divergent lane request to the restart, over seeds 201, 202 and 203 (3,203, 3,167 and 3,167 cycles; 201 in a rehearsal of `.ci/run` on a clean clone of commit 23530fb, 202 and 203 on the RTL of commit 88057d3). Each seed chooses the line addresses and their order, the upset line, word and bit and the background traffic, and the upset lane is the seed modulo 3 | `make test` builds `build/tb_l1_32k/Vcv_tb_top` and runs `recovery_ext` 201 from `dv/tests/tests_l1_32k.list`, `make regress` runs 202 and 203 too |
| recovery, as above with the dirty lines in the shared SRAM | 8,000 cycles | 3,130 cycles at worst, over seeds 211, 212 and 213 (3,130 cycles on each; 211 in a rehearsal of `.ci/run` on a clean clone of commit 23530fb, 212 and 213 on the RTL of commit 88057d3) | as above (`recovery_sram` 211 in `make test`, 212 and 213 in `make regress`) |
| full 1 MiB patrol pass at SCRUB_INTERVAL 1024 | 10 ms | 2,096,436 cycles, 4.66 ms | `make test` (SRAM `patrol_pass`) |
| patrol share of bank cycles at SCRUB_INTERVAL 1024 | at most 1/64 | 1/1024 | `make test` (SRAM `patrol_share`) |
| undo-log replay of 256 entries | | 517 cycles through the SRAM replay slot | `make test` (undo-log bench) |
| checkpoint state step, 512 state words | | 1,035 cycles in the boot checkpoint, slot writes 2.00 cycles apart, paced by the state port (1,484 cycles and 2.87 before word writes to one row were chained); the SRAM word port alone takes 64 writes to 8 rows at 1.00 cycle each | `make test` (`sram_state_rate` 109, SRAM `word_rate`) |
| single-lane upsets masked without rollback, 1,024 upsets on fixed seeds | 99 %, no data corruption | 1,024 of 1,024 (100 %) masked, no rollback, full reset, corruption or hang: parts 401 to 408 in a rehearsal of `.ci/run` on a clean clone of commit 23530fb | `make test` (`classify` 401 to 408) |
| RTL line and branch coverage, after 3 excluded ranges | 90 % each | lines 98.2 % (2,121 of 2,159), branches 98.3 % (812 of 826); 272 of 275 cover points hit, and 161 of the 162 cover point names of `doc/testplan.rst` written; the other 3 points and 1 name are listed by name with their reasons (Known issues, coverage). From `make coverage` in the `.ci/run` of a clean clone of the current RTL (commit 287489c) | `make coverage` |
| formal proofs | ordering, ownership, nothing lost or duplicated | 161 properties and cover points pass in `make formal` in a rehearsal of `.ci/run` on a clean clone of commit 23530fb (1,198 s CPU, the longest proof 485 s of its 3,600 s limit beside layouts): the voter rule proved unbounded for one channel and the whole voter, the egress stage proved, single release on the whole egress port proved unbounded by `abc pdr` at 2 open bursts of 1 or 2 beats and 2 IDs, single release at the hold buffer's device side proved unbounded by k-induction at 2 writes and 2 beats (and at 4 writes and 8 beats in `make regress`, proved once in 2,918 s on the RTL of commit 627f1fe and not run since), the last beat of a committed write leaving within its bound proved at 2 writes and 2 beats, the rollback rule proved unbounded on the sequencer, and the step from idle order tables to answered device writes proved on the response merge and bounded at depth 12 on the hold buffer | `make formal`, `make regress` |
| mutants | 30 drawn, at most 2 waived | 50 rows, half in control logic: 46 killed, 3 proved equivalent by a tool in every run (M17, M18, M36) and 1 waived because it does not build (M33), in the same rehearsal of `.ci/run` (commit 23530fb). Details and the weaker kills in `doc/testplan.rst` (Mutants) | `make mutants` |
| CI run (`.ci/run` on a clean clone) | about 30 minutes | missed. On eight cores with nothing beside it, a clean clone of commit b6e9057 took 2,293 s (38 minutes) and 285 minutes of user CPU, and a few hours later one of commit 3e285dc, which differs only in documents, took 5,344 s (89 minutes) and 666 minutes of user CPU, with test 4,507 s, mutants 3,210 s and formal 356 s of wall time side by side. The same work took 2.3 times the CPU time in the second run, and the cause was not looked into. The rehearsal of commit 23530fb that the rows above name took 4,792 s and 368 minutes of user CPU beside two to four layouts of two cores each. A clean clone of the current RTL (commit 287489c) took 6,914 s and 522 minutes of user CPU beside `make budgets`, `make synth` and two to three layouts. The runs of b6e9057, 3e285dc and 287489c passed, each with lint and elab clean, unit benches 49 passed, test 340 passed and 0 failed, formal 161 passed and mutants 46 killed, 3 proved and 1 waived. A two-core machine was not timed (Known issues, CI run time) | `.ci/run` |
| cells, 1 MiB build | | 449,091 cells, 471,744 um2 with the macros (three copies of each of the 259 triplicated registers, each with its flops), on the current RTL (commit 287489c) | `make synth` |
| clock, 1 MiB build, slow corner, data paths after the floorplan repair | 450 MHz (2,220 ps) | met before placement: worst data-path setup slack +100.7 ps, no negative data-path slack, on the current RTL (commit 287489c), with the paths through the reset nets cut | `make synth` |
| layout of the 64 KiB build, unit by unit | every net routed, no DRC or slack violation | missed. In the latest layout of each unit and part, 7 of the 44 meet every figure (the event log on the current RTL, the other six on RTL f2d6808). 2 more, on RTL 2cabeff, meet every figure that their layouts checked, which did not include hold at block outputs. 14 route every net with no DRC error but miss setup by 15.4 to 1,055.5 ps: 10 of them (9 on RTL f2d6808, the replicator on 8a92665) meet hold at both corners, and 4 on RTL 2cabeff meet it where it was checked, which was not at block outputs. 9 stopped before routing ended (the register file and egress among them, on the current RTL), and 12 have none. See Layout results | `make pnr`, `make pnr UNIT=...` |
| separation of the copies of each triplicated register and synchronizer in layout | 5 um, our assumption (Copy separation) | met on the three units measured with the copy stripes: 8.42 um at the closest in `u_replicator` (RTL 8a92665), 6.48 um in `u_voter` and 5.99 um in `u_reset_ctrl` on its larger core, against 0.27 um without stripes in every unit measured (replicator, reset controller, register file and egress on RTL 8a92665, voter, response merge and sequencer on f2d6808). The other units laid out with the stripes were not measured (Known issues, copy separation) | `make copy_distance UNIT=...` |
| gate-level simulation, 64 KiB netlist | from X in Icarus, every control output known after reset, and one top-level test passes | 72,000 checks over 4,000 cycles with no unknown on the netlist of commit 2cabeff. `make gls_test` last ran on the netlist of commit 8c97f1e (`irq_same_cycle` 61 passed) and was not run on that of 2cabeff. Neither has been run on the netlist of the current RTL | `make gls`, `make gls_test` |
| cells, 64 KiB build | | 445,892 standard cells and 28 macros, 134,955 um2 with the macros, RTL of commit 2cabeff | `make netlist` |

## Simulation speed

The top-level testbench spends nearly all its time in Verilator's evaluation of the design and
its bound checkers. In profiles of `traffic_s0` 11 and `classify` 401 on the bench without
counters (perf and callgrind), the reference-model calls, the scoreboard, string formatting and
memory allocation took under 2 % together. Verilator also evaluates much of the combinational
logic a second time in its active region at each clock edge, which we attribute to the nets that
test processes force, write or wait on. That share was 41 % of the instructions of `traffic_s0`
11 on the full bench and 20 % of `classify` 401 on a build that holds the classification area
only, which carries the processes of that one area.

`make test` therefore runs the classification and mixed-traffic long runs on builds of their own
test area (`build/tb_long_classify`, `build/tb_long_mixed`), compiled at -O2. Their output is
identical to the full bench's, bit for bit apart from Verilator's own wall-clock lines, on the full
runs below. The figures are CPU seconds of one run alone on this eight-core machine, beside other
jobs, on the RTL of commit 280efd5. Each pair was run at a like load, because under a heavier load
the same run took up to 45 % more CPU time (228 s for the classification part and 389 s for mixed
traffic on the full bench). With these builds the whole of `dv/tests/tests_long.list` passed through
`scripts/run_tests.py` with two jobs in 765 s (1,485 s summed over its ten runs), every
classification part masking 128 of 128 upsets.

| test | cycles | full bench, CPU s (cycles/s) | own-area build at -O2, CPU s (cycles/s) | speed-up |
|---|---|---|---|---|
| `classify` 401 (`+upsets=128`) | 673,146 | 159 (4,230) | 83 (8,080) | 1.9 |
| `classify` 401 (`+upsets=16`), two runs each, interleaved | 104,693 | 22.1 and 26.3 (4,740 and 3,980) | 10.9 and 11.3 (9,600 and 9,270) | 2.0 to 2.4 |
| `mixed_traffic` 401 | 1,229,720 | 261 (4,700) | 168 (7,310) | 1.55 |
| `mixed_traffic` 401 (`+insns=4000`, which fails the test's own totals), two runs each, interleaved | 134,818 | 26.9 and 29.7 (5,020 and 4,540) | 17.5 and 17.8 (7,720 and 7,570) | 1.5 to 1.7 |
| `traffic_s0` 11, own-area build at -O1 | 52,655 | 16.3 to 18.0 (3,230 to 2,930) | 7.6 (6,960) | 2.2 to 2.4 |

`traffic_s0` runs on the counting build in `make test`, so its row only shows the effect of the
area; the counting builds still hold every area. At -O2 instead of -O1 the classification build
ran 13 % faster and took 24 s more CPU time to compile (78 s instead of 54 s), while the full
bench took 232 s instead of 149 s, so the other builds stay at -O1. Verilator's own -O3 made no
difference. On the counting build, an upset-area build ran `upset_aw_l0` 31, `upset_pc_l1` 41
and `hold_full_w_queues` 601 only 1.3 to 1.4 times faster, with the same output. The first seeds
of the top-level list take about 10 s each, which does not repay nine more counting builds of
about 80 CPU seconds each, so they stay on the full counting build.

In a run of `.ci/run` with these builds on a clean clone of commit be53b57, with nothing beside it,
the ten long runs took 180 to 453 s each (the classification parts 180 to 220 s, `mixed_traffic` 401
453 s), where earlier CI runs took 740 to 938 s and 1,520 s beside other work. The whole run took
1,205 s, and its formal job (1,108 s) set its end. The later CI runs, one of them on the current
RTL, are in Measured results. A two-core machine was not timed.

## Synthesis and layout

Synthesis keeps every top-level instance of `cv_top` as a module of its own, and so it does
with the children of the three units and of the one part that are too large for one layout (the
`PARTS` list of `syn/config.mk`). Cells inside a unit or part may be flattened into it, except
the three copies of every triplicated register, which keep their own modules. `make netlist`
synthesizes the 64 KiB build and prints the table below (standard cells without the macros),
here from the RTL of commit 2cabeff, before the lane-write keep rule of the row control part and
the sequencer's request fix. The 1 MiB build differs in the SRAM controller and its macros.

| unit instance | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_reset_ctrl` | `cv_reset_ctrl` | 71 | 21 | 0 |
| `g_ingress[0].u_ingress` | `cv_lane_ingress` | 16,244 | 2,863 | 0 |
| `g_ingress[1].u_ingress` | `cv_lane_ingress` | 16,178 | 2,863 | 0 |
| `g_ingress[2].u_ingress` | `cv_lane_ingress` | 16,234 | 2,863 | 0 |
| `u_voter` | `cv_voter` | 16,363 | 1,897 | 0 |
| `u_router` | `cv_router` | 55,225 | 9,046 | 0 |
| `u_hold_buffer` | `cv_hold_buffer` | 47,450 | 5,560 | 1 |
| `u_egress` | `cv_egress` | 24,375 | 3,520 | 0 |
| `u_resp_merge` | `cv_resp_merge` | 12,879 | 1,676 | 0 |
| `u_replicator` | `cv_replicator` | 10,591 | 1,143 | 0 |
| `u_sequencer` | `cv_sequencer` | 32,671 | 5,691 | 0 |
| `u_sram_ctrl` | `cv_sram_ctrl` | 129,472 | 16,803 | 24 |
| `u_undo_log` | `cv_undo_log` | 12,725 | 2,013 | 3 |
| `u_watchdog` | `cv_watchdog` | 6,656 | 1,139 | 0 |
| `u_word_arb` | `cv_word_arb` | 645 | 54 | 0 |
| `u_event_log` | `cv_event_log` | 16,491 | 3,492 | 0 |
| `u_regfile` | `cv_regfile` | 31,622 | 3,645 | 0 |
| (top level and anything not listed) | cv_top | 0 | 0 | 0 |
| total |  | 445,892 | 64,289 | 28 |

The router, the hold buffer and the SRAM controller are laid out by their parts instead, and so
is the SRAM controller's row pipeline. The parts' widths in `PARTS` are the sizes of the types
that the parent passes, written out as numbers. From the same `make netlist`:

| u_router part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_router.u_ctrl` | `cv_router_ctrl` | 2,653 | 0 | 0 |
| `u_router.u_ar_queue` | `cv_router_queue` | 10,007 | 1,881 | 0 |
| `u_router.u_aw_queue` | `cv_router_queue` | 10,007 | 1,881 | 0 |
| `u_router.u_w_queue` | `cv_router_queue` | 20,135 | 3,729 | 0 |
| `u_router.u_ar_table` | `cv_router_ar_table` | 12,414 | 1,555 | 0 |
| (own logic of u_router) |  | 9 | 0 | 0 |

| u_hold_buffer part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_hold_buffer.u_beats` | `cv_hold_beats` | 3,945 | 519 | 1 |
| `u_hold_buffer.u_control` | `cv_hold_control` | 16,347 | 1,714 | 0 |
| `u_hold_buffer.u_payload` | `cv_hold_payload` | 26,633 | 3,327 | 0 |
| (own logic of u_hold_buffer) |  | 525 | 0 | 0 |

| u_sram_ctrl part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_sram_ctrl.u_fill` | `cv_sram_fill` | 140 | 27 | 0 |
| `u_sram_ctrl.u_read_pipe` | `cv_sram_read_pipe` | 15,233 | 2,618 | 0 |
| `u_sram_ctrl.u_write_merge` | `cv_sram_write_merge` | 33,673 | 6,329 | 0 |
| `u_sram_ctrl.u_word_slot` | `cv_sram_queue` | 2,836 | 366 | 0 |
| `u_sram_ctrl.u_rec_slot` | `cv_sram_queue` | 892 | 206 | 0 |
| `u_sram_ctrl.u_replay_slot` | `cv_sram_queue` | 2,303 | 623 | 0 |
| `u_sram_ctrl.u_scrubber` | `cv_scrubber` | 1,740 | 264 | 0 |
| `u_sram_ctrl.u_row_pipe` | `cv_sram_row_pipe` | 43,725 | 6,182 | 0 |
| `u_sram_ctrl.u_arb` | `cv_sram_arb` | 37 | 3 | 0 |
| `u_sram_ctrl.u_bank_mux` | `cv_sram_bank_mux` | 18,726 | 18 | 0 |
| `u_sram_ctrl.u_report` | `cv_sram_report` | 441 | 167 | 0 |
| `u_sram_ctrl.g_bank[0].u_bank` | `cv_sram_bank` | 1,215 | 0 | 3 |
| `u_sram_ctrl.g_bank[1].u_bank` | `cv_sram_bank` | 1,215 | 0 | 3 |
| `u_sram_ctrl.g_bank[2].u_bank` | `cv_sram_bank` | 1,215 | 0 | 3 |
| `u_sram_ctrl.g_bank[3].u_bank` | `cv_sram_bank` | 1,216 | 0 | 3 |
| `u_sram_ctrl.g_bank[4].u_bank` | `cv_sram_bank` | 1,215 | 0 | 3 |
| `u_sram_ctrl.g_bank[5].u_bank` | `cv_sram_bank` | 1,216 | 0 | 3 |
| `u_sram_ctrl.g_bank[6].u_bank` | `cv_sram_bank` | 1,216 | 0 | 3 |
| `u_sram_ctrl.g_bank[7].u_bank` | `cv_sram_bank` | 1,217 | 0 | 3 |
| (own logic of u_sram_ctrl) |  | 1 | 0 | 0 |

| u_sram_ctrl.u_row_pipe part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_sram_ctrl.u_row_pipe.u_control` | `cv_sram_row_control` | 8,024 | 1,335 | 0 |
| `u_sram_ctrl.u_row_pipe.u_fetch` | `cv_sram_row_fetch` | 12,211 | 2,320 | 0 |
| `u_sram_ctrl.u_row_pipe.u_merge` | `cv_sram_row_merge` | 22,346 | 2,356 | 0 |
| `u_sram_ctrl.u_row_pipe.u_b_queue` | `cv_sram_queue` | 1,144 | 171 | 0 |
| (own logic of u_sram_ctrl.u_row_pipe) |  | 0 | 0 | 0 |

Each parent holds only its parts and wires. The 9 cells of the router's own logic and the 525 of
the hold buffer's are buffers on nets that pass between parts or ports, and the one cell of the
SRAM controller's own module is a tie cell for the address bits above the SRAM size. Every part
is under 30,000 cells except the SRAM write merge (33,673). A unit or part synthesized alone, as
`make pnr` does, comes out a little different; `make netlist UNIT=<instance>` runs that synthesis
and prints its cells by part.

Every remaining path from an input of a hold-buffer part straight to one of its outputs is listed
here. Each carries a handshake or the copies that pass in TMR mode, where a beat leaves in the
cycle it arrives (egress timing in the interface specification).

| part | from | to | reason |
|---|---|---|---|
| `u_control` | voted AW length, `dmr`, `rst_gate_ni`, `discard`, device AW ready | voted AW ready | a direct AW is taken in the cycle the egress takes it, and a held AW's room depends on its length |
| `u_control` | voted AW valid and length, `dmr`, `rst_gate_ni`, `discard` | device AW valid | a direct AW is passed in the cycle it arrives |
| `u_control` | voted AW copies | device AW copies | the three copies of a direct AW pass unvoted and unregistered |
| `u_control` | voted W valid, beat store output valid | device W valid | a direct W beat is passed in the cycle it arrives |
| `u_control` | device W ready, beat store output valid, `rst_gate_ni` | voted W ready | a direct W beat is taken in the cycle the egress takes it |
| `u_control` | egress B valid, held flag and B fields, `rst_gate_ni` | merge B valid and B fields | the B of a direct write goes to the merge in the cycle it arrives, and a posted OKAY yields to it |
| `u_control` | egress B held flag, merge B ready | egress B ready | a held B is always taken, a direct B when the merge takes it |
| `u_payload` | `rst_gate_ni` | event valid | a `HELD_B_ERROR` event waits while the register file is in reset |
| `u_beats` | voted W copies | device W copies | the three copies of a direct W beat pass unvoted and unregistered |

The issue register of the control part copies the payload of the next AW to send a cycle ahead,
so a drained AW leaves at the same cycle as before. A `HELD_B_ERROR` event is posted one cycle
later than before, because the failed write's slot is registered in the control part before the
payload part reads the address, and the hold buffer's correction flag rises one cycle later,
because the parts' flags are gathered in a register. The interface specification gives neither
a cycle, and the hold bench and the top-level hold, DMR and held-write tests pass unchanged.

Every part of the hold buffer and of the row pipeline, and the row pipeline's own logic, is under
30,000 cells. No layout holds the own logic of the other split units (see Known issues).

### SRAM controller seams

The SRAM controller and its row pipeline hold only instances and wires, and their parts meet at
register seams (Covellite-TMR microarchitecture, Protected memory). The stage-3 flags of the row
pipeline (`kept`, `fixes` and the corrected and uncorrectable flags) are decoded in
`cv_sram_row_control` from its own registered syndromes and strobes, and `cv_sram_row_merge`
takes them as inputs. The merge part gives the byte and codeword parity of its own stage
registers for the data checks, so no path runs from the control part through the correction and
back in one cycle.

The paths below still run from an input of an SRAM part straight to one of its outputs.
`scripts/thru_paths.py` lists them from the RTL of every part of `PARTS` under `u_sram_ctrl`,
each elaborated alone by yosys, with the cone search stopped at flops and RAMs. The fetch and
merge parts, the slots, the B queue, the banks and the power-on fill have none.

| part | from | to | reason |
|---|---|---|---|
| `u_arb` | `row_req_i`, `read_req_i`, their banks, `row_scrub_i`, `row_overdue_i`, `write_i`, `write_bank_i` | `row_grant_o`, `read_grant_o` | bank request and grant, granted in the cycle of the request |
| `u_row_pipe.u_control` | requester valids and heads (`*_empty_i`, `*_valid_i`, word, record, replay, correction, lane and patrol fields), `enable_i`, `b_count_i` | `read_req_o`, `read_row_addr_o`, `read_scrub_o`, `read_overdue_o`, `cand_take_o`, `issue_o` | requester select: the bank request goes out and the take goes back to the requester in the cycle the request is valid |
| `u_row_pipe.u_control` | `read_grant_i` | `cand_take_o`, `issue_o` | the grant is the ready of the bank read |
| `u_row_pipe.u_control` | `handoff_ready_i` | `stall_o`, `issue_o`, `cand_take_o`, `read_req_o`, `load_o`, `encode_step_o`, `finish_o`, `write_o`, `rsp_valid_o`, `rec_written_o`, `b_push_o`, `access_valid_o`, `patrol_valid_o` | the undo-log hand-off ready holds every stage in the cycle it is low |
| `u_row_pipe.u_control` | `b_empty_i`, `b_lost_i`, `b_ready_i` | `b_valid_o`, `b_pop_o`, `idle_o` | B valid and ready at the head of the B queue |
| `u_bank_mux` | `bank_data_i` | `row_data_o`, `read_data_o` | the macro output is defined only in the cycle after the read, so the row is selected in that cycle by a registered bank |
| `u_bank_mux` | `write_i`, `write_row_addr_i`, `inject_*` | `write_flip_o`, `inject_fired_o` | an armed injection flips bits of the row write in its own cycle |
| `u_report` | `word_valid_i`, `rec_valid_i`, `replay_valid_i`, `*_full_i`, `merge_idle_i`, `enable_i` | `*_ready_o`, `*_push_o` | ready and push of the word, record and replay ports |
| `u_report` | `read_event_valid_i`, `access_valid_i` | `read_event_take_o` | ready of the read pipeline's event queue |
| `u_report` | the idle flags of the slots and pipelines | `sram_idle_o` | idle report to the sequencer |
| `u_report` | `w_refused_i`, `row_rollback_i` | `sram_rollback_o` | one-cycle rollback request |
| `u_report` | `unit_corrected_i` | `tmr_corrected_o` | the corrected flags of the parts, gathered for the register file |
| `u_read_pipe`, `u_write_merge` | `enable_i` | `ar_ready_o`, `read_req_o`, `aw_ready_o`, `w_ready_o` | the ports open at the end of the power-on fill |
| `u_scrubber` | `enable_i`, `interval_i` | `req_valid_o`, `due_o` | patrol due time against `SCRUB_INTERVAL` |

A single-cycle path still leaves a part and comes back into it only through the bank arbiter.
The row pipeline's request leaves `u_control` and its grant returns there as the take of the
requester, and the read pipeline's request and grant do the same through `u_read_pipe`. The row
write of stage 4 (`write_o`) also reaches the grants, because it owns its bank for the cycle.

### Router parts

`cv_router` holds only the instances of its parts and the wires between them (the SRAM AW tag,
which is the write order entry, and the SRAM W fill count for the voter). Each part synthesized
alone with `make netlist UNIT=u_router.<part>`, one at a time:

| part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_router.u_ctrl` | `cv_router_ctrl` | 2,653 | 0 | 0 |
| `u_router.u_ar_queue` | `cv_router_queue` | 10,003 | 1,881 | 0 |
| `u_router.u_w_queue` | `cv_router_queue` | 19,783 | 3,729 | 0 |
| `u_router.u_ar_table` | `cv_router_ar_table` | 20,861 | 1,555 | 0 |

`u_router.u_aw_queue` is the same module at the same width as the AR queue and was not
synthesized on its own. The control part holds the router's former own logic and the head
selects of the three queues (`cv_router_pass`), which moved out of the queues. The table grew
by the check of every entry and the spare issue register with its decoder (Covellite-TMR
microarchitecture, Request path).

Every input of a queue now ends in a register and every output leaves one, apart from the take
flag, so the three instances of `cv_router_queue` no longer share a path straight through. The
paths that still run straight from an input of a router part to one of its outputs are these:

| part | from | to | reason |
|---|---|---|---|
| `u_ctrl` | `voted.*_copy` | `device.*_copy` | a beat that passes an empty device queue reaches the egress release stage in its vote cycle, for the egress latency of S + 3 |
| `u_ctrl` | AR and AW addresses of `voted.*_copy`, `cfg.sram_base` | `voted.ar_ready`, `voted.aw_ready`, the order allocations, `route.aw_dest`, `sram.aw_valid`, `device.ar_valid`, `device.aw_valid`, the queue VALIDs, the table write | the destination is decoded and voted in the vote cycle, because a voted beat is taken in that cycle (Queue bounds) |
| `u_ctrl` | `voted.*_valid` | the order allocations, `sram.aw_valid`, `sram.w_valid`, `device.*_valid`, the queue VALIDs, the table write | handshake VALID |
| `u_ctrl` | `order.*_alloc_ready`, `sram.aw_ready`, `sram.w_ready`, the queues' `in_ready_o` | `voted.*_ready`, the order allocations, `sram.aw_valid`, the queue VALIDs | handshake READY, each from a register at its source |
| `u_ctrl` | `route.w_dest` | `voted.w_ready`, `sram.w_valid`, `device.w_valid`, the W queue VALID | W steering by the voter's oldest open burst, a register in the voter |
| `u_ctrl` | `voted.*_copy` | `sram.aw`, `sram.w`, the order allocation IDs, the table payload | the voted single payloads, which the SRAM queues and the table take in the vote cycle |
| `u_ctrl` | the queues' `empty_o` and `head_copy_o` | `device.*_valid`, `device.*_copy` | the head select, from queue registers |
| `u_ctrl` | the queues' and the table's `corrected_o` | `tmr_corrected_o` | an OR of flags that leave registers |
| `u_*_queue` | `in_valid_i`, `out_ready_i` | `out_take_o` | handshake, the take flag, which the AW queue gives to the voter as the passed AW |
| `u_ar_table` | `start_valid_i`, `ar_ready_i` | `start_ack_o` | handshake, a start is taken while the issue register is free or handed over |

The control part has no register, so every one of its paths is in the list. No cycle was added:
the device path, the SRAM side and the table keep their cycles, and the traffic tests show an
egress latency deviation of 0. No single-cycle path passes through a part twice. The passed AW
comes from the AW queue and not from the control part, because the hold buffer's AW READY
depends on the AW length that the control part drives. That path still leaves the AW queue (its
head) and comes back into it (READY into its pointers), from register to register. This was read
from the READY equations of the egress, the hold buffer and the SRAM controller and from the
merge's start and allocation, which depend on their own registers.

### Layout results

`make pnr` without `UNIT` synthesizes the whole 64 KiB build for its cell table and lays out all
44 units and parts, each alone from its own RTL with its port budgets, two at a time on a
machine of 24 GB (`PNR_JOBS`, one per 10 GB), and every layout runs to its end. Each layout's log
goes to `build/pnr/logs`, and the run ends with one line per layout and its figures and fails if
any layout misses a figure: an unrouted net, a router DRC error, or negative setup or hold slack
at the slow (WC) or fast (BC) corner. `make pnr` does not pass today.

Only the register file, the event log and the egress have been laid out on the current RTL
(commit 287489c), with the port budgets written from its netlist. The table gives the latest
layout of each unit and part that has one. The RTL column names the commit whose RTL it ran on:
commits f2d6808 to 1748b71 carry the same RTL, and the current RTL differs from it only in the
port gate (`rst_gate_no`, Port budgets), which changed the reset controller, the lane ingresses,
the replicator, the hold buffer's parts, the egress, the event log and the register file. The
budgets column names the commit of the netlist behind its port budgets. Runs on RTL f2d6808 and
later set `SETUP_SLACK_MARGIN` to 40 ps with the last-gasp repair, runs on 2cabeff and 8a92665
set no margin, and the runs on 2cabeff RTL checked no hold at block outputs. Two to five layouts
ran side by side with two cores each, beside other builds.

| unit or part | RTL | budgets | stripes | cells | setup WC | hold WC | setup BC | hold BC | DRC | result or cause |
|---|---|---|---|---|---|---|---|---|---|---|
| `u_reset_ctrl` | 23530fb | 2cabeff | yes, 7 % core | 84 | +574.7 ps | +54.8 ps | +744.1 ps | +17.0 ps | 0 | meets every figure |
| `u_word_arb` | f2d6808 | 2cabeff | yes, 10 % core | 658 | +162.6 ps | +20.0 ps | +211.6 ps | +10.4 ps | 0 | meets every figure |
| `u_sram_ctrl.u_fill` | f2d6808 | 2cabeff | yes, 5 % core | 140 | +62.7 ps | +49.0 ps | +161.2 ps | +34.7 ps | 0 | meets every figure |
| `u_sram_ctrl.u_arb` | f2d6808 | 2cabeff | yes, 2 % core | 37 | +45.1 ps | +61.8 ps | +113.9 ps | +39.2 ps | 0 | meets every figure |
| `u_sram_ctrl.u_report` | f2d6808 | 2cabeff | yes | 440 | +124.5 ps | +30.3 ps | +173.6 ps | +18.1 ps | 0 | meets every figure |
| `u_sram_ctrl.u_rec_slot` | f2d6808 | 2cabeff | yes | 893 | +43.1 ps | +54.6 ps | +119.5 ps | +16.6 ps | 0 | meets every figure |
| `u_sram_ctrl.u_replay_slot` | 2cabeff | 2cabeff | no | 2,309 | +62.3 ps | +50.5 ps | +128.4 ps | +15.8 ps | 0 | meets every figure it checked, block-output hold unchecked |
| `u_hold_buffer.u_beats` | 2cabeff | 2cabeff | no | 4,616 | +32.4 ps | +33.5 ps | +142.7 ps | +1.8 ps | 0 | meets every figure it checked, block-output hold unchecked |
| `u_router.u_ar_table` | 2cabeff | 2cabeff | no | 20,861 | -17.3 ps | +69.4 ps | +138.3 ps | +30.9 ps | 0 | AW handshake path, block-output hold unchecked |
| `g_ingress[0].u_ingress` | f2d6808 | 2cabeff | none to place | 16,288 | -33.9 ps | +36.9 ps | +132.6 ps | +18.2 ps | 0 | W FIFO head select into `req.w_head`, on the vote path |
| `u_sram_ctrl.g_bank[1].u_bank` | f2d6808 | 2cabeff | none to place | 1,218 | -34.6 ps | +92.7 ps | +76.5 ps | +29.5 ps | 0 | row grant, on the SRAM request loop |
| `u_sram_ctrl.u_row_pipe.u_b_queue` | f2d6808 | 2cabeff | yes | 1,674 | -40.5 ps | +84.2 ps | +183.5 ps | +31.4 ps | 0 | corrected flag from the slot decoder to `tmr_corrected_o` |
| `u_sram_ctrl.u_word_slot` | 2cabeff | 2cabeff | no | 3,205 | -50.3 ps | +67.7 ps | +128.2 ps | +32.8 ps | 0 | SRAM request loop, block-output hold unchecked |
| `u_sequencer` | f2d6808 | 2cabeff | no | 38,157 | -71.0 ps | +39.9 ps | +131.6 ps | +20.4 ps | 0 | a lane's halted flag into the triplicated control register |
| `u_replicator` | 8a92665 | 2cabeff | yes | 13,609 | -15.4 ps | +37.5 ps | +143.7 ps | +10.2 ps | 0 | offset select through the read data to `lane_rdata_o` |
| `u_resp_merge` | f2d6808 | 2cabeff | no | 18,832 | -94.8 ps | +73.6 ps | +102.4 ps | +14.8 ps | 0 | write-order allocation, on the AW handshake path |
| `u_sram_ctrl.u_scrubber` | f2d6808 | 2cabeff | yes, 15 % core | 1,763 | -162.3 ps | +75.5 ps | +52.9 ps | +37.5 ps | 0 | patrol request, on the SRAM request loop |
| `u_watchdog` | f2d6808 | f2d6808 | yes, 25 % core | 7,742 | -202.7 ps | +67.3 ps | +52.6 ps | +18.7 ps | 0 | a lane's heartbeat count, due at 87 % of the period, into its sample register |
| `u_voter` | f2d6808 | 2cabeff | no | 11,672 | -294.5 ps | +80.2 ps | +20.9 ps | +15.6 ps | 0 | AW handshake path (`route.aw_passed`) |
| `u_regfile` | 8a92665 | 2cabeff | no | 25,108 | -371.4 ps | +54.5 ps | -60.3 ps | +14.2 ps | 0 | `rst_ni` to `pslverr_o`, now gated by `rst_gate_ni` |
| `u_regfile` | 287489c | 287489c | yes, 30 % core | | | | | | | stopped in global placement, which diverged (GPL-0307) |
| `u_event_log` | 287489c | 287489c | yes | 18,693 | +53.0 ps | +19.0 ps | +157.6 ps | +11.0 ps | 0 | meets every figure (on RTL f2d6808 it missed by 549.0 ps from `rst_ni` to `rec.req_valid`) |
| `u_sram_ctrl.u_read_pipe` | f2d6808 | f2d6808 | yes | 17,195 | -552.2 ps | +47.6 ps | +112.1 ps | +13.7 ps | 0 | corrected flags of its queues to `tmr_corrected_o` |
| `u_egress` | 8a92665 | 2cabeff | no | 29,053 | -587.5 ps | +74.8 ps | -540.5 ps | +30.4 ps | 0 | `rst_ni` to its event valid, now gated by `rst_gate_ni` |
| `u_egress` | 287489c | 287489c | yes, 25 % core | | | | | | | stopped by hand in repair after global routing; -504.1 ps after clock tree synthesis, from `device.aw_valid` on the vote path into its burst record |
| `u_sram_ctrl.u_row_pipe.u_control` | 2cabeff | 2cabeff | no | 13,542 | -965.5 ps | +60.5 ps | -903.2 ps | +28.9 ps | 0 | SRAM request loop, block-output hold unchecked |
| `u_router.u_ar_queue` | 2cabeff | 2cabeff | no | 10,003 | -1,055.5 ps | +65.9 ps | -1,011.5 ps | +31.2 ps | 0 | an unloaded output, untimed since, block-output hold unchecked |
| `u_undo_log` | f2d6808 | f2d6808 | yes | | | | | | | stopped in clock tree synthesis: its delay buffer, placed over a macro, found no free row |
| `u_sram_ctrl.u_bank_mux` | f2d6808 | f2d6808 | | | | | | | | stopped in pin placement (6,097 port bits, 2,672 positions); as a pin-dense part its pins have since been placed in a run that stopped after pin placement, and the layout was not run again |
| `u_router.u_ctrl` | 2cabeff | 2cabeff | | | | | | | | stopped in pin placement, now placed as a pin-dense part and not run again |
| `u_hold_buffer.u_control` | 2cabeff | 2cabeff | | | | | | | | stopped in detailed routing for lack of memory, -423 ps after global routing |
| `u_hold_buffer.u_payload` | 2cabeff | 2cabeff | | | | | | | | stopped in detailed routing for lack of memory |
| `u_sram_ctrl.u_write_merge` | f2d6808 | f2d6808 | yes | | | | | | | stopped by hand in repair after placement, with all 6,333 endpoints failing; its `op_take_i` lies on the SRAM request loop |
| `u_router.u_w_queue` | f2d6808 | f2d6808 | | | | | | | | stopped by hand in repair after placement, with all 3,783 endpoints failing from `in_valid_i`, due at 82 % of the period on the vote path |

Not in the table: lane ingresses 1 and 2 (lane 0's module with another lane number), the
router's AW queue (the AR queue's module), the row pipeline's fetch and merge parts, and banks 0
and 2 to 7 (bank 0 missed by 82.6 ps on RTL 2cabeff, before the hold check at block outputs). So
7 of the 44 meet every figure in their latest layout, 2 more meet every figure that their layouts
checked, 23 miss setup or stopped, and 12 have no layout in the table.

Every layout that finished routed every net with no DRC error and met hold at both corners
wherever hold was checked; the six on RTL 2cabeff checked none at block outputs. The setup misses
come from three causes that lie across the units, as the port budgets show (1,041 ports on the
current RTL on paths whose logic before placement does not fit beside the fixed allowances, Port
budgets):

- Reset gating. The units gated READY and VALID outputs with `rst_ni`, a reset net that keeps
  the default budget of 55 % of the period. The current RTL gates them with `rst_gate_no` instead,
  a vote of its own that is timed as a data path. With it the event log meets every figure, the egress's
  worst path moved to the vote path (-504.1 ps after clock tree synthesis), and the register
  file stopped in global placement. The hold buffer parts, lane ingresses and replicator have not
  been laid out with it. The egress still gates `m_rready_o` and `m_bready_o` with `rst_por_ni`,
  a reset net with the default budget, and before placement that path also misses hold at the
  fast corner by 82.8 ps.
- The vote path. From the sequencer's lane-time offset through each lane ingress's tap select,
  the voter, the router's control part and the hold buffer's control part to the egress, and back
  into the voter as the AW queue's take flag (`route.aw_passed`), single-cycle paths cross four to
  six unit boundaries. The worst lacks 549 ps on `route.aw_passed` and 428 ps on
  `lanetime.offset`. A re-cut was drawn up and tried on a scratch build, with every beat at the
  same cycle: the voter decides the passed flag from registered room and empty flags of the AW
  queue, the hold buffer and the egress, the egress forms its owed-beat sums ahead of the late
  push flag, and the ingress takes its tap select from a register. It had no design review and
  is not in the RTL.
- The SRAM request loop. A requester's request, the bank grant and the take run through the
  scrubber or a slot, the row pipeline's control part, the bank arbiter and back, in one cycle
  across four or five part boundaries, short by up to 806 ps. A re-cut that moves the arbiter into
  the row control part and registers the patrol request was drawn up and tried on a scratch build
  (SRAM bench and 34 top-level tests passed), with two patrol rows at least two cycles apart
  instead of one. Its design review did not finish, and it is not in the RTL.

The corrected flags of the SRAM queues and read pipeline reach `tmr_corrected_o` through their
SECDED decoders late in the cycle, and the watchdog takes the lanes' heartbeat counts late. These
are paths within the budgets' sums that the layouts do not meet, and they have no fix yet.

### Copy separation

The three copies of each triplicated register (`cv_tmr_copy`, under `cv_tmr_reg` and in the
egress stages) and of each triplicated synchronizer (`cv_sync`, in the reset controller and the
replicator) are kept modules whose names end in the index of their generate block, as in
`u_valid.g_copy[1].u_copy`. Placed freely, they sit side by side, because they share their D
net and each feeds all three voters. The floorplan hook `syn/copy_regions.tcl`
(`POST_FLOORPLAN_TCL` of `syn/config.mk`, so every unit gets it) puts the cells of copy 0, 1 and
2 in OpenDB regions of their own. Each region is a set of column stripes, repeated across the
core in the order 0, 1, 2 with gaps of at least `COPY_DISTANCE_UM` between neighbours. Global and
detailed placement keep each copy inside its stripes and every other cell outside them, so the
voters and the rest of the logic are placed in the gaps, within one period of all three copies.
Stripes run the full core height unless that would crowd the rest of the core, as in a core a
few micrometres wide, where they are cut short.

We take 5 um as the target. The reference documents name the distance between cells as what
decides whether one particle upsets several of them, and keep redundant domains in partitions
that do not overlap (FPGA Fault Tolerance in Radiation Environments, sections 2.5.4.2 and
2.9.4), but give no distance for this node. The figure is an assumption, a few ASAP7 flop widths
(1.08 to 1.35 um) beyond adjacent cells, and was not taken from upset data.

`make copy_distance UNIT=<instance>` measures the centre-to-centre distance between every pair of
flops in two different copies of one register, whichever bits they hold, and reports the
smallest per register. Each row below is one `make pnr UNIT=...` run on the RTL of commit
8a92665 unless it names another commit, with the SDC of this tree and the port budgets from the
netlist of commit 2cabeff, one layout at a time on two cores. The rows without
stripes ran before the hook was added, and the second row before the reset controller's
core was drawn larger.

| unit | layout | closest copies | registers below target | setup WC | hold WC | setup BC | hold BC | DRC errors |
|---|---|---|---|---|---|---|---|---|
| `u_reset_ctrl` | no stripes, 5.4 um core | 0.27 um | 1 of 1 | +577.2 ps | +49.7 ps | +747.7 ps | +15.1 ps | 0 |
| `u_reset_ctrl` | stripes, 5.4 um core | 2.13 um | 1 of 1 | +576.3 ps | +48.1 ps | +748.2 ps | +14.3 ps | 0 |
| `u_reset_ctrl` | stripes, 13 um core | 5.18 um | 0 of 1 | +583.0 ps | +54.6 ps | +749.6 ps | +17.1 ps | 0 |
| `u_replicator` | no stripes | 0.27 um | 5 of 5 | -64.3 ps | +36.8 ps | +127.2 ps | +13.5 ps | 0 |
| `u_replicator` | stripes | 8.42 um | 0 of 5 | -15.4 ps | +37.5 ps | +143.7 ps | +10.2 ps | 0 |
| `u_voter` | no stripes (commit f2d6808) | 0.27 um | 61 of 61 | -294.5 ps | +80.2 ps | +20.9 ps | +15.6 ps | 0 |
| `u_voter` | stripes at 60 % fill (commit 23530fb) | 6.48 um | 0 of 61 | -315.4 ps | +84.1 ps | +12.2 ps | +19.8 ps | 0 |

The reset controller's 71 cells fill a core 5.4 um wide at the common 40 % utilization, and
three stripes fit there only 0.49 um apart. `syn/config.mk` therefore draws its core at 7 %
(13 um wide, 169 um2 against 28 um2), where its synchronizer copies are 5.18 um apart. The
replicator gets three periods of 1.46 um stripes, 7.07 um apart. Its routed wire grew from
48,645 um to 57,762 um and its cell area from 2,099 um2 to 2,163 um2 with the
stripes. Its setup miss at the slow corner is the known one of the port budgets (Layout results,
Port budgets), and its smaller value with the stripes comes from one run of each and is not
taken as a gain. The voter's first layout with stripes sized for the average density stopped in
detailed placement (DPL-0017, a copy flop it could not place), so the stripes now hold each copy
at 60 % of the average density. The reset controller and replicator rows ran with the earlier
sizing. With the wider stripes the voter got two periods of 5.83 um stripes, 5.13 um apart, and
its setup miss, which comes from its AW handshake input, grew from 294.5 ps to 315.4 ps in one run
of each. An existing layout keeps its old placement until its work folder is removed,
because the flow does not run a stage again when `syn/config.mk` changes.

### Port budgets

A unit laid out alone sees its ports through input and output delays, which `syn/constraint.sdc`
takes from `syn/port_budgets.tcl`. `make budgets` writes that file with OpenSTA from the whole
64 KiB netlist at the slow corner, by instance, and fails when the times do not add up.

- A port of a unit that is also a port of `cv_top` keeps the block's budget: at most 666 ps
  (30 % of the period) and at least 111 ps (5 %), in and out.
- A port between two units gets a boundary time. Each boundary that a path crosses first gets a
  fixed allowance: 45 ps for the port buffer on each side of a laid-out unit and 84 ps for the
  wire between two units, taken from earlier layouts. A flop-driven output is due no earlier
  than the flop's clock-to-output delay and its port buffer. The room left on the path is shared
  between the units in proportion to their logic delay before placement.
- `make budgets` times the file back on the netlist with every combinational cell free and
  fails where the budgets along a path between units add up to more than the period less the
  uncertainty, or where a port of a laid-out unit has neither an entry nor a listed default.
  On the netlist of the current RTL (commit 287489c) it passes with 0 late points and 76.2 ps
  of worst endpoint slack, and warns that 1,041 ports lie on paths whose logic before placement
  does not fit beside the fixed allowances (worst by 806 ps on the bank grant of the SRAM request
  loop), so the units on those paths get less than their logic delay. On the RTL before the
  reset port gate (commit 1748b71) it warned of 2,006 such ports, and the difference between
  the two lists was not looked into.
- A sender holds its outputs for 40 ps after its own clock edge, and the receiver takes its
  inputs as changing 40 ps after its own edge, so each unit's hold repair pads only its own
  short paths. A unit laid out alone takes its clock edge from the clock pin of one of its own
  registers, so the port times follow its clock tree at each corner.
- The paths through the reset nets (`rst_por_no` and `rst_sys_no` of the reset controller) are
  cut, because these nets are unbuffered before placement. Ports on the reset nets, ports that
  the whole netlist holds constant (tied by case analysis in the unit's layout), ports whose
  loads reach no flop or port, and outputs that drive nothing keep default budgets with their
  reason listed: due from the sender at 40 % of the period and taken by the receiver at 55 %.
- The units that refuse transfers in the cycle a reset is asserted gate their READY and VALID
  outputs with `rst_gate_no`, which carries the same value as `rst_sys_no` in every cycle from a
  vote of its own on the same flops. This net and the reset controller's flags
  (`supervisor_reset_o`, `tmr_corrected_o`) are timed like any port between units. The units keep
  `rst_ni` for their flop resets and for logic that ends at a flop.
- Only pins that feed two-flop synchronizers are untimed (`sup_reset_req_i`, `sys_irq_i`, and
  `rst_ni` at `cv_top` and at the reset controller).

The port budgets in the tree were written by `make budgets` from the netlist of the current RTL
(commit 287489c).

### Gate-level simulation

`make gls` simulates the `make netlist` netlist in Icarus with the ASAP7 cell models. Every flop
and RAM word starts unknown, `rst_ni` is held low for 32 cycles with every input at zero, and
after 16 more cycles the control outputs (ready, valid, interrupt, halt, reset, APB and fault
outputs) are checked for unknown bits in each of the next 4,000 cycles. `make gls_rtl` runs the
same check on the RTL read into generic cells by yosys, where every signal keeps its RTL name,
so an unknown is traced there first and then confirmed in the netlist.

On the RTL before the fixes below (commit 031395a), the netlist failed 54,280 of 72,000 checks, from
checked cycle 121 on (137 cycles after `rst_ni` rises). A netlist with the SRAM fixes and the length
fix alone still failed the same checks, and the voter's copies were the remaining source. The
unknowns came from registers that took unreset data in cycles that did not use it:

| unit | register | unknown source | fix |
|---|---|---|---|
| voter | copies of `voted`, `u_burst` state, `u_owed`, `u_aw_added` | the copies were the majority of the three lane FIFO heads, which are FIFO storage without reset. The router decodes them in every cycle, and in the netlist the unknown destination `route.aw_dest` reached the next state of `u_burst` in the first cycle after reset (it was the only unknown input in the cone of `u_burst.state_d[5]`), and from there `u_owed` and `u_aw_added`. `u_aw_added` also loaded the burst length when no burst was added | a lane with an empty FIFO gives zeros to the vote, and `u_aw_added` takes a length only with an added burst |
| SRAM read pipeline | stage 1 and syndrome of `u_stage` | AR queue head and macro output in cycles without a beat | loaded only with a beat |
| SRAM row pipeline | syndromes in `u_stages`, stage 4 in `u_done` | raw row of an empty stage, a macro output without a read | zero syndromes for an operation that leaves the row alone, stage 4 loaded only with an operation |

In silicon the three copies of each of these registers would have held equal, if arbitrary,
values, so the unknown correction flags that `cv_tmr_reg` reported (its copy compare takes three
equal unknown copies as an unknown correction) were simulator pessimism. So was the unknown
burst state: in the RTL no burst is added while no AW is pushed or waiting, whatever destination
the router decodes, and `make gls_rtl` run before the copies were masked kept `u_burst` known
while `route.aw_dest` was unknown.
The unknown correction flags reached the register file's correction event, the event log and
the SRAM controller's record slot, and from there the control outputs.

With the fixes, on commit 9b268f2, `make gls` passed: 72,000 checks over 4,000 cycles and no
unknown. At 11 and at 148 cycles after `rst_ni` rises, 155 of the 26,026 flop bits that synthesis
mapped with a synchronous reset still held unknown values, all of them payload beside a known valid
flag: the address fields of the voter's event records, taken from a raw lane head (96), the
syndromes of the undo log's replay stages (39) and the address of the register file's injection
event (20). In `make netlist` the voter grew from 15,155 to 16,363 cells, most of it for the masking
of the copies, which puts one AND gate on the path from the lane heads to the voted copies. The SRAM
controller went from 134,000 to 132,184 cells. The port budgets were not recomputed.

`make gls_test` runs the top-level testbench on the same netlist in Verilator. The ASAP7 cell models
use UDPs and specify blocks, so `scripts/gls_cells.py` writes a copy of the netlist into the build
folder with each of its cell instances (442,785 of 72 types in the netlist of commit 9b268f2)
replaced by the function of its Liberty group (RVT, typical corner): a continuous assignment for a
gate and a clocked process for a flop. The bench is built with `CV_TB_GLS`, and only with the
traffic and interrupt test areas. It keeps the reference model, the scoreboard, the AXI and APB
protocol checkers on the lane, egress and register ports, the lane-time checker, the step-order
check and the testbench's own checks on the ports. It leaves out the bound checkers and cover
points, the step-time check (it reads the sequencer state), the ladder model's strike feed (it reads
the watchdog's checker), the comparisons of the lane-area image and the checkpoint slots (they read
the RAM model, and the bench counts and prints each one it leaves out) and `irq_sync_upset`. Flops
start from random values, as in every top-level run.

| run | result |
|---|---|
| `irq_same_cycle` 61, default of `make gls_test` | PASS: 40,778 cycles, 913,756 reference-model checks, 32,695 own checks, 40 interrupt edges delivered to each lane on its due cycle, 5 checkpoints; 78 and 125 s CPU in two runs on a loaded machine. Five slot comparisons were left out |
| `traffic_s0` 11 | PASS: 49,469 cycles, 1,070,126 reference-model checks, 33,055 own checks, 5 checkpoints; 111 s CPU. Five slot comparisons were left out |
| `irq_same_cycle` 61 on a copy of the netlist with one cell changed (the majority cell of egress address bit 5, `m_araddr_o[5]`, inverted) | FAIL (reference model errors=1,051): every one of the 1,051 egress ARs left with bit 5 of its address flipped, and the lane models reported 6,564 read beats with wrong data |

The bench took 9.5 minutes to build with two jobs (250 s of it in Verilator), and the netlist copy
about 15 s. These runs were made on commit 9b268f2, before the hold buffer and row pipeline splits
and the fix for a lane lost in a rollback. On the RTL of commit 8c97f1e, `make netlist` gave 443,284
standard cells, `make gls` found no unknown in its 72,000 checks, and `make gls_test` passed
`irq_same_cycle` 61 (40,778 cycles, 913,756 reference-model checks, 101 s CPU, five slot comparisons
left out). On the RTL of commit 2cabeff, whose `make netlist` gave the cell tables of Synthesis and
layout, `make gls` found no unknown in its 72,000 checks and `make gls_test` was not run. None of
the three has been run on the current RTL.

## Known issues

Each line is a feature not yet built, a missed target or a failing test kept in the suite.

| item | reason |
|---|---|
| release 1.0 | not stated. Every feature of the Features table is built and tested at the top level, but a release also needs `make pnr` to pass for every unit and part (every net routed, no DRC error, no negative setup or hold slack at both corners) with the copies placed apart, and the netlist checks on the released RTL. `make pnr` fails (`make pnr` below, Layout results), and neither `make gls` nor `make gls_test` has been run on the netlist of the current RTL (Measured results) |
| bank model: the write-back drop rule | never acts in the modelled pipeline, so no planted fault shows it can fail |
| patrol and same-row tests at the top level | `sram_patrol_lane_race` finds the patrol's row and phase from probe upsets and takes the patrol to walk one row of the bank every interval, upward, which the specification does not state; the test fails if the probes show otherwise. No lane write lands between a patrol's bank read and its write-back of the same row, because the row pipeline takes a same-row operation only in the last stage-3 cycle of the one ahead, so the write-back drop rule itself is not reached at the top level for the patrol. A patrol taken within 3 cycles behind a whole-line or same-codeword write reads the bank after that write and writes nothing back, which the test checks. For the same reason two lane writes to one row enter the row pipeline 3 cycles apart at the closest, not on consecutive cycles, and `sram_same_row_pair` shows the second taken before the first has written its row. Both tests read the take cycles from the link between the SRAM controller's requesters and its row pipeline, an internal net that a restructured controller must keep. Since the SRAM controller was cut at its register seams they read the take vector and the patrol and lane row addresses on that link in `cv_sram_ctrl`, and all three seeds of each passed once on a build of the SRAM test area without counters |
| bank model: stage shift | the clock of the bank pipeline model shifts its stages in ascending order, so an entry goes from macro data to the write stage in one clock and the two decode stages hold only unused copies. A shift in the right order was tried once and had not finished after 47 million states and 216 s |
| CI run time | missed: every run timed so far took longer than the aim of about half an hour and more user CPU than the target of 150 minutes (Measured results, CI run). A two-core machine was not timed; even at the CPU time of the fastest run (285 minutes, commit b6e9057) it would need over 140 minutes, past the 120-minute limit. The jobs take their slots from one pool of `nproc` jobs, longest first by `scripts/ci_times.tsv`; the hold proof at 4 writes and 8 beats runs only in `make regress`, with 2 writes and 2 beats in CI, and the longest proof in CI took 485 s of its 3,600 s limit in the rehearsal of commit 23530fb (RTL f2d6808) beside two to four layouts |
| simulation speed | the counting builds and the full bench without counters still hold every test area, so the first seeds of the top-level list and `egress_latency` keep Verilator's second evaluation of the combinational logic (see Simulation speed). The bound checkers took 16 to 47 % of the CPU time of a shortened classification run (`classify` 401 `+upsets=16`, four pairs of runs with and without them, too noisy to split further), and were not changed. The mutant and formal jobs were not profiled |
| `make pnr` | fails. Best figures of the units that miss, in their latest finished layout, on the RTL of commit f2d6808 where no other is named and on the current RTL for none: setup at the slow corner short by 15.4 ps (replicator, RTL 8a92665), 17.3 ps (AR table, RTL 2cabeff), 33.9 ps (lane ingress 0, after two attempts), 34.6 ps (bank 1), 40.5 ps (B queue), 50.3 ps (word slot, RTL 2cabeff), 71.0 ps (sequencer), 94.8 ps (response merge), 162.3 ps (scrubber), 202.7 ps (watchdog), 294.5 ps (voter), 371.4 ps (register file, RTL 8a92665), 552.2 ps (read pipeline), 587.5 ps (egress, RTL 8a92665), 965.5 ps (row control part, RTL 2cabeff) and 1,055.5 ps (AR queue, RTL 2cabeff), with no DRC error in each and hold met at both corners wherever it was checked (the layouts on RTL 2cabeff checked none at block outputs). Stopped: the undo log in clock tree synthesis (a delay buffer over a macro found no free row), the bank select and, on RTL 2cabeff, the router's control part in pin placement (both now placed as pin-dense parts, not run again), the hold buffer's control and payload parts, on RTL 2cabeff, in detailed routing for lack of memory, and the write merge and W queue in repair after placement, stopped by hand with every endpoint failing. No layout: lane ingresses 1 and 2, the AW queue, the fetch and merge parts and banks 2 to 7, and bank 0 only on RTL 2cabeff, before the hold check at block outputs (82.6 ps short). On the current RTL the register file stopped in global placement (divergence, GPL-0307), the egress was at -504.1 ps after clock tree synthesis on the vote path and was stopped, and the event log met every figure. The causes across units are the reset gating of outputs (changed in the current RTL), the vote path and the SRAM request loop (re-cuts drawn up and tried on scratch builds, not reviewed and not in the RTL), and the late corrected flags of the SRAM queues and the watchdog's late heartbeat input (no fix yet); see Layout results. The layouts are not assembled under `cv_top`, so no timing of the assembled block exists |
| cell count | far above the 55,000 planned. In the 64 KiB build of commit 2cabeff (`make netlist`) the SRAM controller (129,472), the router (55,225) and the hold buffer (47,450) hold most of them, then the sequencer (32,671), the register file (31,622), the egress (24,375) and the three lane ingresses (about 16,200 each) |
| synthesis timing | measured after the floorplan repair and before placement with the reset tree cut, because its nets are unbuffered then; wire load is estimated and no timing of the assembled layout exists. The 1 MiB figures are from the current RTL, commit 287489c (Measured results), and `make synth` took about 50 minutes beside CI and layouts; the data-path timing of the 64 KiB build was measured only through `make budgets`, which takes the slack of each port from it and prints no summary |
| gate-level simulation | `make gls` and `make gls_test` run the synthesis netlist before placement without delays, so they check no timing, and no netlist after layout has been simulated. `make gls` holds every input at zero, so it does not look for unknowns that only traffic would wake. `make gls_test` has run `irq_same_cycle` 61 and `traffic_s0` 11 only. Its bench holds only the traffic and interrupt areas and leaves out the bound checkers, the step-time check, the ladder model's strike feed and the lane-area image and checkpoint slot comparisons (see Gate-level simulation). `scripts/gls_cells.py` reads the typical-corner RVT Liberty files and stops at a flop with an asynchronous clear or preset or at a clock gate, which the netlist does not use today |
| formal proofs | the hold-buffer proofs stop at 4 writes and 8 beats, because the induction step did not finish in 10 minutes at 8 writes and 16 beats, and that size (`hold_order_wide`) runs only in `make regress`, outside CI, while CI proves the same properties at 2 writes and 2 beats (`hold_order`). Its induction step took from 388 s to about 53 minutes in earlier CI runs. On this eight-core machine under a load average of 33 to 44 from other work, run with no other proof, it reached the 3,600 s limit of `scripts/formal.py` undecided on the RTL before the re-cut of the hold buffer, and was proved in 2,918 s on the RTL of commit 627f1fe, after that re-cut, still close to the limit. The new invariants did not make its induction step short. The bound on the release of a committed write's last beat (`watched_released_in_bound`) is proved at 2 writes and 2 beats only. At 4 writes and 8 beats `abc pdr` was stopped undecided after 25 minutes with 3 of its 36 properties proved (an earlier start after 3 minutes), and k-induction was not tried, because no invariant ties the count to the beats left ahead of the write. The egress port is proved at 2 open bursts of 1 or 2 beats only. The rules its proof takes from the device side for lane bursts (W beats after their AW and in AW order, no beat of a lane burst after a supervisor reset) and the rule that held and lane bursts are never owed together are checked in the benches and not proved. The step from idle order tables to every device write being placed and answered is proved on the response merge only. The hold buffer's part (`answer_owed`, `answer_after_place`) is bounded at depth 12 at 2 writes and 2 beats, because `abc pdr` did not converge on it in three attempts of 4 to 18 minutes and a port-level harness cannot name the invariants that k-induction needs. The two parts are joined by the router's rule that a write's order-table entry is allocated before the hold buffer takes it, which is checked in every top-level run and not proved, and that the port-level counts match the hold buffer's pointers, in which the hold harness and M36's proof state the discard rule, is read from the RTL and not proved. The device-side rules of `hold_release` keep a list of the AWs sent, whose bound (`rule_list_fits`) is checked only to depth 12 in `hold_answer`. The strengthening invariants of the hold-buffer proofs that name only the RTL are in the bench checker `cv_hold_parts_sva`, and those that name the harness's counts or the watched write are in the harness only. `hold_order` and `hold_order_wide` still let the device return a B that no direct write owes and let more device writes be open than the order tables hold, which wraps the buffer's count of open direct writes and ends the serviced cycles, so in such traces their AW release bound holds trivially; `hold_release` has both rules, at 2 writes and 2 beats. `make formal` starts at most one proof per core, so on a two-core machine the long proofs no longer share the cores with fifteen others, and the CI set was not timed on such a machine |
| coverage | `dv/cover_point_exclusions.txt` lists one cover point name of `doc/testplan.rst` that is not written (`cp_classify_upset_site`) and three written points that `make test` does not hit: the saturated counter, which no simulated run reaches, a watchdog resync request in the drain, replay or load step of a rollback, which the specification rules out because an episode opened during a sequence asks for no resync (`SEQ_CMD.ROLLBACK` writes in those steps have their own point, `cp_command_during_rollback`), and a lane grant in the first cycle after the flush step. `make coverage` passes with them and fails on any new unhit point or unwritten name, and on a listed point that a run hits. Several points watch lane 0 only or read a rule through the status and event records (test plan, Code coverage). The outbound R correction, the supervisor filter upset and two undo-log records in successive cycles were last counted on one-area benches with counters, not by `make coverage`, and the last depends on a gap taken from measured runs |
| single-copy logic | SRAM write data that stage 3 re-encodes is only checked, not corrected, so one flop upset in a lane write's own bytes or in an old codeword it re-encodes costs the write: it answers SLVERR and rolls back, which ends in the full-reset request in an output-committed, unrecoverable or refused epoch. A flip in an untouched clean codeword no longer drops the write (Row stage data). A state word or slot read answered with an error costs the sequencer one retry of its step (`ckpt_slot_retry`, `rollback_load_retry`). A failed state vote while a third lane is being reset is a rollback, as the specification has it, although the lanes' state is intact. A flip in the row stage 4 read data after the word-read correction hands a wrong checkpoint word to every lane in the load step. Any strike in DMR mode, a rollback before the first commit and a second rollback inside the window raise the full-reset request by the specification's policy. No test flips the old row of an event record or a word read |
| single nets between units | The sequencer takes HOLD, the watchdog's full-reset and fault requests and the SRAM controller's full-reset request only in the second of two high cycles, so a one-cycle upset on one of these nets is never taken (`hold_net_glitch` pulses HOLD only). The SRAM controller's rollback request for a refused W beat and the watchdog's rollback request for a fault that names no lane are unfiltered one-cycle pulses, so one upset on either starts a rollback, which in an output-committed epoch raises the full-reset request (design review SQ-11); filtering them needs both units to hold the request as a level until the restart, an interface change. The other one-cycle request pulses between units (resync, lane reset) and the retirement level are single nets too, so a transient on one can cost a resync or a lane, and in DMR mode the full-reset request. The nets of each unit's next-state logic are single too: the block is built against flop upsets |
| sequencer answer queues | the state engine keeps each lane's answers in a plain flop queue. A flip in its count that makes the queue look empty after the lane has answered leaves the step waiting, and the flush, state, fill and load steps have no time-out of their own, so the sequencer hangs until a reset. Treating a head tag that the lane owes nothing for while its queue is empty as a miss of that lane would close it; it was found by reading and is not built or tested |
| spare-slot codeword | an uncorrectable codeword in the spare checkpoint slot, which needs two upsets in one codeword before the patrol reaches it, fails every half-codeword state write into it, so no checkpoint into that slot commits; in slot 0 the boot checkpoint ends in the full-reset request after every supervisor reset until `rst_ni` (design review SQ-6). Whole-codeword slot writes on the SRAM word port would close it |
| CTRL write beside a retirement | a CTRL write is judged against the vote mask of its access phase, so a write that clears a voting lane in the cycle, or the cycle before, that a ladder retirement, a rollback left-out or a checkpoint's missed step takes another lane out is answered OKAY, and the lanes stop with the full-reset request (design review SQ-10). Closing it needs those same-cycle decisions at the register file |
| port budgets | `make budgets` on the netlist of the current RTL passes with no late point and 76.2 ps of worst endpoint slack, but 1,041 ports lie on paths whose logic before placement does not fit beside the fixed allowances, worst by 806 ps on the SRAM bank grant, so the units on those paths get less than their logic delay. The allowances (45 ps per port buffer, 84 ps per wire) are taken from earlier layouts, not from an assembled floorplan; the budgets come from the netlist before timing repair with an ideal clock and the reset nets cut; the port times of a unit laid out alone follow the clock pin of one of its registers, so the skew between that register and the others is not covered |
| reset control correction flag | the flag compares only the supervisor filter copies, and only after the request copies have agreed for 4 cycles out of reset, so an upset in a synchronizer flop, or in a filter copy within 4 cycles of a request edge or of the end of the reset, is outvoted without a report, and a synchronizer copy stuck at one value is never reported (as for the replicator's interrupt synchronizers). The settle counter is one copy, so an upset in it within those cycles can report a pin edge as a correction. Found by reading, not tested |
| writes finished by the voter | the reference model does not know when a rollback's drain step begins, so a device burst that the voter finishes there without HOLD would draw a false model error; no test reaches that case. The design review of the change did not check the undo log under long null-strobe bursts or a retirement in mid-burst under HOLD, and the drain-limit case of FW-3 (a device that stalls W for 4,096 cycles) has no test |
| copy separation | the copy stripes of `syn/copy_regions.tcl` have been laid out on `u_reset_ctrl`, `u_replicator`, `u_voter`, `u_word_arb`, the SRAM fill, arbiter, report part, record slot, scrubber and B queue, `u_watchdog`, `u_event_log` and the SRAM read pipeline; `make copy_distance` was run only on the first three (Copy separation), and every other unit and part has been laid out only without stripes, with copies 0.27 um apart where measured. The only unit with macros placed with them, the undo log, stopped in clock tree synthesis. Units whose copies hold over a tenth of their area each, and the smallest units, get cores drawn at a lower utilization (`SPARSE_CORES` of `syn/config.mk`), which lengthens their wires. The target distance is our assumption, not a figure of the requirements or of upset data. The reset controller's supervisor filter counters (`filter_q`) are triplicated but flattened into its own module without a copy index in their names, so they are neither placed in the stripes nor measured. The stripes separate the copies in the plane only, and a particle at a shallow angle can reach farther than any gap |
| parents of split units | the router, the SRAM controller, its row pipeline and the hold buffer hold only their parts and wires: the router's former own logic is the part `u_router.u_ctrl`, the SRAM controller keeps one tie cell in `make netlist UNIT=u_sram_ctrl`, and the hold buffer's 525 cells synthesized alone are port-to-port buffers of the read channels. The parts are not assembled under their parents |
| undo-log marks | two log upsets in one marked codeword that keep its syndrome class are not detected: an uncorrectable codeword becomes another uncorrectable one, and a single-error codeword of a bad row is written back with its error at another position |
| SRAM queue tests | the top-level test of a poisoned W entry holds the undo-log hand-off ready low for a few cycles, with assertions off, to place a W beat behind the queue head; R, B, correction write-back and replay-slot entries have SRAM-bench tests only; the router AR table's report to the SRAM controller has top-level tests only (the SRAM bench holds it low), and the lost-read tests always use the same script of eight 16-beat reads with distinct IDs, so no lost read has a younger read of its own ID or a device read behind it |
| router AR table, two failed copies | an SRAM read whose issue register and spare both fail their check in the cycle the SRAM controller takes the AR, which needs two multi-bit upsets, is performed as damaged and reported as a lost entry one cycle later, so R beats with wrong data or count can reach the lanes before the full-reset request (interface specification, Queue entries). A poison bit carried with the AR into the controller's AR queue would close it, but it changes `cv_sram_if` and the controller. No test fails both copies |
| two lanes after a rollback | A lane that a rollback leaves out, because it does not come back from the reset step or answer a load WRITE, leaves the other two lanes in DMR mode until it rejoins at the next checkpoint (interface specification, Two lanes in the vote), with tests of a strike on each remaining lane at each rung, a held device write and a lane that does not halt (`rollback_lane_lost`, `rollback_lost_*` 803 to 807). Three cases of the design review stay: a missed step by the rejoining lane in the checkpoint that takes it back raises the full-reset request although the two voting lanes are sound (SQ-8); with `CKPT_INTERVAL` = 0 and no other trigger the lane never rejoins (SQ-9, `rollback_lost_rejoin` 251 fails and is listed); and a STEP strike of the left-out lane near the end of the load step can land before or after the restart, so the same fault may climb a rung (SQ-13). The recovery model treats the rejoining lane with the TMR rules in the checkpoint that takes it back, where the design applies the DMR rules |
| mutants | M33 does not build and is waived. M39 is killed by `resync_slot_contention` 225 only through slot writes held back by ring reads; no other word-port user is shown to hold them back, and the test runs on to the testbench's cycle limit after the first errors. M36 is proved equivalent only under the rollback rule that a discard comes after every uncommitted write is placed and its OKAY has gone. The sequencer's part of the rule, a discard only after a drain step that ended with the port and order tables idle and with no lane granted since, is proved (`make formal`, `sequencer_rule`). That idle order tables mean every device write the hold buffer took since the last supervisor reset is wholly placed and answered is split in two parts: the response merge's part is proved (`order_idle`), the hold buffer's part is bounded at depth 12 (`hold_answer`), and the router's allocation rule that joins them is checked in every top-level run. The last link, from those port-level counts to the hold buffer's pointers in which M36's proof states the rule, is read from the RTL and not proved. M20 is killed by the 400,000-cycle watchdog. M05 and M06 now name tests that the step-order monitor (`dmr_to_tmr_register` 276) and the step-time check (`seq_registers` 311) fail; the two rows were run through `scripts/mutants.py` after the change and both were killed. The script cannot name a test that shares its case label with others (`ladder_climb_l0`, `replay_log_ce`) |
| testbench reach | the strike check in every run matches ODD_VOTE, RSP_LOW, STATE_ODD and STEP strikes by lane and cause within a window of cycles (see the test plan, Strike prediction), so it does not count strikes inside one window; it neither requires nor refuses a lane's ODD_VOTE and RSP_LOW strikes after an upset the model cannot follow, nor its HEARTBEAT and STATE_ODD strikes after an upset in its inbound monitor delay,, until the first recovery after it; it leaves open strikes within a cycle of a restart, a halt rise or a vote-mask change, within two cycles of the edges of an injected heartbeat hold, and missed steps of a rollback; it reads the design's strikes from the watchdog's event output through its bound checker, not from the ring; faults that name no lane are not fed to the ladder model, and the harness still tells a checkpoint halt from a rollback halt by the sequencer's state; a sequence is closed only on a halt fall of a lane under no outbound upset, so when the upset lane is the first to see halt fall the close comes one or two cycles late, and no run has yet placed a control-delay upset inside a sequence; the boot-slot check takes slot 1 at the first state READ, which assumes the power-on fill has ended by then; the unit benches flip one copy of one register per unit to show the correction flag; the step-time check bounds the flush, state and load steps only by the time they sit with nothing in flight, not by their throughput, so a state step as slow as the one of about 1,480 cycles before the word port was pipelined would pass it; it counts a lane that the ladder resets among the lanes the halt step waits for, which only loosens the bound, and it reads where each step begins and ends from the sequencer's state register; HOLD raised late in the halt step of a rollback is tested in TMR only (`hold_late_in_halt`), not in DMR; the step-order monitor takes a lane reset alone inside a sequence as a reset of step 2 unless the reference model has retired the lane, and takes any lane reset rise within 16 cycles of a supervisor request as the entry to a reset, so a reset of step 2 that close to a request that is not honored goes unchecked; the held-write W hold-off at the egress has an assertion but no cover point; the reference model learns that a lane which misses a step leaves the vote mask only in a sequence that began with two lanes or in the load step of a rollback; the event-record model assumes a record leaves the queue head within 64 cycles and reaches its bank within 16 cycles of the hand-over, which the specification does not give, and the testbench, not the model, decides which events most actions post; the voter and undo-log self-test benches take their programs from seeds written into the bench, and nothing shows that the datapath with injection idle equals the one without it, because that needs an equivalence check against a build with the injection logic removed, which the RTL does not offer; the sequence-request tests (`seqreq_*`) place a request in a step by the phase of `SEQ_STATUS` in the cycle its APB access completes and aim at the one-cycle steps from the last WRITE of the step before, read the phase, the sequence-busy flag and the watchdog's STRIKE records and resync request from nets inside the block, and take either outcome for a watchdog strike within one cycle of the start; the reference model lets a lane enabled again through `CTRL.LANE_ENABLE` join at the first checkpoint that begins after the write, which is one reading of "joins at the next checkpoint" and "takes effect at the next restart" |
