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
make lint elab test mutants   # the CI command: lint, design read-in check, unit and
                              # top-level tests, one-line RTL faults against the unit tests
make model                    # the Murphi protocol models (rumur), outside CI
make formal                   # SymbiYosys proofs at small sizes, outside CI
make figures                  # the performance figures
make synth                    # synthesis and timing of the large build
```

`.ci/run` installs what it needs and runs the CI command. The tools that run each step and their
versions are listed in `tools/README.rst`.

## Features in this release

- Request ingress with a buffer and 4 credits a requester, same-line arrival order, QoS with age promotion.
- Snoop filter of four single-port banks with bank slots, set interlock, reset sweep, SECDED (single
  errors corrected and written back, double errors kept as wildcards and answered by a broadcast),
  tree pseudo-LRU, victim choice and back-invalidation.
- 128 trackers with a reserved entry for each requester and four for recalls, same-line chains with
  the two-step close, the handoff op issued from the CompAck cycle.
- The full protocol table: forwarding, AckCnt (zero included), upgrade conversion, stale write-backs,
  write-backs crossing forwards, WriteUnique full and partial with merge, CleanShared and CleanInvalid.
- AXI4 master with tracker-index IDs and the read limit; poisoned data and logged errors on SLVERR and
  DECERR. APB4 registers, error log, interrupt, what-if overrides, ECC injection, event counters and
  high-water marks.

Not built in this release: the debug unit (probe network, trigger engine, trace buffer) and the
domain-exit walk. DomainExit is answered with a protocol-error Comp and logged.

## Measured results

Figures come from `make figures` (top-level testbench in the simulator, fixed seeds).

| Figure | Requirement | Large build | Small build |
|---|---|---|---|
| request port to snoop, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| request port to AR, no contention | at most 6 cycles | 6 cycles | 6 cycles |
| R channel busy, read misses every 2 cycles, 150-cycle memory, cold filter | at least 90% | 100% | 30% (24 reads in flight) |
| the same with full caches (32 lines a cache, filter not full) | reported | 99.9% | 28.8% |
| the same with full caches and a full snoop filter (every miss recalls a victim) | reported | 99.5% | 29.7% |
| 16 ReadUnique to one line, worst latency in single handoffs | at most 16 | 15.24 (single handoff 21 cycles) | 4.24 |

The small build's R-channel figures are bounded by its 24 reads in flight against a 150-cycle memory.
The hot-line figure uses a 4-cycle memory in its test, so that the first miss costs about one handoff.

## Known issues

- `blocked_head_pool` (both): a shared tracker freed while requests wait is not taken until two more
  shared trackers have been freed.
- `reset_first_cycle` (both): an APB access that waited for the reset sweep completes two cycles after
  its first cycle allowed.
- The debug unit is not built, so the trigger and trace requirements and the cycle-identity check
  with triggers armed are not met.
- The domain-exit walk is not built (DomainExit is refused with an error).
- The testbench builds under Verilator, but its runs there stop at reset on an event-counter checker
  assertion, so line and branch coverage is not measured yet.
- Coverage and formal targets are not in CI yet. `make formal` proves the FIFO, ingress order and
  credits and the filter's issue rules, but its ingress offer proof takes about 8 minutes, and the data
  buffer merge and tracker chain proofs are not written. Synthesis of the whole design has not been run.
