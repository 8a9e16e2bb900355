# Galago-HA

Galago-HA is the directory home agent of one address slice of a 16-requester coherent mesh. It keeps an
inclusive snoop filter with SECDED, orders same-line requests in chains linked through its trackers, runs
MOESI with owner-to-requester forwarding and acknowledgement counting, executes far atomics at the home,
and reads and writes memory over AXI4. One RTL gives a large build (16 requesters, 16 x 4,096 filter,
128 trackers, 96 reads in flight) and a small one (4, 8 x 1,024, 32, 24).

Release 1.1 is the current release: release 1.0 with far atomics executed at the home. Its figures
below were measured on its final RTL, and its known issues, listed at the end, hold no data corruption,
hang or missing feature. The main branch has since gained cache stashing: its specification,
protocol model and flows in the RTL, with their tests. Stashing is not yet complete enough for a
release (see its section after the figures and the known issues).

```
 requests ──► ingress ──► issue S1 ─► filter RAM S2..S4 ─► decision S5 ─┬─► snoop fan-out ──► snoops
 (credits)    QoS, age     bank slots,  SECDED, tag match,   protocol    ├─► AXI4 master ─────► memory
              same-line    set lock     victim, PLRU         table       └─► egress ──────────► Comp, CompData
                 order         ▲                                 │
 snoop answers ──► gather ─────┴──── trackers, chains ◄──────────┘
 data ───────────► data buffer (one line slot and one operand a tracker, partial-write merge, atomic ALU)
 APB4 ───────────► registers, error log, what-if overrides, event counters
```

The design is described in `doc/` (reStructuredText): `interface.rst` specifies every port, message,
outcome and register, `microarchitecture.rst` explains the pipeline and the units, `protocol_models.rst`
gives the Murphi models and what they found, and `design_review.rst` keeps the review table. The register
header for software is `sw/gha_regs.h`.

## Running the checks

```
make ci                       # the CI command: lint, design read-in check, proofs, one-line RTL
                              # faults, unit and top-level tests, line and branch coverage
make test                     # every unit testbench and every top-level case in the simulator, both builds
make test-top-one TEST=smoke BUILD=small   # one case in the simulator (SEED=N for another seed)
make coverage                 # the Verilator runs of CI with coverage on, and the coverage report
make mutants-equiv            # the proofs of the equivalent and waived mutants (ID=M05 for one), outside CI
make figures                  # the performance figures
make model                    # the Murphi protocol models (rumur), outside CI
make model-full               # the pipeline model on both sets, outside CI
make synth                    # synthesis and timing of the large build (make synth-large)
make synth-unit UNIT=gha_sf   # synthesis and timing of one unit
make pnr                      # layout of the small and then the large build (pnr-small, pnr-large)
make pnr-unit UNIT=gha_trk    # layout of one unit with the large build's parameters
make equiv                    # netlists against the RTL: large build unit by unit, small build whole
make gls                      # gate-level runs of the small build's netlist from an all-X start
```

`.ci/run` installs what it needs and runs the CI command. `make ci` runs the proofs first, on their
own, because each has a wall-clock limit of 600 s that a proof sharing its core could run past. It
then runs every other check in one job pool of a job a core (`CI_JOBS`, `nproc` by default), so that
a machine with fewer cores takes longer but runs the same checks. The coverage binaries start first
and the longest runs next. Every stage runs to its end, and CI fails if any of them failed.

CI makes each top-level run (case, build and seed) once. The simulator and Verilator check the same
assertions, so a case that runs under Verilator with coverage on one build runs in the simulator on
the other, with every seed in both. The split was chosen by the CPU time of each run, which is given
on the verification page (section Run time).

| Runs in CI | Simulator | Verilator with coverage |
|---|---|---|
| top-level cases, and every new case | small build | large build |
| the cases listed in `DV_SIM_LARGE_TESTS` in `dv/dv.mk` (21 cases: the longer ones, the three with the second home, `stash_drop_target`, whose target above N_REQ exists only in the small build, and `dom_exit_walk_share`, whose large-build run is long) | large build | small build |
| unit testbenches | seeds 2 and 3, the register block's long carry run and the debug unit's own testbench (`make test-unit-rest`) | seed 1 of every build and variant |

The test summary of CI (`ci-summary`) counts the results of both tools, names the tool of each
failure and counts a missing result as a failure. Its last line is `N passed, N failed`, and a
failure that `dv/known_issues.txt` does not list fails CI. `make test` still runs every case in the
simulator on both builds, and `make coverage` makes the Verilator runs of CI alone.

A surviving mutant is an equivalent row when its proof passed in both builds, and such rows have no
limit. Any other survivor must be waived with a reason, and at most two rows can be. The proofs run
outside CI. `make mutants-equiv` records the builds that each proof passed and the SHA-256 of every
file that it read in `dv/mutants/proofs.tsv`, and `make mutants` fails when one of those files has
changed since. An RTL change under a proof must therefore come with a new run of that proof and the
updated record. In the last `make mutants-equiv` the small-build proof of M43 took 905 s on a loaded
machine, and M05, M18, M42 and M82 took 129 s together for both builds.

