# Galago-HA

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
make -j4 lint elab test && make mutants && make formal && make coverage
                              # the CI command: lint, design read-in check, unit and top-level
                              # tests, one-line RTL faults against their tests, the proofs, and
                              # line and branch coverage with every case run again under Verilator
make model                    # the Murphi protocol models (rumur), outside CI
make model-full               # the pipeline model on both sets, outside CI
make figures                  # the performance figures
make synth                    # synthesis and timing of the large build (make synth-large)
make synth-unit UNIT=gha_sf   # synthesis and timing of one unit
```

`.ci/run` installs what it needs and runs the CI command. The tools that run each step and their
versions are listed in `tools/README.rst`.

## Features in this release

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
| R channel busy, read misses every 2 cycles, 150-cycle memory, cold filter | at least 90% | 100% | 31% (24 reads in flight) |
| the same with full caches (32 lines a cache, filter not full) | reported | 99.98% | 30.0% |
| the same with full caches and a full snoop filter (every miss recalls a victim) | reported | 99.58% | 26.6% |
| 16 ReadUnique to one line, worst latency in single handoffs | at most 16 | 15.24 (single handoff 21 cycles) | 4.24 |
| trace trigger-to-stop latency, measured from the trigger sample's cycle | fixed and documented (6 cycles) | 6 cycles | 6 cycles |
| DomainExit to the fall of dom_ack, no traffic, no line held | reported | 5,133 cycles | 1,293 cycles |
| the same with 16 lines to recall | reported | 10,279 cycles | 2,603 cycles |

The test `dbg_non_intrusion` runs random traffic into two homes, one with the trigger engine armed and
a capture running and one whose debug unit is never accessed, and finds every functional port
identical in every cycle (21,942 cycles in the large build, 20,946 in the small one).
The small build's R-channel figures are bounded by its 24 reads in flight against a 150-cycle memory.
The hot-line figure uses a 4-cycle memory in its test, so that the first miss costs about one handoff.

`make coverage` runs every case of both builds and every unit testbench again under Verilator, and
all of them pass. Over all runs it counts 99.3% of the RTL's lines and 99.7% of its branches (99.1%
and 99.0% for the large build's cases, 99.3% and 99.2% for the small build's), against a target of
90%, and hits all 48 cover points of the test plan. `make formal` proves its nine properties
(ingress order, credits and offers, the FIFO at two depths, the filter's issue rules, and the tracker
chains' arrival order, exactly-once start and close bound), all unbounded, in 266 s with three jobs.

## Timing

Synthesis maps the RTL to ASAP7 RVT cells and the PDK's RAM macros at the slow corner, against one
clock of 2,083 ps (480 MHz) and the port budgets of `syn/gha.sdc`. It gives two figures for each
run. The estimate adds placed wires, the clock tree and the buffers that layout will build, so it is
the one to compare with layout, and the tables give it as the worst setup slack. The ideal-clock
figure leaves wide nets unbuffered, which makes it pessimistic on high fan-out nets, and it is given
beside the estimate with the number of endpoints that fail by it. Layout has not been run.

### make synth-large

| Design | Worst setup slack, estimate | Worst path | Ideal clock: worst, failing endpoints | Cells | Registers | Macros |
|---|---|---|---|---|---|---|
| gha_top, large build | +51 ps | filter S3 set register to the S4 uncorrectable-way flags | -186 ps, 2,813 | 372,436 | 71,454 | 64 SRAM 256 x 256, 8 SRAM 256 x 128, 13 register files 128 x 64 |

The run uses the default memory limit of 4,096 bits, so every array above it is a PDK macro.

### make synth-unit UNIT=gha_&lt;unit&gt;

A unit alone keeps the large build's parameters and gets the mesh budget on every port (30% of the
period outside the unit on each side). A path from an input port straight to an output port therefore
has 40% of the period, and a path from an input port to a register 70%, which is less than most such
paths get inside the whole design. Every unit runs with the default memory limit.

| Unit | Worst setup slack, estimate | Worst path | Ideal clock: worst, failing endpoints | Cells | Registers | Macros |
|---|---|---|---|---|---|---|
| gha_ingress | +12 ps | pipe_set port to the new_line port | -38 ps, 40 (39 port to port) | 48,684 | 11,396 | none |
| gha_sf | +7 ps | s3_set_reg to s4_way_uncorr_reg (S3 bank select, correction) | -193 ps, 67 | 22,795 | 3,644 | 64 SRAM 256 x 256 |
| gha_trk | -18 ps | s2_set port to the hf_now port (set match of an op raised by an answer) | -117 ps, 108 | 160,990 | 23,627 | none |
| gha_dec | +1 ps | s5_type port to the wr_presence port | -49 ps, 25 | 1,489 | 48 | none |
| gha_snp | +10 ps | sj_inv_mask port to the job queue count | -179 ps, 4 | 10,679 | 2,167 | 2 register files 128 x 64 |
| gha_bie | +5 ps | retry_trk port to the retry queue count | -137 ps, 3 | 11,140 | 2,916 | none |
| gha_dbuf | +6 ps | m_beat_reg to the r_wr_ready port | -50 ps, 1 | 59,718 | 13,405 | 8 register files 128 x 64 |
| gha_axi | +19 ps | u_r_skid read pointer to the r_wr_beat port | +23 ps, 0 | 15,117 | 3,783 | 3 register files 128 x 64 |
| gha_egr | +627 ps | egr2_kind port to the egr2_ready port | +665 ps, 0 | 16,012 | 4,596 | none |
| gha_regs | +12 ps | s_apb_psel port to the evc_clear port | +67 ps, 0 | 2,112 | 380 | none |
| gha_evc | +226 ps | evc_clear port to a counter's high half | +259 ps, 0 | 7,234 | 1,600 | none |
| gha_dbg | +6 ps | dbg_reg_addr port to the dbg_reg_rdata port (register read) | +84 ps, 0 | 18,501 | 5,013 | 8 SRAM 256 x 128 |
| gha_bie_walk | +725 ps | exit queue read pointer to the drained flag | +652 ps, 0 | 1,875 | 420 | none |

## Known issues

- The debug unit's mutant rows (M37 to M44) run against `test-unit-dbg`, the debug tests on the small
  build, and are not in CI. M42 and M43 survive because they only change the reset value of the trace
  buffer's lane valid bits and of a lane select stage, and both are reloaded in the first cycle after
  reset. `dv/mutants/equiv.py` proves both equivalent from reset in both builds (unbounded proofs, see
  the mutation page). Both allowed waivers are taken, so we propose raising the limit to four for rows
  proved equivalent from reset. Until then gha_dbg stays out of `MUTANT_UNITS`.
- `make formal` proves nine properties, all unbounded (see the formal page). The data buffer merge
  proof is written but undecided within its limit (600 s), so it is left out and only its simulation
  checker runs. The tracker chain proofs leave out recall links, and the close bound of N_TRK cycles is
  proved for four trackers only, while the checker asserts it in simulation on both builds. No proof
  covers the credit throttle.
- Timing (see Timing above) is met by the estimate in the whole design, but not by the tracker alone
  (-18 ps from the s2_set port to the hf_now port, a path that has only 40% of the period in a unit
  run and starts at the filter's S2 register inside the design). The ideal-clock figure fails
  (make synth-large: -186 ps, 2,813 endpoints). The worst paths run from a tracker's recall flag
  into the chain entries' predecessor links (-186 ps), from the allocator's busy flags to its recall
  pick (-150 ps), from the read pointer of the tracker's handoff queue through the issue pick to the
  wake and handoff queues (-137 ps), and from the free tracker index to the wake queue head (-108 ps).
  None starts at the response port. Layout (make pnr) has not been run.
- CI takes about 38 minutes on this 8-core machine, above the half hour it aims at. Lint, the
  read-in check, the tests, the mutants and the proofs took 922 s in one run, and `make coverage`
  took 1,348 s in another, most of it in building the Verilator testbenches.
