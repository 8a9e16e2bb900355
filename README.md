# Galago-HA

Galago-HA is the directory home agent of one address slice of a 16-requester coherent mesh. It keeps an
inclusive snoop filter with SECDED, orders same-line requests in chains linked through its trackers, runs
MOESI with owner-to-requester forwarding and acknowledgement counting, executes far atomics at the home,
and reads and writes memory over AXI4. One RTL gives a large build (16 requesters, 16 x 4,096 filter,
128 trackers, 96 reads in flight) and a small one (4, 8 x 1,024, 32, 24).

Release 1.1 is the current release: release 1.0 with far atomics executed at the home. Its figures
below were measured on its final RTL, and its known issues, listed at the end, hold no data corruption,
hang or missing feature. The main branch has since gained the specification and protocol model of
cache stashing and the request side of it in the RTL, which drops every stash so far (see the
section after the figures).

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
| the cases listed in `DV_SIM_LARGE_TESTS` in `dv/dv.mk` (17 cases: the longer ones, and the two with the second home) | large build | small build |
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

Both runs made the 23 proofs, the 82 mutant rows, lint, the design read-in check, 306 top-level
results and 16 unit runs with coverage, and the unit runs of `make test-unit-rest`, and all of them
passed. The commit of the eight-core run differs from that of the two-core run in documents only. A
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

Figures come from the tests of `make figures` (top-level testbench in the simulator, fixed seeds), run
on the release 1.1 RTL together with `dom_exit_idle` and the two non-intrusion tests. Every release 1.0
figure is unchanged with far atomics in the RTL.

| Figure | Requirement | Large build | Small build |
|---|---|---|---|
| request port to snoop, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| request port to AR, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| R channel busy, read misses every 2 cycles, 150-cycle memory, cold filter | at least 90% | 100% | 31.0% (24 reads in flight) |
| the same with full caches (32 lines a cache, filter not full) | reported | 99.98% | 30.0% |
| the same with full caches and a full snoop filter (every miss recalls a victim) | reported | 99.58% | 26.6% |
| 16 ReadUnique to one line (4 in the small build), 4-cycle memory, worst latency in single handoffs | at most 16 | 15.24 (single handoff 21 cycles) | 4.24 |
| the same with the line Modified in one cache, the others asking at once, default memory | at most 16 | 13.76 (single handoff 21 cycles) | 2.81 |
| trace trigger-to-stop latency, measured from the trigger sample's cycle | fixed and documented (6 cycles) | 6 cycles | 6 cycles |
| DomainExit to the fall of dom_ack, no traffic, no line held | reported | 5,133 cycles | 1,293 cycles |
| uncontended atomic, request port to AR or first snoop | at most 6 cycles | 6 cycles | 6 cycles |
| 16 AtomicLoad ADD to one line at once (4 in the small build): memory reads and writes of the run | one each | 1 and 1 | 1 and 1 |
| the same: worst cycles between atomics once the first has executed | at most 8 | 3 | 3 |

On the RTL with the one-prefix close pick (ccd33f7), the cases `latency_figure`, `throughput_cold`,
`throughput_full`, `throughput_full_sf`, `hot_line`, `hot_line_modified` and `atomic_hot_counter` were
run on both builds by their result targets and gave every figure of the table above unchanged, since
the close happens in the same cycle as before. A whole `make figures` then gave the same figures again,
and a whole `make test-top` passed all 286 results on that RTL, and the handoff checker counted
the same 111,227 handoffs watched, 63,644 met and none late as on the release RTL.

`atomic_hot_counter` also checks that the old values are distinct, follow the arrival order and that the
line ends with the sum. The test `dbg_non_intrusion` runs random traffic into two homes, one with the
trigger engine armed and a capture running and one whose debug unit is never accessed, and finds every
functional port identical in every cycle (21,942 cycles in the large build, 20,946 in the small one);
`dbg_non_intrusion_atomics` does the same with atomics in the traffic (21,970 and 20,868 cycles). The
small build's R-channel figures are bounded by its 24 reads in flight against a 150-cycle memory.

## Verification

