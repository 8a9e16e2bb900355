# Galago-HA 1.0

Galago-HA is the directory home agent of one address slice of a 16-requester coherent mesh. It keeps an
inclusive snoop filter with SECDED, orders same-line requests in chains linked through its trackers, runs
MOESI with owner-to-requester forwarding and acknowledgement counting, and reads and writes memory over
AXI4. One RTL gives a large build (16 requesters, 16 x 4,096 filter, 128 trackers, 96 reads in flight) and
a small one (4, 8 x 1,024, 32, 24).

```
 requests ──► ingress ──► issue S1 ─► filter RAM S2..S4 ─► decision S5 ─┬─► snoop fan-out ──► snoops
 (credits)    QoS, age     bank slots,  SECDED, tag match,   protocol    ├─► AXI4 master ─────► memory
              same-line    set lock     victim, PLRU         table       └─► egress ──────────► Comp, CompData
                 order         ▲                                 │
 snoop answers ──► gather ─────┴──── trackers, chains ◄──────────┘
 data ───────────► data buffer (one line slot a tracker, partial-write merge)
 APB4 ───────────► registers, error log, what-if overrides, event counters
```

The design is described in `doc/` (reStructuredText): `interface.rst` specifies every port, message,
outcome and register, `microarchitecture.rst` explains the pipeline and the units, `protocol_models.rst`
gives the Murphi models and what they found, and `design_review.rst` keeps the review table. The register
header for software is `sw/gha_regs.h`.

## Running the checks

```
make ci                       # the CI command: lint, design read-in check, unit and top-level
                              # tests, one-line RTL faults against their tests, the proofs, and
                              # line and branch coverage with every case run again under Verilator
make mutants-equiv            # the equivalence proofs of the waived mutants (ID=M05 for one), outside CI
make figures                  # the performance figures
make model                    # the Murphi protocol models (rumur), outside CI
make model-full               # the pipeline model on both sets, outside CI
make synth                    # synthesis and timing of the large build (make synth-large)
make synth-unit UNIT=gha_sf   # synthesis and timing of one unit
make pnr                      # layout of the small and then the large build (pnr-small, pnr-large)
make equiv                    # netlists against the RTL: large build unit by unit, small build whole
make gls                      # gate-level runs of the small build's netlist from an all-X start
```

`.ci/run` installs what it needs and runs the CI command. `make ci` runs the proofs first, on their
own, because each has a wall-clock limit of 600 s that a proof sharing its core could run past. It
then runs `coverage`, `mutants`, `test`, `lint` and `elab` side by side in one job pool of a job a
core (`CI_JOBS`, `nproc` by default), so that a machine with fewer cores takes longer but runs the
same checks. Every stage runs to its end, and CI fails if any of them failed.

The proofs of the waived mutants run outside CI. `make mutants-equiv` records the SHA-256 of every
file that a proof read in `dv/mutants/proofs.tsv`, and `make mutants` fails when one of those files
has changed since. An RTL change under a waiver must therefore come with a new run of its proof and
the updated record. M43 is proved in the small build only, because its large-build proof was still
undecided after 30 minutes. Its small-build proof took 371 s of CPU time in the last
`make mutants-equiv ID=M43`, and the other three proofs took 45 s together.

CI must finish within 45 minutes on eight cores and within two hours on two. The CPU time (user and
system) of each stage was measured on the eight-core machine while other work loaded it:

| Stage | Target that measured it | CPU time |
|---|---|---|
| lint, read-in check, unit and top-level tests | `make -j4 lint elab test` | 2,769 s |
| mutant rows, with the waivers' proofs checked by hash | `make mutants` | 644 s |
| line and branch coverage | `make coverage`, stopped after 146 of its 207 runs | 5,036 s so far |
| proofs | `make formal`, as the formal page gives it | 985 s |

Without the coverage runs that were not reached, that is 9,434 s (157 CPU minutes), so two cores need
at least 79 minutes. The runs not reached were of the large build, whose runs took longest, so the
whole figure is higher, and coverage is the stage to shorten next. The whole `make ci` has not been
timed to its end.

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

## Measured results

Figures come from the tests of `make figures` (top-level testbench in the simulator, fixed seeds), read
from their logs in the last CI run, which runs them within `make test`.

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

