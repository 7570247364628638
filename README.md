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
| check bits on the SRAM queue fields; an uncorrectable entry is never performed and posts `QUEUE_UE` (a lost W beat answers SLVERR and asks for a rollback, any other lost entry raises the full-reset request) | built |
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
`coverage`. `.ci/run` installs the system packages and calls it. Verilator 5.052 with
`verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla and ABC, gcc and
Python 3 must be on the path.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 1 MiB and the 64 KiB build |
| `make test` | model self-tests, unit benches (voter, router queue, undo log, hold buffer, event log, register file, watchdog, lane model), the 1 MiB SRAM test, the long latency and classification runs of `dv/tests/tests_long.list`, and the first seed of each test name in the top-level (`dv/tests/tests.list`), 32 KiB and 64 KiB SRAM lists; every RTL bench counts coverage except the long runs, which use a build without counters; closes with `N passed, N failed` |
| `make regress` | `make test` with every seed of every list, the second and third seeds of the top-level, 32 KiB, SRAM and latency tests included (outside CI) |
| `make elab` | Yosys reads both builds and finds no latch, loop, undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` to a copy and runs its test; a top-level row builds the bench with only the test area that holds its test; a row noted as proved in `dv/mutant_notes.tsv` is proved equivalent again by yosys or SymbiYosys on its copy; prints the counts |
| `make formal` | SymbiYosys on the voter, egress stage and hold buffer properties |
| `make coverage` | runs `make test` and merges its line, branch and cover-point counts; fails below 90 % of lines or branches |
| `make model` | rumur on both protocol models and on their planted faults (outside CI) |
| `make synth` | full-size (1 MiB) synthesis on ASAP7 and post-synthesis timing (outside CI, needs `FLOW_HOME`) |
| `make netlist` | synthesis of the 64 KiB build with its cells by unit and by part of the split units (outside CI, needs `FLOW_HOME`) |
| `make budgets` | port budgets of the units (`syn/port_budgets.tcl`) from the timing of the `make netlist` netlist (outside CI) |
| `make pnr` | layout of the 64 KiB build, unit by unit and part by part, from the same configuration (outside CI, needs `FLOW_HOME`); `UNIT=<instance>` lays out one unit or part |
| `make gls` | Icarus run of the `make netlist` netlist from unknown flops and RAM contents through reset, checking the control outputs for unknown values (outside CI, needs `FLOW_HOME`) |