| Check | Make target | Result |
|---|---|---|
| unit and top-level tests, both builds, with assertions on (in CI each run is made once, in the simulator or under Verilator, see Running the checks) | `make ci` (`make test` runs every case in the simulator) | the two-core CI run of 1f68e4e: 306 top-level results passed and none failed, with no known issue (every case on both builds with every seed, the six stash cases included), and every unit run passed. On the RTL with the one-prefix close pick, before the request side of stashing, a whole `make test-top` in the simulator passed 286 of 286 results |
| line and branch coverage and the cover points under Verilator, each case on its coverage build with every seed, and seed 1 of every unit testbench | `make coverage` | the same CI run: lines 99.8% (484 of 485) and branches 99.8% (1,110 of 1,112) over all runs, large build 99.8% and 99.3%, small build (the 17 cases it runs under Verilator) 96.1% and 97.7%, unit testbenches 99.4% and 99.1%, and all 117 cover points hit |
| proofs, all unbounded (k-induction or PDR) | `make formal` | 23 proofs: FIFO at two depths, ingress order, credits, offers and throttle, the filter's issue rules, the data buffer merge (two byte lanes) with atomics in the other slot, the data buffer's execute path (operand, result against the ALU reference, line pass, old value), the atomic ALU against its reference for every operation and size (five proofs), the tracker chains' arrival order, exactly-once start and progress with recall links, recalls during a run and the line pass, the close bound at 32 and 128 trackers with held recall wakes counted out, the place of a recall made during a run of atomics, and the push of a held recall wake in every cycle from the third of a stop at 32 and 128 trackers; all 23 passed in the same CI run, in 6.7 minutes on two cores |
| handoff budget, five cycles from the last answer to the successor's snoop or AR, every top-level case of both builds | `make test-top` | on the release 1.1 RTL, none late in 284 results: 111,227 handoffs watched, 63,644 met, 14,966 late on a path that was busy at the decision, 32,614 freed without a snoop or AR (the checker is described on the verification page) . A whole `make test-top` on the one-prefix close pick gave the same counts, and in CI the checker runs in every top-level run of both tools |
| one-line RTL faults | `make mutants` | the same CI run: 82 rows in every unit, 77 killed, 4 equivalent (proved in both builds), 1 waived (M43), every proof recorded by file hash and run again on the final RTL |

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

`make pnr-small` and `make pnr-large` lay each build out whole with the OpenROAD flow scripts on ASAP7,
from the synthesis netlist, at 2,083 ps with WC (slow) and BC (fast) corners; `make pnr-unit UNIT=...`
lays out one unit from the same config and SDC. The microarchitecture page gives the settings. A hook
after macro placement moves every RAM macro by less than half a track, so that its M4 pin column sits
between two M5 tracks, and blocks V4 just inside its pin edge. Without it the router left several
hundred spacing violations and shorts at the pins of the register files, which is what kept the large
build from closing before. Timing is read after extraction of the routed wires.

| Figure | Small build (`make pnr-small`) | Large build (`make pnr-large`) | Large build, one-prefix close pick (`make pnr-large`, RTL of ccd33f7) |
|---|---|---|---|
| setup worst slack, WC | +261.4 ps | +8.0 ps | -12.6 ps |
| setup total negative slack, WC | 0 | 0 | -41.3 ps (5 endpoints) |
| hold worst slack, BC | +10.4 ps | +10.8 ps | +14.2 ps |
| core area, utilization | 104,714 um2, 52.2% | 419,624 um2, 62.1% | 420,324 um2, 62.5% |
| cells, macros | 182,070, 38 | 510,990, 89 | 531,760, 89 |
| DRC violations after detailed route | 0 | 0 | 0 |
| antenna violations, unrouted nets | 0, 0 | 0, 0 | 0, 0 |
| run time, peak memory of a step | 11.4 min (two threads), 3.0 GB | 30.0 min (three threads), 7.4 GB | 41.7 min (three threads), 7.3 GB |

The run times were measured while other jobs shared the machine. On the RTL before release 1.1's
last changes the large build closed with +99.6 ps of setup slack and the small one with +216.4 ps,
so the large build's margin now is small.