The test `dbg_non_intrusion` runs random traffic into two homes, one with the trigger engine armed and
a capture running and one whose debug unit is never accessed, and finds every functional port
identical in every cycle (21,942 cycles in the large build, 20,946 in the small one). The small build's R-channel figures are bounded by its 24 reads in flight
against a 150-cycle memory. The hot-line test with a 4-cycle memory makes the first miss cost about
one handoff, and the Modified case measures the same chain behind a forward at the default memory
latency.

## Verification

| Check | Make target | Result |
|---|---|---|
| unit and top-level tests, both builds, with assertions on | `make test` | every unit testbench and 214 top-level results (96 cases on both builds, some on several seeds) passed, 0 failed, 0 known issues |
| line and branch coverage, every case of both builds and every unit testbench under Verilator | `make coverage` | at least 90% of lines and branches and every cover point of the test plan, or the target fails; the last measured figures, from before this release's changes, are on the verification page |
| proofs, all unbounded (k-induction or PDR) | `make formal` | 14 of 14 proved: FIFO at two depths, ingress order, credits, offers and throttle, the filter's issue rules, the data buffer merge (two byte lanes, see the formal page), the tracker chains' arrival order and exactly-once start with recall links, the close bound at 4, 32 and 128 trackers |
| one-line RTL faults | `make mutants` | 59 rows in every unit, 55 killed, 4 waived, each waiver proved equivalent from reset on every run |

The proofs, the mutants and the coverage figures are described in the formal, mutation and
verification pages of `doc/`.

## Timing and layout

Synthesis maps the RTL to ASAP7 RVT cells and the PDK's RAM macros at the slow corner, against one
clock of 2,083 ps (480 MHz) and the port budgets of `syn/gha.sdc`. It gives two figures. The estimate
adds placed wires, the clock tree and the buffers that layout will build, so it is the one to compare
with layout. The ideal-clock figure leaves wide nets unbuffered, which makes it pessimistic on high
fan-out nets, and it moves by a hundred picoseconds or more between runs of nearly the same RTL.

| Run | Worst setup slack, estimate | Ideal clock: worst, failing endpoints | Cells | Registers | Macros |
|---|---|---|---|---|---|
| `make synth-large`, whole large build | +7.5 ps | -230.8 ps, 933 | 375,363 | 71,636 | 64 SRAM 256 x 256, 8 SRAM 256 x 128, 13 register files 128 x 64 |

`make synth-unit UNIT=gha_<unit>` synthesizes one unit with the large build's parameters and the mesh
budget on every port (30% of the period outside the unit on each side), so a path from an input port
straight to an output port has only 40% of the period. The figures below come from the unit runs of
`make equiv-large` on the final RTL, which is the same synthesis with the stage record that the
equivalence checker reads.

| Unit | Estimate | Ideal clock: worst, failing endpoints |
|---|---|---|
| gha_ingress | +11.5 ps | -38 ps, 40 |
| gha_sf | +65 ps | -142 ps, 35 |
| gha_trk | +17.5 ps | -52 ps, 13 |
| gha_dec | +11.1 ps | +8.3 ps, 0 |
| gha_snp | +207 ps | +175 ps, 0 |
| gha_bie | +85 ps | +224 ps, 0 |
| gha_bie_walk | +725 ps | +652 ps, 0 |
| gha_dbuf | +4.2 ps | +38 ps, 0 |
| gha_axi | +48 ps | +53 ps, 0 |
| gha_egr | +627 ps | +665 ps, 0 |
| gha_evc | +226 ps | +258 ps, 0 |
| gha_regs | +11.7 ps | +67 ps, 0 |
| gha_dbg | +13.5 ps | -26 ps, 2 |

`make pnr` lays each build out whole with the OpenROAD flow scripts on ASAP7, from the synthesis
netlist, at 2,083 ps with WC (slow) and BC (fast) corners; the microarchitecture page gives the
settings. Timing is read after extraction of the routed wires.

| Figure | Small build (`make pnr-small`) | Large build (`make pnr-large`) |
|---|---|---|
| setup worst slack, WC | +370.9 ps | not closed (see known issues) |
| setup total negative slack, WC | 0 | |
| hold worst slack, BC | +13.6 ps | |
| core area, utilization | 97,976 um2, 52.0% | 408,919 um2, 63% |
| cells, macros | 158,299, 32 | 475,660, 85 |
| DRC violations after detailed route | 0 | 1,116 (2 um macro halo) |
| antenna violations, unrouted nets | 0, 0 | 0, 0 |
| run time, peak memory of a step | 31.8 min (two threads), 2.7 GB | 90.8 min, 7.1 GB |