The 64 KiB build is the same RTL with `SRAM_BYTES = 65536`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| egress latency variation over 100,000 random transactions with backpressure | 0 cycles | 0 cycles over 209,321, 208,531 and 207,980 device beats on three seeds of at least 100,000 transactions each; every beat presented at its presentation cycle (the three figures again in a rehearsal of the CI run on this design) | `make test` (`egress_latency` 93), `make regress` (1093, 2093) |
| sustained throughput with no backpressure | one beat per cycle on AW, W and AR | 96 AR in 96 cycles, 16 AW in 16, 64 W in 64 | `make test` (`throughput`) |
| recovery, one lane diverged, 32 KiB dirty per lane in external memory, 40-cycle interconnect | 8,000 cycles | 3,652 cycles at worst from the first divergent lane request to the restart, over seeds 201, 202 and 203 (3,652, 3,616 and 3,616 cycles). Each seed chooses the line addresses and their order, the upset line, word and bit and the background traffic, and the upset lane is the seed modulo 3 | `make test` builds `build/tb_l1_32k/Vcv_tb_top` and runs `recovery_ext` 201 from `dv/tests/tests_l1_32k.list`, `make regress` runs 202 and 203 too |
| recovery, as above with the dirty lines in the shared SRAM | 8,000 cycles | 3,579 cycles at worst, over seeds 211, 212 and 213 (3,579 cycles on each) | as above (`recovery_sram` 211 in `make test`, 212 and 213 in `make regress`) |
| full 1 MiB patrol pass at SCRUB_INTERVAL 1024 | 10 ms | 2,096,436 cycles, 4.66 ms | `make test` (SRAM `patrol_pass`) |
| patrol share of bank cycles at SCRUB_INTERVAL 1024 | at most 1/64 | 1/1024 | `make test` (SRAM `patrol_share`) |
| undo-log replay of 256 entries | | 517 cycles through the SRAM replay slot | `make test` (undo-log bench) |
| single-lane upsets masked without rollback, 1,024 upsets on fixed seeds | 99 %, no data corruption | 1,024 of 1,024 (100 %) masked, no rollback, full reset, corruption or hang, no memory-image or device-write mismatch; every part passes (run on the bench without coverage counters) | `make test` (`classify` 401 to 408) |
| RTL line and branch coverage, after 3 excluded ranges | 90 % each | lines 99.0 % (1,979 of 1,998), branches 98.2 % (748 of 762); 94 of 128 cover points hit. From a rehearsal of `.ci/run` on a clean clone of this RTL, before the step-order monitor was added to the testbench | `make coverage` |
| formal proofs | ordering, ownership, nothing lost or duplicated | 57 properties and cover points pass: the voter rule proved unbounded for one channel and the whole voter, the egress stage proved, the hold buffer's single release bounded at depth 14 and reduced sizes (the five proofs run side by side; the hold-buffer proof took 847 s in a rehearsal of the CI run on a clean clone) | `make formal` |
| mutants | 30 drawn, at most 2 waived | 50 rows, half in control logic: 46 killed, 3 proved equivalent by a tool in every run (M17, M18, M36), 1 waived because it does not build (M33), no known issue. From a rehearsal of `.ci/run` on a clean clone, before the step-order monitor. Details and the weaker kills in `doc/testplan.rst` (Mutants) | `make mutants` |
| CI run (`.ci/run` on a clean clone) | about 30 minutes | missed. The last CI run of the project passed in 80 minutes (4,799 s). A rehearsal on a clean clone of this design passed in 93 minutes (5,586 s) on eight cores, with other builds beside it for its first 40 minutes; its tail was the 1 MiB patrol pass and the mixed-traffic run, which now start with the first long runs (not timed since) | `.ci/run` |
| cells, 1 MiB build | | 419,422 cells, 468,192 um2 with the macros | `make synth` |
| cells, 64 KiB build | | 433,786 cells (28 of them macros), 133,354 um2 with the macros; three copies of every triplicated register (230 each), each with its flops; by unit and part in Synthesis and layout | `make netlist` |
| clock, 1 MiB build, slow corner, data paths after the floorplan repair | 450 MHz (2,220 ps) | met before placement: worst setup slack +178.2 ps, no negative data-path slack, on the APB read path from `paddr_i` to `prdata_o` | `make synth` |
| layout of the 64 KiB build, unit by unit | every net routed, no DRC or slack violation | see the layout table in Synthesis and layout; laid out so far from this RTL with the composed port budgets: `u_reset_ctrl` and the router's AR table `u_router.u_ar_table` meet every figure, `u_voter`, `u_word_arb` and `u_watchdog` miss setup at the slow corner by 172.1, 353.4 and 161.2 ps. Every other unit and part not run with these budgets | `make pnr UNIT=...` |

## Synthesis and layout

Synthesis keeps every top-level instance of `cv_top` as a module of its own, and so it does
with the children of the three units that are too large for one layout (the `PARTS` list of
`syn/config.mk`). Cells inside a unit or part may be flattened into it, except the three copies
of every triplicated register, which keep their own modules. `make netlist` synthesizes the
64 KiB build and prints the table below (standard cells without the macros). The 1 MiB build
differs in the SRAM controller and its macros.