With the one-prefix close pick the large build misses setup at WC by 12.6 ps. The five failing
endpoints are APB register paths of the debug unit and the register block (`u_dbg.u_regs` comparator
and branch settings, the trace read pointer, and `u_regs.prdata_reg`), which start at the APB port
with half the period gone and reach registers some 500 ps down the clock tree through chains of hold
buffers (36 on the worst path). The close pick's own registers pass with +263 ps (`close_above_reg`)
and +460 ps (the one-hot pick) in the same layout. The release 1.1 netlist, laid out again in the
same way, gave +8.0 ps once more, so the flow repeats itself and the difference comes from the new
netlist. It shows in the hold repair after global routing, which found 1,513 endpoints with hold
violations where the release layout found 720, and inserted 25,712 hold buffers where the release
layout inserted 998, most of them after hold was already met. The whole layout holds 53,759 hold
buffers against 36,897. A copy of the RTL without the kept prefix levels, laid out the same way, missed
by 30.4 ps (-505.3 ps in total) on the same kind of APB path into `u_dbg.u_regs`, after a repair
that inserted 22,422 hold buffers. The small build was not laid out again.

Both builds are laid out whole on the release 1.1 RTL, and the large build is closed whole, not by
units. The unit layouts below are older and were not run again.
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

## After release 1.1: cache stashing, request side

The main branch also holds the specification of cache stashing (interface specification, section
Cache stashing), its rows in the design review and its Murphi model (`make model-stash`, with
`make model-faults-stash` requiring rumur to catch six faulty copies, described on the protocol
models page). The RTL implements the request side of it and drops every stash. The request opcode
is 5 bits wide, StashOnceShared (0x0E) and StashOnceUnique (0x0F) are accepted, codes 0x10 to 0x1F
are illegal, and the top has the ports `s_req_stash_valid`, `s_req_stash_tgt` and `s_rsp_txn_id`.
A StashOnce takes its place in its line's chain and gets a Comp with state I and err OK at its
decision, with no other message and no change to the entry. A WriteUniqueFull or WriteUniquePtl
with a stash is served by its own row. STASH_DROP counts each drop in the decision, and a target
at or above N_REQ is logged as STASH_TARGET.

The home sends no stash snoop yet, so it also drops the stashes that the specification would offer
to their target. The stash snoops, the pull, the CompData to the target, the target's entry and the
merge of a partial write with a stash are not in the RTL, and every SnpRespPull is dropped as
unexpected. STASH_CTRL.EN reaches the decision with the op, where it has no effect while every stash
is dropped. The decision unit testbench (`make test-unit-dec`) checks the StashOnce row, every drop
reason and the log against its reference. Six top-level cases (`stash_drop_target`,
`stash_drop_entry`, `stash_ctrl`, `stash_illegal_opcodes`, `stash_reset_traffic` and `random_stash`,
described on the verification page) check every drop reason, the completions, STASH_CTRL, the
illegal codes and a reset in stash traffic at the ports on both builds. The cache models already
take part as stash targets under requester rules 8 and 9, but that side has not run yet, since no
stash snoop is sent. The flow tests named in the review rows are still to be written. The
performance figures above are those of release 1.1, and `make figures` on the one-prefix close pick
gave the same figures.

The registers, the error log, the event counters and the debug unit hold their parts of stashing.
STASH_CTRL (0x0D0, EN reset 1) drives the stash enable, class STASH_TARGET (0xC) is logged with the
requester and the line and raises PROTOCOL_ERROR, events 26 to 29 (STASH_SNP, STASH_PULL,
STASH_DECLINE, STASH_DROP) can be chosen by every event counter and by the trigger engine, and REQ_IN
carries opcode bit 4, stash_valid and the stash target. The register header has the new offset,
field, class and events. Until the stash flows are built, events 26 to 28 stay at zero, and no stash
snoop shows on SNP_OUT and no CompData to a target on DAT_OUT. The one exception is a SnpRespPull
that a requester sends unasked, which STASH_PULL counts and RSP_IN shows. `make test-unit-regs` and
`make test-unit-dbg-alone` drive the stash events and probe fields at the units' inputs.

## Known issues

None of these corrupts data or hangs the home, and no feature of release 1.1 is missing.