CI aims at 30 minutes on eight cores and 90 minutes on two, which leaves room below its limit of two
hours for the cases that later features add. Before each run was made once, every case ran in the
simulator and again under Verilator on both builds. On that arrangement and the release 1.1 RTL, a
`.ci/run` held to two cores was stopped after 73.5 minutes with only 34 of the 286 simulator results
made, and a `make ci` of commit f9f197b on all eight cores of a machine shared with other jobs passed
in 41.6 minutes with 7,615 s of CPU time (verification page, section Run time).

| `.ci/run` on a fresh clone, empty HOME | Commit | Wall time | Result |
|---|---|---|---|
| two cores (`taskset -c 6,7`), while the other six cores ran other jobs for most of its time | 1f68e4e | 36.1 min (2,165 s), proofs 6.7 min | passed |
| eight cores, nothing else running | 5c03868 | 11.2 min (670 s), proofs about 2 min | passed |
| eight cores, with the layouts of both builds, the equivalence runs and `make figures` running beside it for most of its time | 6e949b9 (stash flows) | 22.3 min (1,339 s) | failed at one stage: the mutant runner refused M96, whose line text the stash pick holds twice; every other stage passed |
| eight cores, with the layouts of both builds, the equivalence runs and `make figures` running beside it for most of its time | aa8676a (current RTL) | 25.9 min (1,551 s) | failed at two stages: the mutant runner refused M107, whose moved line's text the register's reset holds nearby, and the coverage report missed the two cover points of a stash entry's retry; every other stage passed |
| eight cores, with the large build's layout running beside it for its first 6 minutes | 5577fe1 (current RTL, M107 named, `stash_entry_retry` added) | 20.5 min (1,232 s) | passed |
| six cores (`taskset -c 2-7`), while a two-core run used the other two | fa6a33a (the same RTL, with the testbench's shared includes) | 22.0 min (1,322 s) | passed, with the same counts as the run of 5577fe1 |
| two cores (`taskset -c 0,1`), nothing else running | c69f004 (the tree of fa6a33a with documents changed) | 47.9 min (2,874 s), proofs 6.3 min from the start | passed, with the same counts as the run of 5577fe1 |
| eight cores, nothing else running | cc2430f (the same RTL, one shared wildcard broadcast check in the testbench) | 19.3 min (1,155 s) | passed, with the same counts as the run of 5577fe1 |

Both of the first two runs made the 23 proofs, the 82 mutant rows, lint, the design read-in check,
306 top-level results and 16 unit runs with coverage, and the unit runs of `make test-unit-rest`, and
all of them passed. Their commits differ in documents only. The run of 6e949b9 made 25 proofs, 104 mutant rows, 378 top-level results and
the same unit runs. M96 now names its line, and `make mutants` then passed in full on the RTL of
that run (see Verification). The run of 5577fe1 made 25 proofs, 104 mutant rows, 403 top-level results and the same
unit runs, and all of them passed, with the 5 known issues of `dv/known_issues.txt`. The two-core run
of c69f004 made the same proofs, mutant rows, results and unit runs with the same counts, 2,874 s of
wall time against the limit of two hours and the aim of 90 minutes. A
`make ci` of 5c03868 on eight cores, measured part by part, used 5,306 s of CPU time, with three
more proofs, six more cases and one more unit testbench than the run of f9f197b.

Four earlier changes brought the CPU time down from 15,495 s: the coverage binaries are compiled at
-Og instead of -O0, the tracker checker's plain close bound was kept in a shift register instead of a ranged
sequence that Verilator expands per cycle and tracker (that bound has since been replaced by the
counted one, see the formal page), the simulator runs on one thread in the job
pool, and a mutant row stops at its first failed check. The mutant runner also no longer leaves its
job slot idle while it waits for a second one, which with two jobs kept one core unused.

The layout, equivalence and gate-level targets take longer than CI allows and run outside it. The
tools that run each step and their versions are listed in `tools/README.rst`.

## Features of release 1.0

- Request ingress with a buffer and 4 credits a requester, same-line arrival order, QoS with age promotion.
- Snoop filter of four single-port banks with bank slots, set interlock, reset sweep, SECDED (single
  errors corrected and written back, double errors kept as wildcards and answered by a broadcast),
  tree pseudo-LRU, victim choice and back-invalidation.
- 128 trackers with a reserved entry for each requester and four for recalls, same-line chains with
  the two-step close, the handoff op issued in the cycle of the last answer (CompAck or SnpResp).
- The full protocol table: forwarding, AckCnt (zero included), upgrade conversion, stale write-backs,
  write-backs crossing forwards, WriteUnique full and partial with merge, CleanShared and CleanInvalid.
- AXI4 master with tracker-index IDs and the read limit; poisoned data and logged errors on SLVERR and
  DECERR. APB4 registers, error log, interrupt, what-if overrides, ECC injection, event counters and
  high-water marks.
- Debug unit that only observes: four 64-bit probe lanes over 15 groups from the ports, the pipeline
  and the trackers, four masked comparators, an 8-state trigger engine with two 32-bit counters, and
  a 2,048 x 128 trace buffer (stop when full, or circular with a post-trigger count) whose capture
  ends exactly 6 cycles after its last sample.
- Domain exit: DomainExit stops the requester's credits, and a walk of every snoop filter set recalls
  its lines (SnpCleanInv to it alone, dirty data to memory) alongside traffic, repeating passes until
  one is clean. Exits run one at a time, and dom_ack falls once no transaction names the requester.

## Far atomics, added in release 1.1

- AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare (request opcodes 0xA to 0xD) with ADD, CLR,
  EOR, SET, SMAX, SMIN, UMAX and UMIN on 1 to 8 bytes, swap on 1 to 8 bytes and compare on 1 to 16
  bytes, naturally aligned within one beat. The operand comes as one WrData beat after DBIDResp, and
  the old value returns in a one-beat CompData (Comp for AtomicStore), with no CompAck.
- The home snoops every holder (the requester too), reads memory, and executes only once the operand,
  both read beats and every snoop answer are in, so no sharer and no late dirty owner can see or
  overwrite a stale result. An atomic never allocates a snoop filter entry.
- A three-stage ALU in the data buffer (align, operate with the 64-bit add as a carry tree and the
  compare in 32-bit halves, insert) whose result feeds the next atomic of the line straight from its
  insert register. A run of atomics on one line passes the new line from member to member with one
  memory read and one memory write, and members close in chain order.
- Malformed atomics (size, alignment, operation) are answered with err PROTOCOL and logged as
  ATOMIC_MALFORMED (0xB). Poison follows the spec: a poisoned operand fails that atomic alone, a
  poisoned or failed line fails every atomic of the run. Events 24 (ATOMIC_EXEC) and 25 (LINE_PASS).
- The specification first, then a Murphi model of atomics with the passed line and the races of the
  review (`make model`, and `make model-faults`, which requires rumur to catch six faulty copies).

## Measured results

Figures come from the tests of `make figures` (top-level testbench in the simulator, fixed seeds) on
the current RTL (commit aa8676a), together with `dom_exit_idle` and the two non-intrusion tests. The
release 1.1 figures are given where they differ.

| Figure | Requirement | Large build | Small build |
|---|---|---|---|
| request port to snoop, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| request port to AR, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| R channel busy, read misses every 2 cycles, 150-cycle memory, cold filter | at least 90% | 100% | 30.96% (24 reads in flight; release 1.1 31.0%) |
| the same with full caches (32 lines a cache, filter not full) | reported | 99.96% (release 1.1 99.98%) | 30.15% (30.0%) |
| the same with full caches and a full snoop filter (every miss recalls a victim) | reported | 99.55% (99.58%) | 26.36% (26.6%) |
| 16 ReadUnique to one line (4 in the small build), 4-cycle memory, quiet mesh, worst latency in single handoffs | at most 16 | 15.10 (single handoff 21 cycles; release 1.1 15.24) | 4.19 (4.24) |
| the same with the line Modified in one cache, the others asking at once, default memory | at most 16 | 13.76 (single handoff 21 cycles) | 2.81 |
| the two figures above with random snoop answer delays (1 to 7 cycles), FwdData delays (1 to 6) and CompAck delays (1 to 7), no mesh trip, against the mean single handoff under the same delays | at most 16 | 19.43 and 16.15 (single handoff 13.12 cycles), MISSED | 5.58 and 3.20 |
| the same with 4-cycle mesh trips | at most 16 | 17.35 and 16.63 (single handoff 23.62 cycles), MISSED | 4.74 and 3.33 |
| trace trigger-to-stop latency, measured from the trigger sample's cycle | fixed and documented (6 cycles) | 6 cycles | 6 cycles |
| DomainExit to the fall of dom_ack, no traffic, no line held | reported | 5,133 cycles | 1,293 cycles |
| the same beside a saturated request port, against the idle exit of the same run (`dom_exit_walk_share` in CI: large build in the simulator, small under Verilator) | at most 4 times the idle exit | 3.20 times | 2.79 times |
| uncontended atomic, request port to AR or first snoop | at most 6 cycles | 6 cycles | 6 cycles |
| 16 AtomicLoad ADD to one line at once (4 in the small build): memory reads and writes of the run | one each | 1 and 1 | 1 and 1 |
| the same: worst cycles between atomics once the first has executed | at most 8 | 3 | 3 |

The hot-line figures on a quiet mesh come from `hot_line` and `hot_line_modified`, which use fixed
4-cycle trips, a 1-cycle snoop delay and a CompAck sent at once. Under the requirements' random snoop
delays with requesters that take a few cycles to send CompAck (`hot_line_delays`), the large build
misses the target. A handoff inside a chain waits for the previous requester's delay from its data to
its CompAck, the CompAck's trip and up to 5 cycles in the home, where a lone request costs its own trip
and 6 cycles, so a CompAck delay of more than about one cycle uses up the margin of each handoff. No
request was overtaken in any of these runs. The small build's four requesters have no target of their
own. The R-channel and hot-line figures moved slightly with the stash flows (commit 6e949b9), which we
put down to a CompData leaving one cycle earlier when the egress queue is empty (not traced), and did
not move again with the later repairs.

`atomic_hot_counter` also checks that the old values are distinct, follow the arrival order and that the
line ends with the sum. The test `dbg_non_intrusion` runs random traffic into two homes, one with the
trigger engine armed and a capture running and one whose debug unit is never accessed, and finds every
functional port identical in every cycle; `dbg_non_intrusion_atomics` and `stash_dbg_non_intrusion` do
the same with atomics and with stashes in the traffic. The small build's R-channel figures are bounded
by its 24 reads in flight against a 150-cycle memory.

## Verification

| Check | Make target | Result |
|---|---|---|
| unit and top-level tests, both builds, with assertions on (in CI each run is made once, in the simulator or under Verilator, see Running the checks) | `make ci` (`make test` runs every case in the simulator) | the eight-core CI run of 5577fe1: 403 top-level results passed and none failed, with 5 known issues (`stash_latency` and `stash_latency_flows` on both builds and `hot_line_delays` on the large build, `dv/known_issues.txt`), and every unit run passed |
| line and branch coverage and the cover points under Verilator, each case on its coverage build with every seed, and seed 1 of every unit testbench | `make coverage` | the same CI run: lines 99.8% (539 of 540) and branches 99.8% (1,264 of 1,266) over all runs, large build 99.8% and 99.4%, small build (the 21 cases it runs under Verilator) 97.2% and 98.1%, unit testbenches 99.7% and 99.0%, and all 141 cover points hit |
| proofs, all unbounded (k-induction or PDR) | `make formal` | 25 proofs: FIFO at two depths, ingress order, credits, offers and throttle, the filter's issue rules with the exit walk's turn, the data buffer merge and execute path and its merge of a partial write with a stash, the atomic ALU, the tracker chains' order, exactly-once start, progress and place with the stash FINAL as a source of its own and its one-cycle hold, and the close and hold bounds at 32 and 128 trackers; all 25 passed in the same CI run |
| handoff budget, five cycles from the last answer to the successor's snoop or AR, every top-level case of both builds | `make test-top` | the checker runs in every top-level run of both tools in CI and passed in the run above; the counts of the release 1.1 RTL (111,227 handoffs watched, none late in 284 results) were not taken again |
| one-line RTL faults | `make mutants` | 104 rows in every unit: in the same CI run 99 killed, 4 equivalent (proved in both builds), 1 waived (M43), none failed or gone; M96 and M107 name their moved lines, and M72, M73 and M110 follow their lines or tests as the mutation page says |

The proofs, the mutants and the coverage figures are described in the formal, mutation and
verification pages of `doc/`. The Murphi models (`make model`, outside CI) and what they found are on
the protocol models page.

## Timing and layout

Synthesis maps the RTL to ASAP7 RVT cells and the PDK's RAM macros at the slow corner, against one
clock of 2,083 ps (480 MHz) and the port budgets of `syn/gha.sdc`. It gives two figures. The estimate
adds placed wires, the clock tree and the buffers that layout will build, so it is the one to compare
with layout. The ideal-clock figure leaves wide nets unbuffered, which makes it pessimistic on high
fan-out nets, and it moves by a hundred picoseconds or more between runs of nearly the same RTL.

| Run | Worst setup slack, estimate | Ideal clock: worst, failing endpoints | Cells | Registers | Macros |
|---|---|---|---|---|---|
| `make synth-large`, release 1.0 | +7.5 ps | -230.8 ps, 933 | 375,363 | 71,636 | 64 SRAM 256 x 256, 8 SRAM 256 x 128, 13 register files 128 x 64 |
| `make synth-large`, with far atomics | +2.1 ps | -348.6 ps, 1,601 | 419,163 | 78,158 | the same, and 4 more register files for the operands |
| `make synth-large`, ALU sum as a carry tree | +3.0 ps | -553.5 ps, 3,975 | 410,717 | 78,165 | the same |
| `make synth-large`, release 1.1 | +10.0 ps | -301.5 ps, 2,642 | 412,142 | 78,165 | the same |
| `make synth-large`, one-prefix close pick (RTL of ccd33f7) | +6.9 ps | -184.5 ps, 1,418 | 415,570 | 78,285 | the same |
| `make synth-large`, stash flows, first run (RTL of 34510b4) | +1.0 ps | -432.4 ps, 6,483 | 457,096 | 83,905 | the same, and 1 more register file for the snoop unit's held stash lines |
| `make synth-large`, stash flows after one repair (RTL of e7dab5a) | +9.9 ps | -269.1 ps, 2,657 | 455,760 | 83,899 | the same as the first run |
| `make synth-large`, current RTL (aa8676a) | +0.8 ps | -331.2 ps, 6,740 | 459,080 | 84,303 | the same |

With far atomics the worst path by the estimate was the ALU's 64-bit add, which synthesis built as a
ripple chain some 36 cells deep, and by the ideal clock it missed by 73.2 ps. The ALU's sum is now a
carry tree written out in gates, and no ALU path fails either figure. Synthesis spent the time this
freed on area elsewhere, so the large build lost 8,446 cells and its ideal-clock figure got worse.
The close pick of the tracker chains, the one path too deep in logic alone in the path list of the run
with the ALU's carry tree (-136.1 ps), is now one prefix over the ready entries with its levels kept, and its
pick is registered one-hot. In the last run none of its paths fails, and the nine failing ideal-clock
paths and their causes are listed on the microarchitecture page (Budgets).

`make synth-unit UNIT=gha_<unit>` synthesizes one unit with the large build's parameters and the mesh
budget on every port (30% of the period outside the unit on each side), so a path from an input port
straight to an output port has only 40% of the period. The figures below come from the unit runs of
`make equiv-large` on the release 1.1 RTL, which is the same synthesis with the stage record that the
equivalence checker reads. Before the ALU's carry tree, gha_dbuf gave +16.9 ps, -52.3 ps with 3
failing endpoints and 78,052 cells.

| Unit | Estimate | Ideal clock: worst, failing endpoints | Cells |
|---|---|---|---|
| gha_ingress | +13.1 ps | -35.2 ps, 53 | 52,728 |
| gha_sf | +50.6 ps | -73.7 ps, 36 | 24,527 |
| gha_trk | +17.1 ps | -49.2 ps, 80 | 179,133 |
| gha_dec | +7.2 ps | +32.0 ps, 0 | 1,423 |
| gha_snp | +207 ps | +175 ps, 0 | 10,661 |
| gha_bie | +85 ps | +224 ps, 0 | 11,052 |
| gha_bie_walk | +725 ps | +652 ps, 0 | 1,875 |
| gha_dbuf | +16.6 ps | +150.9 ps, 0 | 78,878 |
| gha_axi | +48 ps | +53 ps, 0 | 15,109 |
| gha_egr | +584 ps | +651 ps, 0 | 15,955 |
| gha_evc | +239 ps | +287 ps, 0 | 7,225 |
| gha_regs | +28.4 ps | +89.6 ps, 0 | 2,095 |
| gha_dbg | +10.1 ps | +74.3 ps, 0 | 18,591 |

The unit runs of `make equiv-large` on the current RTL (aa8676a) gave the figures below, with the
stash-flow RTL (6e949b9) in brackets where they differ.

| Unit | Estimate | Ideal clock: worst, failing endpoints | Cells |
|---|---|---|---|
| gha_ingress | +20.0 ps | -43.3 ps, 102 | 53,837 |
| gha_sf | +50.8 ps (+42.7) | +3.8 ps, 0 (-18.6 ps, 3) | 24,661 |
| gha_trk | +30.4 ps (+24.2) | -172.3 ps, 1,973 (+17.1 ps, 0) | 213,284 |
| gha_dec | +3.2 ps (+0.2) | -2.7 ps, 9 (-12.2 ps, 2) | 1,678 |
| gha_snp | +24.5 ps (+23.3) | +87.8 ps, 0 (+40.4 ps) | 16,866 |
| gha_bie | +84.7 ps | +223.7 ps, 0 | 11,052 |
| gha_bie_walk | +724.7 ps | +651.7 ps, 0 | 1,875 |
| gha_dbuf | +3.8 ps (+0.9) | +56.2 ps, 0 (+102.5 ps) | 81,554 |
| gha_axi | +48.1 ps | +52.6 ps, 0 | 15,109 |
| gha_egr | +548.9 ps | +521.8 ps, 0 | 16,037 |
| gha_evc | +417.2 ps | +470.3 ps, 0 | 7,377 |
| gha_regs | +10.1 ps | +77.0 ps, 0 | 2,089 |
| gha_dbg | +9.6 ps | +75.0 ps, 0 | 18,635 |

Every unit meets the estimate. By the ideal clock the tracker now fails on 1,973 endpoints, most of
them fed from `ack_trk`, `s2_set` and the recall link through unbuffered nets that the repairs did not
change, and synthesis gave figures from +17.1 ps to -172.3 ps on nearly the same tracker RTL during
the repairs. Layout, which buffers those nets, closes both builds with margin.

`make pnr-small` and `make pnr-large` lay each build out whole with the OpenROAD flow scripts on ASAP7,
from the synthesis netlist, at 2,083 ps with WC (slow) and BC (fast) corners; `make pnr-unit UNIT=...`
lays out one unit from the same config and SDC. The microarchitecture page gives the settings. A hook
after macro placement moves every RAM macro by less than half a track, so that its M4 pin column sits
between two M5 tracks, and blocks V4 just inside its pin edge. Without it the router left several
hundred spacing violations and shorts at the pins of the register files. Timing is read after
extraction of the routed wires. From the clock tree on, every port delay of `syn/gha.sdc` counts from
the clock's arrival at a reference register that sits at the tree's mean insertion delay, so the
neighbour's register is timed as if it hung on a tree like ours, at both corners. The report fails a
layout on negative setup or hold slack at either corner, on a missing figure, and on a port delay that
does not count from the reference.

| Figure | Small build (`make pnr-small`) | Large build (`make pnr-large`) | Small build, ports from the ideal edge (RTL of 6e949b9) | Large build, ports from the ideal edge (RTL of 6e949b9) |
|---|---|---|---|---|
| setup worst slack, WC | +269.1 ps | +216.9 ps | +282.8 ps | +5.5 ps |
| setup total negative slack, WC | 0 | 0 | 0 | 0 |
| hold worst slack, BC | +17.1 ps | +15.8 ps | +9.9 ps | +9.3 ps |
| setup worst slack, BC | +733.5 ps | +689.1 ps | +714.2 ps | +577.5 ps |
| hold worst slack, WC | +43.0 ps | +48.4 ps | +47.3 ps | +31.4 ps |
| port paths, setup at WC: input, output, APB | +318.8, +507.9, +422.5 ps | +222.6, +378.5, +320.9 ps | +282.8, +416.1, +288.1 ps | +5.5, +169.6, +118.0 ps |
| port paths, hold at BC: input, output, APB | +70.5, +58.5, +59.2 ps | +54.2, +62.7, +87.7 ps | +49.3, +249.0, +90.5 ps | +48.9, +401.3, +67.0 ps |
| reference and mean register clock arrival, WC and BC | 353.7 and 356.4 ps, 199.3 and 201.2 ps | 616.5 and 615.4 ps, 341.9 and 350.1 ps | none | none |
| hold buffers inserted | 480 | 1,062 | 10,484 | 37,497 |
| core area, utilization | 108,771 um2, 51.4% | 429,971 um2, 61.7% | 108,433 um2, 52.2% | 429,193 um2, 62.4% |
| cells, macros | 188,994, 38 | 540,764, 90 | 195,957, 38 | 572,004, 90 |
| DRC violations after detailed route | 0 | 0 | 0 | 0 |
| antenna violations, unrouted nets | 0, 0 | 0, 0 | 0, 0 | 0, 0 |
| run time, peak memory of a step | 10.7 min (two threads), 3.2 GB | 22.7 min (four threads), 7.9 GB | 7.0 min (four threads), 3.2 GB | 24.8 min (three threads), 8.2 GB |

The first two columns are the layouts of the current RTL (commit aa8676a). The last two are the
layouts of the stash-flow RTL with the earlier constraints, which timed every port from the ideal
clock edge. An input then launched at the ideal edge while its capturing register sat some 350 ps
(small) to 570 ps (large) down the tree at WC, so setup was credited that delay beyond the budget and
the minimum delays made the hold repair insert tens of thousands of buffers, through which the large
build's worst path ran. Setup at BC, hold at WC, the port paths and the hold buffers of those two
columns come from a second run of each layout with the earlier constraints, which repeated the slack,
size and DRC figures of the first exactly. The run times were measured while other jobs shared the
machine.

Both builds are laid out whole, and the large build is closed whole, not by units. The unit layouts
below are older and were not run again.
Before the hook, the large build's whole layout ended with 1,116 violations with a 2 um macro halo and
718 with a 5 um halo, and `make pnr-unit` of the data buffer with 731. The three units past 40,000
cells were also laid out alone:

| Unit of the large build (`make pnr-unit`) | RTL | Setup WC | Hold BC | DRC | Cells |
|---|---|---|---|---|---|
| gha_trk | release 1.0 RTL with far atomics, before the last tracker chain fix | +47.1 ps | +30.7 ps | 0 | 208,752 |
| gha_ingress | release 1.0 RTL with far atomics, before the last tracker chain fix | +44.0 ps | +35.9 ps | 0 | 58,097 |
| gha_dbuf | data buffer RTL before the ALU's carry tree | +123.1 ps | +16.1 ps | 0 | 97,723 |

`make equiv` proves the synthesized large build unit by unit and the glue of its top with the units
as black boxes, and the small build's netlist whole, each against its RTL with the RAM macros
compared at their pins. `make gls` runs `smoke` and `random_traffic` on the small build's netlist
with the kit's cell models from an all-X start and checks that every control output is known in every
cycle after reset.

| Check | Netlist | Result |
|---|---|---|
| each of the 13 units of the large build, and the top's glue | synthesized, release 1.1 RTL | all 14 proved (`make equiv-large`), gha_trk in 192 s and the others in 2 to 72 s |
| the small build whole | routed by `make pnr-small`, release 1.1 RTL | proved in 148 s (`make equiv-small`) |
| the large build whole, in one job | synthesized, RTL before release 1.0's timing changes | proved in 2,432 s (`make equiv-large-flat`), not rerun since |
| `smoke` and `random_traffic` (seed 11, 20,774 cycles) from all X | routed small build, release 1.1 RTL | both pass, every control output known after reset (`make gls`) |
| each of the 13 units of the large build, and the top's glue | synthesized, RTL with the stash flows (6e949b9) | all 14 proved (`make equiv-large`), gha_trk in 239 s and the others in 1 to 87 s |
| the small build whole | routed by `make pnr-small`, RTL with the stash flows (6e949b9) | proved in 161 s (`make equiv-small` with `EQ_SMALL_NETLIST` on the routed netlist) |
| `smoke` and `random_traffic` (seed 11, 20,796 cycles) from all X | routed small build, RTL with the stash flows (6e949b9) | both pass, every control output known after reset (`make gls` with `GLS_NETLIST` on the routed netlist) |
| each of the 13 units of the large build, and the top's glue | synthesized, current RTL (aa8676a) | all 14 proved (`make equiv-large`), gha_trk in 189 s, gha_dbuf in 120 s and the others in 2 to 26 s |
| the small build whole | routed by `make pnr-small`, current RTL (aa8676a) | proved in 135 s (`make equiv-small` with `EQ_SMALL_NETLIST` on the routed netlist and `EQ_SMALL_STAGES` on the stages of a synthesis run that gave the same netlist byte for byte) |
| `smoke` and `random_traffic` (seed 11, 20,796 cycles) from all X | routed small build, current RTL (aa8676a) | both pass, every control output known after reset (`make gls` with `GLS_NETLIST` on the routed netlist) |

## After release 1.1: cache stashing

The main branch also holds cache stashing: its specification (interface specification, section
Cache stashing), its rows in the design review, its Murphi model (`make model-stash`, with
`make model-faults-stash` requiring rumur to catch six faulty copies, described on the protocol
models page) and its flows in the RTL. The feature is not complete (see the known issues), so it is
not yet part of a release.

The request opcode is 5 bits wide, StashOnceShared (0x0E) and StashOnceUnique (0x0F) are accepted,
codes 0x10 to 0x1F are illegal, and the top has the ports `s_req_stash_valid`, `s_req_stash_tgt` and
`s_rsp_txn_id`. A stash that none of the drop reasons refuses is served by the rows of the flow table:
the decision sends SnpStashUnique or SnpStashShared to the target T (in the write's own snoop job, or
after T has answered the write's own snoop), adds T's bit to the line's entry or takes a new entry for
T as a read miss from T would, with its victim recall or retry, and reads memory for a StashOnce and
for a WriteUniquePtl with a stash. T pulls with SnpRespPull or declines with SnpResp. After a pull the
home sends T the line as CompData with T's `txn_id`, once the line is whole and T's entry is written,
without waiting for the B, and T answers with CompAck. The final entry is written by a FINAL op that
the tracker raises only after T's answer, the last B and R beat and T's entry write. The data buffer
merges a partial write with a stash in any arrival order (the writer's bytes over an owner's data over
memory) and writes the requester's bytes and the owner's beats alone when the read fails. The writer's
messages are those of the request without a stash. STASH_CTRL (0x0D0, EN reset 1), class
STASH_TARGET (0xC), events 26 to 29, the probe fields and the register header hold the rest. The
microarchitecture page (section Cache stashing) describes each unit.

Tests: the unit testbenches of the decision, the tracker, the snoop unit and the data buffer drive the
stash ports (`make test-unit`), and the data buffer's merge of one byte is proved
(`make formal-gha_dbuf.stash0`, `stash1`, in `make formal`). At the top level, 40 stash cases cover
every flow row, every drop reason, review rows 20 to 29, the error rows, the ordering rows and each
counterexample of the stash model, plus stashes mixed into random traffic with forced broadcast,
disabled ways and the credit throttle, a reset in mid-stash with accesses in the first cycle after it,
and debug non-intrusion with stashes (verification page, section Cache stashing); with
`random_stash` that makes 41 cases with stashes. Cover points mark
every flow row, the target's new entry with its recall and retry, each drop reason, the pull and the
decline.

Figures of stashing, from the stash cases of `make figures` (simulator, seed 1, current RTL aa8676a),
against the targets of the interface specification (Cache stashing, Latency targets):

| Figure | Target | Large build | Small build |
|---|---|---|---|
| request port to stash snoop, WriteUniqueFull with a stash and StashOnceShared, line cached nowhere | at most 6 cycles | 6 | 6 |
| the same into a full set, where T's entry recalls a victim | at most 6 cycles | 6 | 6 |
| later of the pull and the line's last beat to the first CompData beat to T, no recall | at most 4 cycles | 10 (missed) | 10 (missed) |
| the same when T's entry needed a victim recall | reported | 16 | 16 |
| last of T's answer, B and last R beat to the next request's first message, no recall | at most 16 cycles | 16 | 16 |
| four writers, one WriteUniqueFull with a stash every 4 cycles, each naming another requester, every target pulling: lines delivered against the offered rate, cold filter and full filter | at least 90% | 100.00% and 100.08% (RTL of 6e949b9: 100.04% and 100.04%) | 100.00% and 99.96% |
| writer's Comp latency with slow targets against prompt ones, and another line's read beside them | equal | 70 and 70, 37 and 37 cycles | 70 and 70, 37 and 37 cycles |

A stash's final op enters the queue of ops waiting to issue at most one cycle after it falls due,
whatever the response port carries (asserted by the chain checker and proved in the chain harness),
and `stash_reopen_load` checks that a finished stash's line reopens as fast as a ReadUnique's under a
response port that is busy in over 95% of cycles. The CompData figure is the worst of the four kinds of stash (`stash_latency`): 5 cycles when the pull
comes last, 6 for a StashOnce whose last R beat comes last, 7 for a WriteUniqueFull whose last WrData
beat comes last, and 10 for a WriteUniquePtl whose last R beat comes last. Two attempts took it from
12 to 10; the cycles that are left are listed in the known issues. "Full filter" in the stream case
is a full snoop filter, where every stash recalls a victim for T's entry, with the caches' capacity
raised after the fill so that targets can pull.

## Known issues

None of these corrupts data, and none hangs the home while the requesters keep the protocol. No feature
of release 1.1 is missing. Cache stashing is built, but not closed, so the README names no release 1.2.

- The hot-line target is missed under random snoop and CompAck delays. With 16 requesters the worst
  ReadUnique takes 16.15 to 19.43 single-handoff latencies measured under the same delays
  (`hot_line_delays`, listed in `dv/known_issues.txt` for the large build), against the target of 16,
  while the quiet-mesh figures of `hot_line` and `hot_line_modified` meet it (Measured results). Each
  handoff inside a chain carries the previous requester's CompAck delay, which the home cannot take
  off the serial path, because it releases the line only on CompAck.
- The first CompData beat of a stash to T leaves up to 10 cycles after the later of the pull and the
  line's last beat, against the target of 4 (`stash_latency`, listed in `dv/known_issues.txt`, with
  `stash_latency_flows`, which measures the same bound at up to 7 cycles on its own mix). Two attempts
  took the figure from 12 to 10. What is left is the snoop unit's answer register, the tracker's request
  register, the deferred message's output register, the data buffer read and the beat register
  (5 cycles when the pull comes last), and for a partial write the data buffer's report of the merged
  R beat (up to 5 more).
- The release figures moved by a few hundredths with the stash flows (Measured results). Every
  requirement of those figures is still met.
- A SnpResp with data from T to its stash snoop is dropped as unexpected and its beats are dropped and
  logged, as the specification says, but the stash stays awaited, so a target that never answers again
  holds the tracker until reset.
- A held R beat of a partial write with a stash holds the R channel for every slot behind it, and no
  proof bounds how long it stays held. The victim recall behind a live stash is forced onto the stash's
  way in `stash_order_recall`, so the victim choice among busy ways with a live stash is not exercised.
- If the one way that a waiting miss has reserved turns into a wildcard before the miss's entry is
  written, the write replaces the wildcard, although a wildcard is to stay until the next reset sweep.
  No case reaches it.
- The cache model's random atomic does not check for a stash that the cache has pulled and not yet
  completed on the same line, so it can break requester rule 8. `wildcard_full_set_mix` skips an atomic
  in that case, and the port checker reports the break in any other case.
- The tracker unit testbench's recall run carries no stashes. With stashes in its mix its minimum of
  recalls on shared trackers failed on CI's seed under Verilator and on some other seeds, because the
  stashes thin out the recalls that spill into the shared pool.
- Timing by the ideal-clock figure is not met. `make synth-large` on the current RTL meets 2,083 ps by
  the estimate (+0.8 ps) but fails by the ideal-clock figure (-331.2 ps, 6,740 endpoints), against
  +9.9 ps and -269.1 ps on 2,657 endpoints on the first stash RTL (e7dab5a), a figure that moves by a
  hundred picoseconds or more between runs of nearly the same RTL. The worst ideal-clock group runs
  from the snoop filter's S5 hit register into egress and the tracker entries through unbuffered wide
  nets. `make synth-unit` fails the ideal-clock figure in gha_ingress (-43.3 ps), gha_trk (-172.3 ps,
  1,973 endpoints, most of them fed from `ack_trk`, `s2_set` and the recall link through unbuffered
  nets) and gha_dec (-2.7 ps, 9 endpoints), while every unit meets the estimate. Layout, which buffers
  those nets, closes both builds with margin (Timing and layout).
- Layout times every port from a reference register that the clock-tree step picks nearest the mean
  clock arrival by its placement estimate. After routing it sits 1.1 ps above the mean at WC and 8.2 ps
  below it at BC in the large build (2.7 and 1.9 ps below in the small one), so the port slacks move
  by that much against a reference at the exact mean.
- The place of a recall made during a run of atomics is proved but has no simulation check
  (`make formal-gha_trk_chain.place` is part of `make formal`). The chain checker sees no execute pick,
  so in simulation nothing checks where such a recall goes, and only `atomic_walk_wildcard_run` reaches
  one.
- The design can exceed the plain close bound of N_TRK cycles. The interface specification (section
  Latency) therefore bounds the close by N_TRK cycles with the cycles of held recall wakes counted out,
  and bounds those cycles by the held wakes. Both are proved at 32 and 128 trackers and asserted in
  simulation by the chain checker (`a_close_bound_run`, `a_hold_push`). The number of recall wakes that
  can be held while one tracker waits is not bounded by a proof.
- The five-cycle handoff budget is not proved. `make formal-gha_handoff.prove` checked every trace of up
  to 20 cycles from reset before its 600 s limit, too short for a successor's snoop. The budget is
  checked in simulation by `gha_handoff_checker` in every top-level case of both builds.
- The data buffer's execute proof covers two slots, so runs of two members, fields of one and two
  bytes and no poison, and it has no simulation twin. The chain, close and execute proofs come within
  100 s of their 600 s limit on a heavily loaded machine.
- Mutant M43 is waived, the one waiver of the two allowed. Its proof holds in the small build, the
  build its debug test runs, but the large-build proof was still undecided after 30 minutes. The
  compare join of the ALU's insert stage spans several lines and cannot be drawn as a mutant.
- The protocol model of atomics leaves out recalls, the exit walk, the close order of a run, operations
  other than AtomicLoad ADD and poisoned snoop data (see the protocol models page).