| unit instance | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_reset_ctrl` | `cv_reset_ctrl` | 71 | 21 | 0 |
| `g_ingress[0].u_ingress` | `cv_lane_ingress` | 16,244 | 2,863 | 0 |
| `g_ingress[1].u_ingress` | `cv_lane_ingress` | 16,178 | 2,863 | 0 |
| `g_ingress[2].u_ingress` | `cv_lane_ingress` | 16,234 | 2,863 | 0 |
| `u_voter` | `cv_voter` | 15,155 | 1,897 | 0 |
| `u_router` | `cv_router` | 50,120 | 8,951 | 0 |
| `u_hold_buffer` | `cv_hold_buffer` | 45,964 | 5,337 | 1 |
| `u_egress` | `cv_egress` | 24,370 | 3,520 | 0 |
| `u_resp_merge` | `cv_resp_merge` | 12,879 | 1,676 | 0 |
| `u_replicator` | `cv_replicator` | 10,348 | 1,143 | 0 |
| `u_sequencer` | `cv_sequencer` | 32,741 | 5,655 | 0 |
| `u_sram_ctrl` | `cv_sram_ctrl` | 126,676 | 16,292 | 24 |
| `u_undo_log` | `cv_undo_log` | 12,581 | 2,005 | 3 |
| `u_watchdog` | `cv_watchdog` | 6,695 | 1,139 | 0 |
| `u_word_arb` | `cv_word_arb` | 652 | 54 | 0 |
| `u_event_log` | `cv_event_log` | 16,102 | 3,474 | 0 |
| `u_regfile` | `cv_regfile` | 30,748 | 3,645 | 0 |
| (top level and anything not listed) | `cv_top` | 0 | 0 | 0 |
| total |  | 433,758 | 63,398 | 28 |

The 64 KiB build is about ten times the 40,000 cells that one layout takes here, so `make pnr`
lays it out unit by unit. A unit is synthesized again from its own RTL as the top, with the
parameters that its parent passes to it, and then placed and routed alone with the flow
configuration (`syn/config.mk`) and constraints (`syn/constraint.sdc`) of the whole block.
`make pnr UNIT=u_voter` runs one unit in `build/pnr/u_voter`, and `make pnr` without `UNIT`
synthesizes the block, prints the table and lays out every unit and part in turn. It stops
after the table while any of them is above the limit.

The router, the hold buffer and the SRAM controller are laid out by their children instead.
The children's widths in `PARTS` are the sizes of the types that the parent passes, written out
as numbers. From the same `make netlist`:

| part | module | standard cells | flops | macros |
|---|---|---|---|---|
| `u_router.u_ar_queue` | `cv_router_queue` | 10,616 | 1,881 | 0 |
| `u_router.u_aw_queue` | `cv_router_queue` | 10,616 | 1,881 | 0 |
| `u_router.u_w_queue` | `cv_router_queue` | 20,042 | 3,729 | 0 |
| `u_router.u_ar_table` | `cv_router_ar_table` | 8,245 | 1,460 | 0 |
| (own logic of u_router) |  | 601 | 0 | 0 |
| `u_hold_buffer.u_beats` | `cv_hold_beats` | 3,417 | 525 | 1 |
| (own logic of u_hold_buffer) |  | 42,547 | 4,812 | 0 |
| `u_sram_ctrl.u_fill` | `cv_sram_fill` | 140 | 27 | 0 |
| `u_sram_ctrl.u_read_pipe` | `cv_sram_read_pipe` | 23,863 | 2,618 | 0 |
| `u_sram_ctrl.u_write_merge` | `cv_sram_write_merge` | 33,741 | 6,201 | 0 |
| `u_sram_ctrl.u_word_slot` | `cv_sram_queue` | 1,721 | 264 | 0 |
| `u_sram_ctrl.u_rec_slot` | `cv_sram_queue` | 892 | 206 | 0 |
| `u_sram_ctrl.u_replay_slot` | `cv_sram_queue` | 2,303 | 623 | 0 |
| `u_sram_ctrl.u_scrubber` | `cv_scrubber` | 1,722 | 264 | 0 |
| `u_sram_ctrl.u_row_pipe` | `cv_sram_row_pipe` | 50,507 | 5,928 | 0 |
| `u_sram_ctrl.u_arb` | `cv_sram_arb` | 37 | 3 | 0 |
| `u_sram_ctrl.g_bank[0].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[1].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[2].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[3].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[4].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[5].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[6].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| `u_sram_ctrl.g_bank[7].u_bank` | `cv_sram_bank` | 1,192 | 0 | 3 |
| (own logic of u_sram_ctrl) |  | 2,214 | 158 | 0 |