The small build's figures are from its layout on the RTL before the last two RTL changes (the
SF_VICTIM event gate and the recall link fix in the tracker chain), which were not laid out again.

`make equiv` proves the synthesized large build unit by unit and the glue of its top with the units
as black boxes, and the small build's netlist whole, each against its RTL with the RAM macros
compared at their pins. `make gls` runs `smoke` and `random_traffic` on the small build's netlist
with the kit's cell models from an all-X start and checks that every control output is known in every
cycle after reset.

| Check | Netlist | Result |
|---|---|---|
| each of the 13 units of the large build, and the top's glue | synthesized, final RTL | all 14 proved (`make equiv-large`), gha_trk in 804 s and the others in 1 to 107 s |
| the small build whole | synthesized, final RTL | proved in 121 s (`make equiv-small`) |
| the small build whole | routed by `make pnr-small`, RTL before the last two changes | proved in 176 s |
| the large build whole, in one job | synthesized, RTL before this release's timing changes | proved in 2,432 s (`make equiv-large-flat`), not rerun since |
| `smoke` and `random_traffic` (seed 11, 20,774 cycles) from all X | synthesized, final RTL | both pass, every control output known after reset (`make gls`) |
| the same | routed, RTL before the last two changes | both pass |

## Known issues

- Timing by the ideal-clock figure is not met. `make synth-large` meets 2,083 ps by the estimate
  (+7.5 ps) but fails by the ideal-clock figure (-230.8 ps, 933 endpoints), and `make synth-unit`
  fails it in gha_ingress, gha_sf, gha_trk and gha_dbg (table above). Two rounds of RTL changes went into the
  tracker, and one each into the filter, the smaller units and the ingress-to-issue path. They
  removed every path named before them (recall flag to the predecessor links, allocator busy flags
  to the recall pick, handoff queue through the issue pick, free index to the wake queue head,
  S3 set register to the S4 uncorrectable-way flags), but new ones fail in their place, mostly from
  the response port's HTID and from the filter's S5 op type into tracker fields. A second tracker
  round and an ingress offer rework were measured and not taken, because each raised the failing
  endpoint count of the whole build (to 2,463 and 3,739). The figure also moves by a hundred
  picoseconds or more between runs of nearly the same RTL.
- The large build's layout is not closed. Laid out whole with a 2 um macro halo, detailed route
  left 1,116 DRC violations (mostly M4 spacing at the pin edges of the 128 x 64 register files), so
  no post-route timing or GDS came of it (setup +42.2 ps after global route). A second run with a
  5 um halo reached global route with setup +74.3 ps and hold +0.2 ps and was stopped before
  detailed route for lack of time. The config now holds the 5 um halo. The unit-by-unit layout has
  not been run.
- The small build was laid out and its routed netlist proved equivalent on the RTL before its last
  two changes (the SF_VICTIM gate and the recall link fix); `make equiv` and `make gls` on the final
  RTL ran on its synthesized netlist (see above).
- The waiver of mutant M43 is proved in the small build only, the build its debug test runs. Its
  large-build proof was undecided after 30 minutes. The proof takes about 20 minutes of each
  `make mutants` run.
- The chain order proof covers recall links, but its simulation twin with recall links fired under
  Verilator (in busy_victim_chains, random_recall, recall_behind_head, dom_exit_late_activity, mem_order_random and the
  tracker unit runs) and never in the simulator. busy_victim_chains fired with the recall link fix taken out as well. The cause, the
  checker's model or the tracker, is not found, so a recall order fault in the RTL is not ruled out.
  The chain checker keeps its earlier model, which leaves recalls out of the arrival order.
- The close bound proof at 32 and 128 trackers makes no recalls, so it does not cover the cycles in
  which the close pick waits for a held recall wake. The chain harness never appends a request and
  links a recall behind the same member in one cycle (the tracker unit test does). The five-cycle
  handoff budget is not proved.
- CI takes longer than the half hour it aims at on this 8-core machine. The mutant run alone takes
  about 21 minutes, most of it in the M43 proof.