- Cache stashing is only partly built. The home accepts every stash request and drops every stash,
  also where the specification would offer the line to its target (see the section on stashing
  above). The stash snoops, the pull, the CompData to the target, the target's entry, the partial
  merge with a stash and their tests and figures are still to come, and the drop reasons other than
  a target at or above N_REQ are computed in the decision but drive nothing yet outside the decision
  unit testbench.
- Timing by the ideal-clock figure is not met. `make synth-large` on the RTL with the one-prefix close
  pick meets 2,083 ps by the estimate (+6.9 ps) but fails by the ideal-clock figure (-184.5 ps, 1,418
  endpoints), a figure that moves by a hundred picoseconds or more between runs of nearly the same RTL.
  Of the nine failing paths listed on the microarchitecture page (Budgets), eight miss through
  unbuffered wide nets. The tracker chains' close pick, before it the one path too deep in logic alone
  (40 cells, -136.1 ps), no longer fails. The one logic-depth path left is the ALU's 64-bit sum, at
  -5.6 ps and one endpoint, which did not fail on the same data buffer RTL in the release 1.1 run.
  `make synth-unit` also fails the ideal-clock figure in gha_ingress, gha_sf and gha_trk (table above,
  release 1.1 RTL, not rerun).
- The place of a recall made during a run of atomics is proved but has no simulation check. The place
  check of the chain harness (`make formal-gha_trk_chain.place`) now passes and is part of `make formal`
  (89 s at a load average near 9, 226 s at one between 20 and 30). Its induction step used to fail on a
  state that the design cannot reach, an atomic counted as handed off without having passed its line,
  and the harness now holds as an invariant, proved in the same task, that an atomic hands off only by
  a pass. The chain checker sees no execute pick, so in simulation nothing checks where such a recall
  goes, and only `atomic_walk_wildcard_run` reaches one.
- The design can exceed the plain close bound of N_TRK cycles. With the design's recall timing in the
  close harness, a tracker is picked to close 8 cycles after it became ready at 8 trackers
  (`make formal-gha_trk_close.timed`) and 32 cycles after at 32 trackers
  (`make formal-gha_trk_close.sched32`), when requests become ready one a cycle in the order of the close
  pick. The interface specification (section Latency) therefore bounds the close by N_TRK cycles with
  the cycles of held recall wakes counted out, and bounds those cycles by the held wakes (at most two
  cycles more than the wakes a stop holds). Both are proved at 32 and 128 trackers and asserted in
  simulation by the chain checker (`a_close_bound_run`, `a_hold_push`), and the plain bound is no
  longer asserted. The number of recall wakes that can be held while one tracker waits is not bounded
  by a proof.
- The large build's layout misses setup at WC on the RTL with the one-prefix close pick (-12.6 ps,
  5 endpoints, `make pnr-large`), where the release RTL closed with +8.0 ps. Every failing endpoint is
  an APB register path of the debug unit or the register block that reaches a register about 500 ps
  down the clock tree through a chain of hold buffers. The close pick's own paths pass with +263 ps.
  Those APB paths are not changed by the close pick. The release netlist still closes (+8.0 ps on a
  second run), and with the new netlist the hold repair after global routing inserted 25,712 hold
  buffers against 998. Neither the paths nor the layout settings have been changed.
- The five-cycle handoff budget is not proved. `make formal-gha_handoff.prove` checked every trace of up
  to 20 cycles from reset before its 600 s limit, too short for a successor's snoop. The budget is
  checked in simulation by `gha_handoff_checker` in every top-level case of both builds, under the
  conditions of the interface specification (section Latency).
- The data buffer's execute proof covers two slots, so runs of two members, fields of one and two
  bytes and no poison, and it has no simulation twin. The chain, close and execute proofs come within
  100 s of their 600 s limit on a heavily loaded machine.
- Mutant M43 is waived, the one waiver of the two allowed. Its proof holds in the small build, the
  build its debug test runs, but the large-build proof was still undecided after 30 minutes. The
  compare join of the ALU's insert stage spans several lines and cannot be drawn as a mutant.
- The protocol model of atomics leaves out recalls, the exit walk, the close order of a run, operations
  other than AtomicLoad ADD and poisoned snoop data (see the protocol models page).