The router splits well, with 601 cells left in its own logic. The SRAM controller's row
pipeline (50,507) and the hold buffer's own logic (42,547) stay above the limit, and no layout
holds the parents' own logic (see Known issues).

### Layout results

Each row is a `make pnr UNIT=...` run of this RTL with the port budgets below, with its
standard cells after synthesis, the worst setup and hold slack of the routed layout at the slow
(WC) and fast (BC) corners, and the router's DRC count.

| unit or part | cells | setup WC | hold WC | setup BC | hold BC | DRC errors | routed |
|---|---|---|---|---|---|---|---|
| `u_reset_ctrl` | 71 | +604.3 ps | +47.9 ps | +808.1 ps | +14.3 ps | 0 | yes |
| `u_voter` | 10,669 | -172.1 ps | +51.6 ps | -39.9 ps | +17.2 ps | 0 | yes, setup missed |
| `u_word_arb` | 660 | -353.4 ps | +35.0 ps | -293.8 ps | +11.6 ps | 0 | yes, setup missed |
| `u_watchdog` | 6,393 | -161.2 ps | +33.8 ps | -31.9 ps | +13.2 ps | 0 | yes, setup missed |
| `u_router.u_ar_table` | 8,490 | +66.4 ps | +51.6 ps | +219.4 ps | +31.3 ps | 0 | yes |

The worst paths of the voter and of the watchdog leave a flop for the event log's record port
(`events.event_rec`), whose boundary time is 103 ps because the event log needs the rest of the period before placement.
The budgets are timed with an ideal clock, so the clock tree latency of the laid-out unit
(160 to 170 ps here) comes out of such a small window. The word arbiter's worst path runs from
the sequencer's word request address to the SRAM's (`sequencer.req_addr[1]` to
`sram.req_addr[1]`). No timed path of the whole netlist uses that bit, so both ports keep the
default 55 % budget, and the unit laid out alone times a path through it that the block does not
have. Its other paths are not reported.

### Port budgets

A unit laid out alone sees its ports through input and output delays, and these must add up
along every path between units.

- A port of a unit that is also a port of `cv_top` keeps the block's budget: at most 666 ps
  (30 % of the 2,220 ps period) and at least 111 ps (5 %), in and out.
- A port between two units has a boundary time from `syn/port_budgets.tcl`. The sender's output
  must be there by that time, and the receiver's input starts from it. `make budgets` writes the
  file with OpenSTA from the whole 64 KiB netlist at the slow corner. For each port it takes the
  window between the latest arrival and the earliest required time at the pin that drives it,
  and splits it in the proportion of the worst path's delay before the port to its whole delay,
  taken as ending at the clock edge. Every unit on that path then keeps about the same share of
  its slack, and that share must also pay for the wires at its ports. A module laid out for
  several instances takes the tightest time of each port.
- A port between units without a timed path in the whole netlist or with negative slack there,
  and every port driven by the reset controller (the units' resets and the supervisor reset
  among them), keeps 55 % of the period as input and output delay, so the two sides use at most
  90 %.
- The minimum input delay of a port between units is 55.5 ps (2.5 %), and the sender's minimum
  output delay is -55.5 ps, so the sender holds its output for as long as the receiver assumes.
- Only pins that feed two-flop synchronizers are untimed (`sup_reset_req_i`, `sys_irq_i`, and
  `rst_ni` at `cv_top` and at the reset controller).

The error interrupt `irq_error_o` leaves the register file both as a block port and towards the
replicator, so it takes the boundary time of a port between units.

We keep no fixed allowance for the wire at each boundary. A unit that only passes a signal on
(the voter from the lane heads to `voted`, for example) has almost no delay on that path, and two
fixed allowances at its ports would leave it less than nothing. The margin for the wires is
therefore each unit's share of the slack, which is small on paths with little slack.

The budgets come from the synthesized netlist before any timing repair, where wires have no
delay and high-fanout nets are unbuffered. Its worst setup slack there is -8,549.85 ps with the
reset paths cut. A port on a path with negative slack there has no window to share and keeps the
default 55 % budget, so a path that passes through a unit on such ports is not held to the
period (82 of the 30,134 timed port bits).

## Known issues

Each line is a feature not yet built, a missed target or a failing test kept in the suite.

| item | reason |
|---|---|
| bank model: the write-back drop rule | never acts in the modelled pipeline, so no planted fault shows it can fail |
| CI run time | the aim of about half an hour is missed (see Measured results). To fit the CI limit, the second and third seeds of the top-level, 32 KiB, SRAM and latency tests run only in `make regress`, outside CI, and were last run one by one when they were added. Each test area sits in one initial block, which Verilator writes as one coroutine of up to 206,000 lines, and GCC takes time quadratic in its length at -O1, so the Makefile compiles every file holding a coroutine over 20,000 lines at -O0 (8 to 13 % more simulation time). The rule finds those files by reading Verilator's output, so a Verilator that writes coroutines differently would quietly bring back half-hour builds |
| `make pnr` | not every unit and part has been laid out with the composed budgets (see the layout table in Synthesis and layout). `u_sram_ctrl.u_row_pipe` and the hold buffer's own logic are above 40,000 cells, so `make pnr` without `UNIT` stops after the table. The layouts are not assembled under `cv_top`, so no timing of the assembled block exists |
| port budgets | taken from the synthesized netlist before timing repair and without wires; 82 port bits on paths with negative slack there keep the default 55 % budget, which does not hold a path through a unit to the period; no fixed margin is kept for the wire between units, only each unit's share of the slack; only the worst path through each port sets its time; a module laid out for several instances takes the tightest time of every port, and the router's three queues share one module; the budgets are timed with an ideal clock, so an output that leaves a flop with a boundary time under the clock tree latency of its layout fails after clock tree synthesis (the record port `events.event_rec` of the voter and of the watchdog, boundary 103 ps, misses by 172.1 and 161.2 ps); a port with no timed path in the whole netlist (an address bit the receiver ignores, for example) keeps the default budget, so a unit laid out alone may fail on a path the block does not have (`u_word_arb`) |
| cell count | far above the 55,000 planned. In the 64 KiB build the SRAM controller (126,676), the router (50,120) and the hold buffer (45,964) hold most of them, then the sequencer (32,741), the register file (30,748) and the three lane ingresses (about 16,200 each) |
| SRAM row pipeline above the layout limit | `u_sram_ctrl.u_row_pipe` has 50,507 cells, 45,883 of them in its own logic with 4,590 plain flops (the row bytes and check bits of each stage). It needs its stage registers and its stage-3 correct, merge and encode datapath moved into child modules, for example one module for a stage's row register and one for the merge, so that each part holds under 40,000 cells. Keeping its existing syndrome, correction and encoder children as modules was not measured |
| hold buffer above the layout limit | only `u_beats` (3,417 cells) is a child module; the hold buffer's own logic holds 42,547 cells, of which 16,752 are the sixteen held-write entries (triplicated) and about 23,000 the steering, ring pointers and per-entry search. The entries and the search over them must move into a child module of their own to bring both sides under 40,000 cells |
| parents of split units | no layout holds the own logic of the router (601 cells), the SRAM controller (2,214) or the hold buffer, and the parts are not assembled under their parents |
| synthesis timing | measured after the floorplan repair and before placement with the reset tree cut, because its nets are unbuffered then; wire load is estimated and no timing of the assembled layout exists. The 1 MiB figures are those of this RTL; the data-path timing of the 64 KiB build was measured only through `make budgets`, which takes the slack of each port from it and prints no summary |
| gate-level simulation | `make gls` fails. The 64 KiB netlist leaves reset with every checked control output known for the first 121 checked cycles (137 cycles after `rst_ni` rises), and then `lane_halt_o`, `lane_reset_o`, `irq_error_o`, `sup_fault_o` and later the ready and valid outputs turn unknown (54,268 of 72,000 checks over 4,000 cycles). The first unknown signal between units is the voter's `tmr_corrected_o`, one cycle after the voter's reset ends. Its `u_aw_added` register loads the burst length of the lane AW heads, which come from FIFO storage without reset, in a cycle that adds no burst, and the copy compare of `cv_tmr_reg` reports its three equal unknown copies as an unknown correction. In silicon those copies would hold equal values. A cycle later the voter's owed W-beat count `u_owed`, which is control state, turns unknown too, and this was not traced further. The unknown correction flags reach the register file's correction event, the event log and the SRAM controller's record slot. No top-level test has been run on the netlist |
| formal proofs | the hold-buffer release proof is bounded at depth 14 and runs at 4 writes, 8 beats and 4 open writes; the egress as a whole, the held-write order at its port and the eventual release of a committed write are not proved |
| coverage | 35 of the 128 written cover points were not hit and 83 of the 151 cover point names in `doc/testplan.rst` are not written; the coverage figures predate the last two harness changes |
| single-copy logic | the data bytes of the SRAM row stage are one copy (their check bits cover them only after the merge), and so is word-port write data after issue, so one upset there commits a wrong state word under fresh check bits (design review QU-3); the SRAM stage-4 mark register and the replay's mark-error bits are plain flops, and no test flips them (UM-3) |
| undo-log marks | two log upsets in one marked codeword that keep its syndrome class are not detected: an uncorrectable codeword becomes another uncorrectable one, and a single-error codeword of a bad row is written back with its error at another position |
| SRAM queue tests | the top-level test of a poisoned W entry holds the undo-log hand-off ready low for a few cycles, with assertions off, to place a W beat behind the queue head; R, B, correction write-back and replay-slot entries have SRAM-bench tests only; the router AR table keeps its entries under check bits and has not been checked for the same unused uncorrectable flag |
| `egress_frozen` 1421 and 2421 | fail: 4 and 9 AR beats are in flight at the end of the freeze where the test expects 10. The lane program of these seeds is thought to stall on a cache fill before it issues ten reads, which would make it a limit of the test; this was not confirmed |
| event records on a supervisor reset | a record waiting in the SRAM controller's record slot when a supervisor reset arrives is lost, and neither the drop count nor the ring shows it |
| `TIME_HI` after a supervisor reset | the upper half of `TIME` latched by a `TIME_LO` read is held in the register file and cleared by a supervisor reset, while `TIME` itself runs on |
| state-word throughput | checkpoint-slot writes take about 2.9 cycles each on the SRAM word port, so the state step takes about 1,480 cycles instead of about 1,040 |
| mutants | M33 does not build and is waived. M36 is proved equivalent only under the rollback rule that a discard comes after every uncommitted write is placed and its OKAY has gone; the rule is asserted in every top-level run and not proved. M06 is killed only because a lane is slow to halt in its test, and no check bounds the halt step. M20 is killed by the 400,000-cycle watchdog. The step-order monitor that catches M05's order fault was shown on a copy built by hand, and M05's row still names `seq_registers` |
| testbench reach | outside the ladder tests the harness follows the watchdog's own decision to reset a lane (a rung-2 episode open at the halt), so a wrong climb there is followed, not flagged; only the ladder tests check the rung against the reference model; `writes_over_limit` keeps a majority of lanes over 16 outstanding writes, but no check shows that it closes the router checker's write-side gate; in `hold_full_w_queues` the rollback's halt step is thought to run to its 4,096-cycle limit, because the three seeds close at one cycle whatever the hold time (not measured); the held-write W hold-off at the egress has an assertion but no cover point; the event-record model assumes a record leaves the queue head within 64 cycles, which the specification does not give, and the testbench, not the model, decides which events most actions post; the voter and undo-log self-test benches take their programs from seeds written into the bench; the unit benches do not check the units' TMR correction flags; nothing shows that the datapath with injection idle equals the one without it; the slot of the first commit after a reset is not checked (the boot checkpoint must write slot 0); the harness closes a sequence on a halt fall without leaving out a lane under an outbound upset, which a control-delay upset inside a sequence could close early (found by reading, not seen in a run) |
| repeated code | `cv_tmr_reg_flip` repeats the body of `cv_tmr_reg` with one flip term; they are not folded into one module because the testbenches reach the copies of `cv_tmr_reg` by hierarchical path; the event-slot numbering is written out in both `cv_event_log` and `cv_reg_counters`, and the ring-read sequencing in both `cv_evlog_ring_read` and `cv_reg_ring` |
