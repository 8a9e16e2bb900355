Verification
============

Every unit is checked at the top level by the testbench in ``dv/tb`` and the cases in ``dv/tests/cases``, with assertions on. ``make test`` runs every case in the simulator on both builds. The hardest units also have a testbench of their own under ``dv/unit``. This page covers what the simulator cannot measure, which is line and branch coverage, and the cover points of the test plan, and how CI shares the runs between the simulator and Verilator. The formal proofs are described in the Formal proofs page.

Coverage
--------

The simulator counts no line or branch coverage, so coverage is measured under Verilator with line and user coverage on. CI makes each top-level run once (see Run time). A case runs under Verilator on one build, with every seed it has, and in the simulator on the other build. ``make coverage`` makes the Verilator share of these runs and the unit runs, and prints the report. The split is set in ``dv/dv.mk``. A case runs in the simulator on the small build and under Verilator on the large one, unless ``DV_SIM_LARGE_TESTS`` lists it, and then the other way round. A new case therefore runs under Verilator on the large build.

The top-level testbench is built once a build and set of testbench defines, with every case that runs on that binary. Each case module is renamed, and a small dispatcher starts the case named by ``+test``. Every case is started from an ``initial`` block of its own, because Verilator inlines each task into the process that calls it. A single process that called every case gave one C++ function of 375,000 lines, and the first build of the small testbench took about 80 minutes on a heavily loaded machine. The cases make up most of the compile time, so a binary holds only the cases that run on it. The cases that need testbench defines (``DV_DEFINES_<case>``) share a binary of their own, as ``dbg_non_intrusion`` and ``dbg_non_intrusion_atomics`` do with the second home (``GHA_TB_TWIN``). The binaries depend on ``dv/dv.mk``, so a change of the split rebuilds them. The C++ of the top-level binaries is compiled at ``-Og`` and that of the unit testbenches at ``-O0`` (see Run time). Only the speed changes with the optimization level: every run's coverage data at ``-Og`` matched that of ``-O0`` point for point.

The first seed of every unit testbench runs under Verilator (seed 1, and 11 for the tracker's recall run), in every variant of ``make test-unit`` (the snoop filter, snoop fan-out, data buffer and decision units in both builds, the register unit in its small, large and both narrow-counter builds, the tracker in its small, large and recall runs, and the back-invalidation engine). The recall run uses the binary of the small tracker run, since both are built from the same sources. The other seeds and the long carry run of the register unit run in the simulator (``make test-unit-rest``). The case ``random_init`` runs with every variable of the model started from a random value, because Verilator cannot limit this to the design as the simulator does. The data files are merged with ``verilator_coverage`` by build and over all runs, and ``dv/coverage/report.py`` prints a table of lines and branches for every module, the totals and the cover points.

The bound checkers of ``rtl/checkers`` are built into every coverage binary, so every assertion runs in the runs of both tools. An assertion should read only signals, and not registers that a function called from it reads, because those reads are not sampled and the two simulators make them on different sides of the clock edge. The order checks of ``gha_trk_chain_checker`` once did so, and a false firing of its recall model showed under Verilator alone (see the Formal proofs page). They now read flags that the checker computes for the cycle.

A bound checker should not put a ranged delay such as ``##[0:N]`` on many instances. Verilator builds such a sequence into one state for every cycle of the range, and the close bound of ``gha_trk_chain_checker`` (128 trackers, a range of 128 cycles) was the largest single cost of a large coverage run that way. That bound was then kept as a shift register of open attempts. The plain bound has since left the checker, and the counted bound that replaced it (``a_close_bound_run``, see the Formal proofs page) keeps one wait counter a tracker for the same reason.

A testbench variable must get at most one nonblocking write in a time step from the same process. Verilator 5.052 with timing commits such writes in the order of the statements in the source, not in the order they ran, so a write from a statement that comes earlier in the source but runs later is lost. This happens when a loop or a task called in a loop comes round without waiting, and for a bit of a vector written twice with a run-time index. The data buffer testbench once lowered its execute offer at the end of one call and raised it at the start of the next in the same step, and under Verilator the offer was lost. We checked every testbench file for the pattern by reading it, and the register, snoop and data buffer unit runs and the 64 small-build cases that drive the register port with an instrumented Verilator build that reports such a write; none is left. The two register-port access tasks are safe only because each begins with a clock wait.

Only ``rtl/core`` and ``rtl/lib`` are measured. A point of a module that has several instances or parameter sets counts once and is covered when any of them reaches it. Verilator counts a line point for every block of statements, which includes each arm of an ``if`` or ``case``, and a branch point for each outcome of a ``?:`` and of an ``if`` that has no ``else``. Continuous assignments without a condition have no point.

A top-level run passes when the binary exits with status 0 after ``TEST PASSED`` and has printed no error. Its result counts in the test summary of CI as the result of that case, build and seed, next to the results of the simulator. A unit run passes when it exits with status 0, prints its own pass line (``1 passed, 0 failed`` or ``TEST PASSED``) and prints no error. Only passing runs count towards the figures. The report fails in any of these cases:

- A run fails and is not listed as a known issue in ``dv/known_issues.txt``.
- An expected run has no result, a run that is not expected has one, or a passing run left no data.
- A data file or a known-issue line cannot be parsed.
- The total of lines or of branches over all runs is below 90%, or nothing was measured.
- A cover point of ``dv/coverage/gha_cover.sv`` is never hit or is missing from the data.

The figures of each module and of each build are printed for information, and a module below 90% is marked. The points that were never reached are listed in ``$(BUILD_DIR)/coverage/uncovered.txt`` with file and line.

Exclusions
~~~~~~~~~~

All exclusions are in ``dv/coverage/exclusions.vlt``, a Verilator configuration file that is passed to every coverage build, and each one has its reason written above it.

=======================================  ================================================================
Excluded                                 Reason
=======================================  ================================================================
``dv/*``, the generated cases file       testbench, not part of the design
``rtl/checkers/*``                       bound assertion checkers, not part of the design
``rtl/lib/models/*``                     simulation models of the RAM macros, which synthesis takes from
                                         the PDK
``verilated_std.sv``                     the standard package that Verilator supplies
``rtl/include/gha_secded.vh``            constant function of the SECDED check matrix, evaluated while
                                         Verilator elaborates and never at run time
``gha_secded_enc.v`` lines 14 to 25      the same for the encoder's check bit masks
``gha_secded_dec.v``                     continuous assignments only, and its copy of the column
                                         function, which the include file's exclusion does not reach
=======================================  ================================================================

Cover points
~~~~~~~~~~~~

The cover points are in ``dv/coverage/gha_cover.sv``, which is bound into ``gha_top`` only in the coverage builds. Verilator's ``get_coverage()`` returns 0, so the report reads every bin from the merged data file. It also reads the source and fails when a cover property, a named bin or a coverpoint has no point in the data.

=================  ==========================================================================
Group              Bins
=================  ==========================================================================
requests           each of the ten request opcodes on the port
snoops             each of the five snoop opcodes, with and without ``ack_to_req``
responses          Comp, DBIDResp and CompStale, error OK and PROTOCOL, ``fwd``, AckCnt zero
                   and not zero
CompData           granted S and E, AckCnt zero and not zero, error OK and DATA,
                   poisoned and not
events             filter hit, miss and victim, recall, chain append, handoff, forward, AXI
                   write, CompStale, corrected and uncorrectable ECC errors, logged error,
                   bank block and trackers full
=================  ==========================================================================

Results
~~~~~~~

The figures below are from the coverage stage of the CI run of d4f65de (``.ci/run`` on a fresh clone, held to two cores), before CI made each run once, when every case ran under Verilator on both builds with its fixed seed. Every case of both builds and every unit run passed, and all 115 cover points of the test plan were hit, the atomic ones included. The data buffer's two unit runs failed under Verilator alone until their execute task was mended (see Coverage), and they now count, which is why the unit figures differ from earlier runs. The cover points of the second home in the ``dbg_non_intrusion`` binaries count together with those of the first, as for any module with several instances. With the runs split between the tools, the large build's top-level figures come from the few cases that run under Verilator there (see Run time).

======================  ====================  ====================
Runs                    Lines                 Branches
======================  ====================  ====================
large build, top level  479 of 480 (99.8%)    1,099 of 1,106 (99.4%)
small build, top level  481 of 482 (99.8%)    1,102 of 1,110 (99.3%)
unit testbenches        313 of 315 (99.4%)    807 of 814 (99.1%)
all runs                481 of 482 (99.8%)    1,108 of 1,110 (99.8%)
======================  ====================  ====================

We checked the split against the per-case data of the run of commit f9f197b described under Run time, by running the report on the data files of the runs that CI now makes under Verilator, with their fixed seeds only. They reach 481 of 482 lines (99.8%) and 1,106 of 1,108 branches (99.8%) over all runs, with 479 of 480 lines and 1,096 of 1,104 branches in the large build's top level and 464 of 482 lines and 1,084 of 1,108 branches in the small build's, and every cover bin is hit.

The points that no run reaches are listed by the report in ``uncovered.txt`` in the coverage build folder.

Handoff budget
--------------

``gha_handoff_checker`` is bound into ``gha_top`` by the testbench's bind file, so it runs in every top-level case of both builds. It is also compiled into the coverage binaries. A Verilator lint of the top with the bind file passes, but no coverage run with the checker has been made yet. It holds the design to the handoff budget of the interface specification (section Latency), under the conditions listed there. A watch starts in the cycle of an answer on ``s_rsp`` that the tracker's armed bits mark as the last one of a read head with a successor, when no handoff or finalize op waits ahead of it, no op of its set is in S2 to S5, its bank is free and the exit walk does not take its turn. The armed bits are registers, so the watch counts from the port cycle even if a fault delays the answer inside the tracker. In the fourth cycle after the answer, when the successor should be decided, the checker notes whether the snoop fan-out and the AR path were free. The watch ends at the successor's first snoop or AR, or at its free if it sends neither. A first snoop after the fifth cycle fails ``a_handoff_snoop`` if the snoop path was free, and a first AR fails ``a_handoff_read`` if the read path was. The message gives the successor's tracker, the answer's cycle, the cycle the message was due and the cycle it left, counted from reset.

At the end of a run the checker prints one line (one a home), for example ``handoff budget: 1578 handoffs raised by an answer, 1452 watched, 851 met, 0 late, 8 excused, 593 without snoop or AR`` (``random_contention``, small build). Raised handoffs are those that an answer raised with no handoff or finalize op waiting ahead, and watched ones are those whose other conditions also held in the answer's cycle. Met ones sent their first snoop or AR by the fifth cycle, late ones fired an assertion, excused ones were late on a path that was busy at the decision, and the rest were freed without sending either (in ``random_contention`` each of those had a WriteBack or an Evict as successor). The cover ``c_handoff_met`` counts the met ones.

=========  ========  ========  ========  ========  ========  ========  ===================
Build      Results   Raised    Watched   Met       Excused   Late      Without snoop or AR
=========  ========  ========  ========  ========  ========  ========  ===================
large      142       125,954   90,296    47,981    14,402    0         27,910
small      142       27,805    20,931    15,663    564       0         4,704
=========  ========  ========  ========  ========  ========  ========  ===================

The figures are the sums over the 284 results of one ``make test-top -j3`` (all passed), each case with its usual seeds. The runs of ``dbg_non_intrusion`` and ``dbg_non_intrusion_atomics`` count both homes. Three large-build watches were still open when their run ended. In 77 large and 76 small results no answer raised a handoff at all. Far more handoffs are excused in the large build (16% of those watched, against 3% in the small one), and we have not looked into which paths were busy. A comment change in ``gha_trk_chain`` was merged while the run went on, so the atomic and recall cases (``atomic_*``, ``random_atomics`` and every case with recall in its name, 96 results) were run again on the merged RTL: the 76 results made before the merge passed again with 10,772 handoffs watched and none late, and the other 20 had run after it.

Two faults planted in copies of ``gha_trk_chain`` in the build folder make the checker fire, each run with ``make test-top-one`` on the copy. With the answer's handoff never issued in its own cycle (``hf_now`` tied low, so the op always waits a cycle in the queue's head register), every watched handoff of ``hot_line`` is late (3 of 3 in the small build, 13 of 13 in the large one), and so are 726 of the 1,322 watched in ``random_contention`` (small build). The filter checker's ``a_hf_first`` fires on this copy too, since it asks that an op whose set and bank are free be granted at once. With one register stage between the response port and the handoff request, every watched handoff of ``hot_line`` is late again (3 of 3 and 14 of 14), and 394 of 694 in ``random_contention``, next to failures of the tracker checker that the late arming causes. In both copies the message is due in the fifth cycle after the answer and leaves in the sixth.

Run time
--------

CI makes each top-level run once, in one of the two tools, so the split between them sets most of its time. The simulator compiles and runs a case in one step, while a Verilator binary is compiled once for every case that runs on it (at about 2 s of CPU time a case). The shortest cases take about 3.5 s in the simulator on the large build and about 1.5 s under Verilator, and most cases are short, so a short case costs least in the simulator on the small build and under Verilator on the large one. Longer cases run faster in the simulator than under Verilator on the large build, and they go the other way round. We chose the build of each case by the sum of its measured runs both ways. The two cases with the second home would also be cheaper under Verilator on the large build, but their binary compiles in half the time on the small build, which outweighs that.

The figures below come from two measurements, each a ``make ci`` on a fresh clone with an empty HOME and all eight cores, with a make ``SHELL`` wrapper that logs the wall, user and system time of every recipe line. Only the lines that run a tool are counted, and the compiler runs inside a Verilator build count with the build. The first was made on commit f9f197b, before the split, while other jobs shared the machine, so its wall times are long and its CPU times may be somewhat high. The split itself was chosen from that run. The second was made on commit 5c03868 with nothing else running. That commit also holds three more proofs (the place check and the two hold tasks of the close harness), the six stash cases, the debug unit's own testbench and a fifteenth unit run under Verilator, which the first did not have.

Examples of the CPU time of one run, in seconds (``random_recall`` as the mean over its ten seeds in the simulator and with seed 37 under Verilator, the others with their fixed seed):

========================  ===============  ===============  ===============  ===============  ===========
Case                      Simulator large  Simulator small  Verilator large  Verilator small  CI runs it
========================  ===============  ===============  ===============  ===============  ===========
``ack_count_zero``        3.6              1.2              1.4              0.4              small, large
``hot_line``              3.4              0.9              1.6              0.5              small, large
``random_traffic``        17.1             5.3              14.0             8.9              small, large
``random_recall``         17.3             4.9              14.1             9.0              small, large
``dom_exit_two``          46.6             4.2              73.6             7.8              large, small
``axi_error_retry``       39.9             8.1              114.7            44.1             large, small
``dbg_trace``             30.2             7.3              93.4             64.3             large, small
``dbg_non_intrusion``     37.4             8.8              13.3             5.0              large, small
========================  ===============  ===============  ===============  ===============  ===========

The last column gives the build of the simulator run first and that of the Verilator run second. The CPU time of each part of ``make ci``:

====================================  ==========  ==========  ==========  ==========
Part                                  Runs        CPU (s)     Runs        CPU (s)
                                      f9f197b     f9f197b     5c03868     5c03868
====================================  ==========  ==========  ==========  ==========
Proofs                                20          620         23          883
Simulator, large build                143         1,737       20          802
Simulator, small build                143         390         133         363
Verilator binaries, large build       3           914         1           484
Verilator binaries, small build       3           550         2           309
Verilator runs, large build           123         1,641       133         905
Verilator runs, small build           123         599         20          129
Unit testbench builds, Verilator      14          753         15          977
Unit testbench runs, Verilator        15          98          16          100
Unit testbench runs, simulator        29          26          17          10
Mutants                               82 rows     243         82 rows     291
Lint                                  4           33          4           41
Design read-in check                  2           2           2           2
Coverage report and test summary      2           9           2           10
Total                                             7,615                   5,306
====================================  ==========  ==========  ==========  ==========

The first run took 41.6 minutes of wall time, 122 s of it for the proofs, and the second 13.1 minutes. Every result and the report passed in both (286 simulator results and 246 coverage runs in the first, 153 simulator results and 153 coverage runs in the second, and every one of the 117 cover bins that the report lists hit). The binaries before were one with every case and two for the cases with the second home on each build. The runs after count 153 results on each build, since the fixed seed of the four cases with several seeds that do not list it (``atomic_contention``, ``atomic_recall_mix``, ``dom_exit_traffic`` and ``random_atomics``) stays in CI as a run of its own, as it was the seed of their coverage runs. The mutant runner's CPU time leaves out the rows that it stopped at their first failed check, whose processes it kills.

Its additions took about 230 s of the second run, so the checks that both runs made took about 5,080 s in the second. The pool after the proofs fell from about 6,990 s to about 4,420 s of CPU time. On eight cores it is bound by its longest chain, the large binary and then its runs. A new short case adds about 5 s of CPU time (its runs and its share of a binary). The ``.ci/run`` figures on eight and on two cores are given in the README.

We compared optimization levels of the generated C++ on the large binary, with the runs of some long
and some short cases, and every level gave the same coverage data.

======  ============================  ==========================================================
Level   Compile of the large binary   Runs (CPU time)
======  ============================  ==========================================================
-O0     about 365 s (from a sample)   ``dom_exit_two`` 370 s, ``all_ways_busy`` 28 s
-Og     425 s                         ``dom_exit_two`` 128 s, ``all_ways_busy`` 11 s
-O1     1,135 s                       ``dom_exit_two`` 142 s, ``all_ways_busy`` 12 s
======  ============================  ==========================================================

Figures are CPU time on a loaded machine. ``-Og`` runs the large cases two and a half to three times
as fast as ``-O0`` and the small ones about one and a half times, for little more compile time, so the
top-level binaries use it. ``-O1`` runs no faster and takes nearly three times as long to compile,
because Verilator inlines the tasks of a case into the process that runs it and the optimizer spends
its time on these huge functions. The unit testbenches stay at ``-O0``, where the runs are short
beside the compile. When it still ran every case on both builds, a whole ``make coverage`` at ``-Og``
with three jobs used 6,152 s of CPU time (2,144 s wall), against about 10,000 s at ``-O0`` in the CI
run before it.

The plain close bound of ``gha_trk_chain_checker`` took about a fifth of every large run until it
was rewritten with a shift register (see Coverage), before it was replaced by the counted bound. After that, ``axi_error_retry`` of the large build took
318 s of CPU time instead of 459 s and ``dbg_trace`` 232 s instead of 371 s, both at ``-O0``. What
remains is nearly all the design itself. The tracker unit testbench gives one C++ function of 284,000
lines, because its cycle task is inlined at every call.

Recall order
------------

A recall of a line is served after every live transaction of that line, and a lone atomic that has started counts as one. The recall's first snoop and any memory access it makes must therefore come after the last message that such a transaction waits for, which for an atomic that ends a run is the B of its memory write. Two checks hold this in simulation, one bound into the tracker chain and one in the testbench, and the case ``atomic_walk_lone_slow_b`` drives the hardest path to them.

The chain checker asserts ``a_recall_after_live``. When a recall is allocated, it notes every member that has started and is not done yet, as a row of tracker bits. A member is done once it is ready or closing, or once it has handed off or passed its line. The free of a member clears its bit in every row, so a tracker that is taken again by a later transaction never stands in for the one the recall waits for. When the recall starts (at once, by the wake of its link, by the free of the member it follows or by a handoff), no noted member of its line may still be open. The lines are compared at the start from the tracker entries, so the check does not rest on the line that the chain logic was given. The older order checks still hold the recall's place among the members that have not started.

The testbench check of the atomic mixes (``check_recall_order``, used by ``atomic_walk_wildcard_run``, ``atomic_recall_mix`` and ``atomic_contention``) has to tell an atomic's own snoops from those of a recall of the same line. It used to match the snoop's HTID with that of an atomic that had arrived on the request port and not yet completed. An atomic can wait in the request buffer while its future tracker still serves a recall, so a recall snoop on that tracker was taken for the atomic's own and left unchecked. The testbench now logs every tracker allocation of the home (new requests and recalls) with a serial number, and a snoop belongs to an atomic only when it left under that atomic's allocation. We did not find a run in which the old rule actually misjudged a snoop. The walk recalls of these cases take trackers of the recall pool, which atomics never get, so the case needs a full recall pool.

``atomic_walk_lone_slow_b`` makes a wildcard way in set 2 with the error injection register, finds the line that the exit walk rebuilds from it, and then sends one AtomicLoad ADD to that line at a time. The memory model holds the B of every write for 500 cycles, and one cache answers the atomic's broadcast 200 cycles late. Requester 0 sends DomainExit at a chosen point of the atomic, so that the walk's recall of the rebuilt line meets the atomic there. The first round measures the delays from a DomainExit to the recall's allocation and from the atomic's arrival to its execute pick, and the next rounds place the recall on every cycle from 6 before the pick to 40 after it. Two more rounds send the DomainExit at the atomic's completion and 166 cycles after its AW. In every round the case checks that every snoop of the line that is not the atomic's own belongs to a recall of that line and comes after the atomic's B, that no other AR or AW of the line falls between the atomic's allocation and its B, and that a walk recall of the line was allocated while the atomic was live. It fails when no round put the recall within two cycles after the execute pick. The counter values returned, the memory image and a final read of the line check the data. With the RTL as it is, every recall snoop of the 50 rounds came after the atomic's B, and the case passes on both builds in ``make test-top``.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The faults below are deliberate test bugs. Each one was applied to a copy of the RTL in the build folder, never to the product: a module bound into the testbench of the copy forces one signal of ``gha_trk_chain``. The runs were made by hand with the simulator, with seed 1 and on the small build unless the table names the large one, and the table gives the first check that fired in each. The older checker is the chain checker before ``a_recall_after_live`` was added, run on the same faulty copy.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy
     - Case
     - First check to fire
     - With the older chain checker
   * - A walk recall is woken in the cycle that links it behind the lone atomic, so it starts at once and is woken again by the atomic's free (``link_wake_reg`` forced high for one cycle)
     - ``atomic_walk_lone_slow_b``
     - ``a_recall_after_live`` in cycle 1,719, as the recall starts. Its first snoop left in cycle 1,725, 718 cycles before the atomic's B.
     - No order check fired. The tracker checker's ``a_upd_live`` fired in cycle 2,448, after the atomic's free woke the recall again, then the case's recall check at the end of its round and ``a_started_once`` in cycle 3,297.
   * - The same
     - ``atomic_walk_lone_slow_b``, large build
     - ``a_recall_after_live`` in cycle 6,326
     - Not run
   * - The same
     - ``atomic_walk_wildcard_run``
     - ``a_recall_after_live`` in cycle 1,889
     - ``a_one_head`` and ``a_start_order_wake`` in cycles 2,069 and 2,070
   * - Every linked recall, victim recalls included, is woken in its link cycle (the same force)
     - ``recall_behind_head``
     - ``a_recall_after_live`` in cycle 351
     - ``a_started_once`` in cycle 510, when the member's free wakes the recall a second time
   * - The same
     - ``busy_victim_chains``
     - ``a_recall_after_live`` in cycle 734
     - ``a_started_once`` in cycle 1,002

The first fault is the order that ``atomic_walk_lone_slow_b`` was written for. With it, the older checker has no order assertion that fires, because the atomic had started and only members that have not started were held against a recall that starts. The faults are forces on a register of the chain logic rather than edits of its source. On that copy the chain logic still links the recall and wakes it a second time, so other checks fire later. Two earlier attempts gave nothing to compare: forcing ``rc_chain`` low for walk recalls left the walk recall without a snoop, and forcing the link selection ``rc_sel`` to zero left the recall unwoken, so the exit never ended.

Cache stashing
--------------

The RTL serves stashes as the microarchitecture page describes, so the testbench now drives both sides of a stash against a home that sends stash snoops, takes pulls and sends CompData to the target. The drop cases of the request step keep their expected outcomes, and the flow cases check the offered stashes row by row against the flow table of the interface specification. The random cases check the identities of the stash events and the data whatever the home decides.

Requesters and targets
~~~~~~~~~~~~~~~~~~~~~~

The request port model drives the 5-bit opcode, ``s_req_stash_valid`` and ``s_req_stash_tgt``, and the response port model drives ``s_rsp_txn_id``, which only a SnpRespPull uses. When ``cfg.pct_stash`` is above 0, that share of the random accesses of each cache are StashOnceShared, StashOnceUnique, WriteUniqueFull or WriteUniquePtl with a stash, each naming a random requester of the build (the sender included). The stash draw comes after the atomic draw and only when ``pct_stash`` is set, so a case without stashes draws the same random numbers as before. We compared the logs of ``random_traffic`` and ``random_contention`` on both builds with those of the testbench before the change, and apart from the command line they were identical.

A cache keeps stash snoops in a queue of their own and answers each one at once, never waiting for a request of its own (rule 1). A case of a late target can set a delay for that queue, and a case can also set a cache's own pull probability in place of the configured one. It pulls only when rule 8 allows it, and then only with probability ``cfg.stash_pull_pct`` (70% by default), and it declines with SnpResp (state I, no flags) otherwise. Rule 8 holds in the model when the cache has:

- no copy of the line and no eviction buffer for it,
- no request, atomic or pulled stash of its own for the line,
- fewer than ``cfg.stash_buffers`` pulled stashes (2 by default) and room for the line under its capacity.

A pull carries a free ``txn_id`` of the cache. From the pull until the CompAck the line counts as busy, so the cache sends no request for it. The CompData must carry the HTID of the stash snoop, ``ack_cnt`` 0 and E, or S after SnpStashShared, and the cache then installs the line and sends CompAck. A cache that is leaving the domain declines every stash (rule 9). It sends DomainExit only once every stash it pulled has completed, and the exit flush has written back or evicted the line like any other E line.

Checks
~~~~~~

A stashed line is compared with the global image when both beats have arrived. The CompData of a write stash may leave before the writer's Comp, which is where the image takes the write, so the data may also equal the image merged with a live WriteUnique with a stash of that line. The port model checks that a stash snoop goes to the target and line named by the request that holds its HTID, once a stash and without ``ack_to_req``, that a SnpRespPull answers a stash snoop, that T's CompAck comes after both CompData beats, and that the HTID is not given to another request before the stash has ended. A StashOnce must get one Comp with state I, ``err`` OK, ``ack_cnt`` 0 and ``fwd`` clear. The writer of a WriteUnique with a stash is held to the same checks as any WriteUnique, and the final memory compare checks the memory image.

The stash cases select STASH_SNP, STASH_PULL, STASH_DECLINE and STASH_DROP on event counters 12 to 15 while the traffic is idle, clear the counters, and compare them at the end with the counts taken at the ports:

- STASH_SNP with the stash snoops on ``m_snp``, STASH_PULL with the SnpRespPull and STASH_DECLINE with the SnpResp answers to stash snoops,
- STASH_PULL plus STASH_DECLINE with STASH_SNP,
- STASH_SNP plus STASH_DROP with the accepted requests that carried a stash (every StashOnce and every WriteUnique with ``stash_valid`` set).

A drop is shown at the ports by what is missing. The directed cases check that the dropped request sent no stash snoop and no snoop of its line, made no memory read (a partial write with a stash that was not dropped reads memory), and completed as without a stash. They read STASH_DROP before and after each request, and then read the line from the target or another cache. That read must miss with no snoop and get E, which shows that the stash left no entry. The cases of an owner and of T's bit use a later write or ReadUnique instead, whose snoops show the entry unchanged.

Because 0x0E and 0x0F are now StashOnce, the cases ``error_outcomes``, ``err_log_irq`` and ``err_event_cycle`` send 0x1E and 0x1F as their illegal opcodes.

Stash cases
~~~~~~~~~~~

Every case below is a file of the same name under ``dv/tests/cases``.

==============================  ==========================================================================================
Case                            Drives and checks
==============================  ==========================================================================================
``stash_flow_write``            write stash whose own snoops miss T, stash snoop in the decision, E after a pull, no entry
                                after a decline
``stash_target_present``        write stash to a T that holds the line, the stash snoop after T's answer to the write's
                                own snoop
``stash_broadcast``             FORCE_BCAST with T not present, the stash snoop after T's answer to the write's SnpInv
``stash_once_shared``           StashOnceShared with no entry, E after a pull, no entry after a decline
``stash_once_shared_sharers``   StashOnceShared beside sharers, S to T, and a sharer made from an Evict buffer
``stash_once_unique``           StashOnceUnique, SnpInv with acks to home to every holder (R included), E to T
``stash_drop_target``           stashes dropped for the requester itself, an offline or exiting target and a target beyond
                                the build
``stash_drop_entry``            StashOnce dropped for an owner, T's bit set or a wildcard set
``stash_drop_reasons``          each target-side drop reason beside the same stash offered, and STASH_CTRL.EN cleared
                                while a stash is live
``stash_ctrl``                  STASH_CTRL reset value, byte strobes, and EN 0 dropping every kind of stash
``stash_illegal_opcodes``       request opcodes 0x10 to 0x1F with and without stash fields
``stash_slow_b``                write stash with its B 300 cycles late and T's CompAck long before it, an AtomicLoad and
                                a WriteUniqueFull behind it
``stash_ptl_read_error``        WriteUniquePtl with a stash whose read fails, memory and T's poison per beat
``stash_full_set_decline``      write stash into a set whose every way is busy, T declining at once, a ReadShared behind
``stash_target_own_request``    T's own request of every opcode behind a write stash naming it
``stash_force_bcast``           FORCE_BCAST, one snoop at a time to T whatever its answer delay
``stash_write_error``           SLVERR on the memory write, err DATA to the writer, AXI_WRITE logged, T keeps the line
``stash_errors``                failed read of a StashOnce, poisoned WrData, a poisoned SnpRespData beat of a partial write
``stash_unexpected``            SnpRespPull to a plain snoop, CompAck from another requester, SnpResp with data to a stash
                                snoop, T's CompAck before its CompData
``stash_order_target``          T's own request ahead of a stash, and one T wants to send between its pull and CompAck
``stash_order_two``             two stashes of one line, the second decided on the first one's entry
``stash_order_lines``           stashes of different lines to one T and to several, sent together
``stash_order_atomics``         a stash behind a run of atomics, and atomics behind a stash
``stash_order_recall``          a victim recall of the stash's line, after a pull and after a decline (other ways
                                disabled)
``stash_order_exit``            T's domain exit after the stash's decision, a leaving T, and the walk's recall of the line
``stash_late_target``           T answering 500 cycles late holds back only the later requests of its line
``stash_compack_before_b``      T's CompAck before the write's B, held 100 cycles, an atomic and a write behind
``stash_decline_full_set``      a declined stash of every kind ending before its entry write into a full set
``stash_pull_full_set``         a pulled stash into a full set, the CompData after the recall writes T's entry
``random_stash``                random traffic with stashes, FORCE_BCAST, disabled ways, a throttle, STASH_CTRL off and on
``stash_reset_traffic``         reset during stash traffic, then stash requests in the first cycle credits allow
``stash_random_bcast``          random stash traffic under FORCE_BCAST
``stash_random_ways``           random stash traffic while WI_WAY_DISABLE changes, with one crowded set
``stash_random_throttle``       random stash traffic with the credit throttle moving between requesters
``stash_reset_mid_flow``        reset at three points of a stash, then accesses in the first cycle after reset
``stash_dbg_non_intrusion``     cycle identity with stash traffic, the debug unit busy and idle (second home)
``stash_latency``               the stash latency figures
``stash_stream``                stream of write stashes from four writers, cold and with a full filter
``stash_slow_target``           the writer's Comp and another line's read with prompt and slow targets
``stash_latency_flows``         the snoop and CompData latency targets for StashOnceShared and WriteUniqueFull, outside
                                ``make figures``
``stash_stream_flows``          the stream target with each request naming the next requester, outside ``make figures``
==============================  ==========================================================================================

``random_stash`` runs with seed 151, ``stash_reset_traffic`` with 157, ``stash_random_bcast`` with 163 and 167, ``stash_random_ways`` with 173 and 179, ``stash_random_throttle`` with 181 and 191, ``stash_reset_mid_flow`` with 193 and ``stash_dbg_non_intrusion`` with 197, and the others with seed 1. ``stash_stream`` and ``stash_dbg_non_intrusion`` run on the large build in the simulator. ``make figures`` runs ``stash_latency``, ``stash_stream`` and ``stash_slow_target`` on both builds, beside the older figure cases.

Results
~~~~~~~

The drop counts below were taken on the RTL of the request step, which dropped every stash, in ``make test-top`` and in ``make test-top-one`` on both builds. The stash requests are those accepted at the port after the counters were cleared, and each was dropped. These runs have not been repeated on the RTL with the stash flows.

=========================  ==============  ==============  ============================
Case                       Large build     Small build     STASH_SNP, PULL, DECLINE
=========================  ==============  ==============  ============================
``stash_drop_target``      13 drops        16 drops        0, 0, 0
``stash_drop_entry``       6 drops         6 drops         0, 0, 0
``stash_ctrl``             8 drops         8 drops         0, 0, 0
``stash_illegal_opcodes``  1 drop          1 drop          0, 0, 0
``stash_reset_traffic``    224 drops       129 drops       0, 0, 0
``random_stash``           229 drops       386 drops       0, 0, 0
=========================  ==============  ==============  ============================

The same ``make test-top -j2`` passed all 298 results, the existing cases included. The testbench with the stash model also builds and runs ``smoke`` and ``stash_drop_target`` under Verilator (``make tb-verilator``, small build).

Figures and known issues
~~~~~~~~~~~~~~~~~~~~~~~~

The stash figures below come from ``make figures`` on both builds (RTL of 6e949b9), and the targets are those of the interface specification (section Cache stashing, Latency targets).

================================================  ==========  =================================================
Figure                                            Target      Measured
================================================  ==========  =================================================
request to stash snoop                            6 cycles    6, and 6 into a full set
pull or last beat to T's first CompData beat      4 cycles    10, and 16 with a recall (reported only)
end of a stash to the next request's first flit   16 cycles   16, as behind a plain WriteUniqueFull
stream of write stashes                           90%         100.00% to 100.04% cold, 99.96% to 100.04% full
writer's Comp, slow and prompt target             none        70 and 70 cycles
read of another line, slow and prompt target      none        37 and 37 cycles
================================================  ==========  =================================================

The CompData latency misses its target, so ``stash_latency`` fails and is listed in ``dv/known_issues.txt``. The figure was 12 cycles before two attempts at it. That file holds these stash cases, which do not fail CI:

==========================  =====  ==========================================================================================
Case                        Build  What fails
==========================  =====  ==========================================================================================
``stash_latency``           both   the first CompData beat leaves 5 to 10 cycles after the later of the pull and the line's
                                   last beat (target 4; 10 for a WriteUniquePtl whose last R beat comes last), while the
                                   next request meets its bound of 16
``stash_latency_flows``     both   the first CompData beat leaves up to 7 cycles after the later of the pull and the line's
                                   last beat (target 4)
==========================  =====  ==========================================================================================

``stash_decline_full_set`` failed until its check waited for the stash's final entry write, which follows the recall's FILL two cycles after the moment it used to read the entry; the specification gives that write no bound when T's entry needed a recall. ``stash_order_exit`` failed until the exit walk checker counted a SnpRespPull as an answer to a snoop of the exiting requester.

The same file lists weaknesses without a failing case. The victim recall behind a stash is forced onto the stash's way with WI_WAY_DISABLE in ``stash_order_recall``, so the victim choice among busy ways with a live stash is not exercised. A held stash R beat holds the R channel for every slot, and no case measures how long. A SnpResp with data from T leaves its stash waiting for T's answer, and ``stash_unexpected`` sends that answer 100 cycles later, so no case shows a T that never answers again. The tracker unit testbench's recall run carries no stashes, because with them its minimum of recalls on shared trackers failed on CI's seed under Verilator.

The other figures of ``make figures`` on the same RTL moved a little from those of release 1.1, which we put down to a CompData leaving one cycle earlier when the egress queue is empty (not traced): the R channel with full caches 99.96% (was 99.98%) and with a full filter 99.55% (99.58%) in the large build, 30.96%, 30.15% and 26.36% (31.0%, 30.0%, 26.6%) in the small build, and the hot line 15.10 handoffs (15.24) and 4.19 (4.24). Every requirement of those figures is still met, and the others are unchanged.


Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The faults below are deliberate test bugs, each applied to a copy of the tree in the build folder and run with ``make test-top-one`` from that copy. The table gives the first checks that fired.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy
     - Case and build
     - First checks to fire
   * - The request port model drops opcode bit 4 (``s_req_opcode`` driven with ``{1'b0, f.opcode[3:0]}``)
     - ``stash_illegal_opcodes``, small and large
     - Opcode 0x10 reaches the home as ReadShared, so the port model reports a CompData for a request that is no read, and the cache a CompData for opcode 16. The run stops after 40 errors.
   * - The request port model never sets ``s_req_stash_valid``
     - ``stash_drop_target``, small
     - STASH_DROP added 0 instead of 1 for the WriteUniqueFull and WriteUniquePtl with a stash, 10 errors in all
   * - The drop check expects one stash snoop from every dropped stash
     - ``stash_ctrl``, small
     - The stash snoop count of each of the eight requests with STASH_CTRL.EN 0, 8 errors in all

Fault cases
-----------

The cases below each drive one fault that was found in the RTL of commit 3e74d30 and mended since, and each failed on that RTL in the simulator on the builds named. They were written from the interface specification alone. The port checker also holds every field that a message does not list at 0 (section Fields of each message) and a snoop's address bits 5:0 at 0, so every case checks the snoop fields from now on. On the old RTL that check failed ``random_traffic``, ``random_stash``, ``wb_cross_snoops``, ``clean_outcomes``, ``write_unique_outcomes``, ``ecc_uncorrectable``, ``random_recall`` and ``dom_exit_traffic`` on both builds.

.. list-table::
   :header-rows: 1

   * - Case
     - Drives and checks
     - On the old RTL
   * - ``wildcard_write_unique``
     - WriteUniqueFull and WriteUniquePtl, with and without a stash, of a dirty line that lost its entry to a wildcard way: two memory writes, the Comp after the last B, memory with the writer's bytes over the owner's line, and a later read of it
     - both builds: one memory write, the writer's data lost
   * - ``write_full_wildcard``
     - the same writes with the memory image and T's CompData checked byte by byte, and with stray beats from T
     - both builds, all five forms: the writer's line never reaches memory
   * - ``wildcard_lost_line``
     - WriteBack, Evict, CleanInvalid, CleanShared, ReadShared, ReadUnique and AtomicLoad of a line lost to a wildcard way, with their broadcast, CompStale and memory
     - passes, and guards the requests beside the two cases above
   * - ``wildcard_full_set``
     - every request kind in a set whose every way is a wildcard (ReadShared, ReadUnique, Upgrade, WriteBack, Evict, both WriteUniques with and without a stash, the clean requests, both StashOnce and atomics), then a line of another set and read-backs of every line
     - both builds: the ReadShared is never answered (cycle watchdog)
   * - ``wildcard_full_set_mix``
     - the same set with concurrent requests, lines of another set beside them, and 4,000 cycles of random requests over both sets
     - both builds: cycle watchdog
   * - ``atomic_owner_read_error``
     - every atomic kind on a line that another cache holds dirty, with both R beats SLVERR or DECERR and the owner answering before or after them: err OK, the old value, one write of the new line, AXI_READ logged, a run of two, and a clean E owner as a control
     - both builds: err DATA on an atomic that was applied
   * - ``stash_stray_data``
     - a stash target that answers its stash snoop with a SnpResp with data and two beats, before and after the awaited owner data, WrData or memory read, for both writes and both StashOnce, and the target's own dirty beats that follow the stash snoop
     - both builds: the target's bytes merged into memory and its CompData, no UNEXPECTED_DAT logged
   * - ``snoop_fields``
     - every snoop kind once (both forwards, SnpInv with acks to the requester and to the home, SnpCleanInv, SnpCleanShared, both stash snoops, victim and walk recalls, forced and wildcard broadcasts) under the field check
     - both builds: SnpCleanInv with the job's ``fwd_id`` and ``fwd_txn_id``
   * - ``stash_reopen_load``
     - a finished stash (WriteUniqueFull with a stash, or StashOnceShared) and a ReadUnique control on fresh lines, a ReadShared of each line waiting behind it, and the response port over 95% busy with other lines. The stash's line must reopen, worst and mean, within twice the control's figure plus N_TRK + 3W + 1 (section Latency, W the recall wakes counted by an event counter), and within 16 cycles on a quiet mesh
     - both builds: up to 6,606 cycles against a bound of 201 (large) and 153 against 85 (small)
   * - ``dom_exit_walk_share``
     - an exit that finds nothing, with no traffic and then beside a saturated request port, each from DomainExit to the fall of ``dom_ack``. The loaded exit may take at most four times the idle one of the same run
     - large build: 25,818 cycles, 5.03 times the idle 5,133. The small build passes (3.14 times) and runs under Verilator in CI
   * - ``evc_outbound_cycle``
     - 128 CLEAR and FREEZE pairs under random traffic with stashes, every port event in every counter, each count against the port log from the CLEAR's cycle to the cycle before the FREEZE
     - both builds: the six outbound events counted a cycle late
   * - ``hot_line_delays``
     - 16 ReadUnique to one line under random snoop answer delays (1 to 7 cycles), FwdData delays (1 to 6) and CompAck delays (1 to 7), at mesh trips of 0 and 4 cycles, unheld and Modified, against the mean single handoff measured under the same delays. It asserts the requirement of 16 single handoffs on the large build, and reports the small build's figures
     - fails on the old and the new RTL alike (known issue)

With the mends every case passes on both builds in the simulator, except ``hot_line_delays`` on the large build, whose figures are in the README's results and known issues.

The cover points of a stash whose target's new entry waits for a retry (``c_stash_entry_retry`` and ``c_stash_live_retry``) were reached only by chance in the random stash runs under Verilator, and after the repairs changed their timing no run reached them. ``stash_entry_retry`` now reaches both on purpose. It fills one set with clean lines, takes every way with slow victim recalls, and sends two WriteUniqueFull with a stash and two StashOnceShared of new lines of the set. Each stash must wait for a retry (counted by the debug unit on the issue lane), be offered to its target, be pulled with E, and read back from another requester.

Equivalence and gate-level simulation
-------------------------------------

Two checks tie the netlists to the RTL that the tests run on. The equivalence checker proves that a netlist computes what its RTL computes, and the gate-level run puts the small build's routed netlist under the top-level testbench. The tools that run each step are listed on the Tools page.

Equivalence
~~~~~~~~~~~

``make equiv-large`` proves the large build (372,436 cells) in pieces. Each of the thirteen units that ``gha_top`` instantiates is synthesized alone with the large build's parameters, as ``make synth-unit`` does, and its netlist is proved against its RTL. A last job synthesizes ``gha_top`` with every unit as a black box and proves the wiring and glue between them (event bits, the queue depth of the snoop fan-out) with the units compared at their pins. ``make equiv-small`` proves the small build's netlist against the small build's RTL. It takes the netlist from ``EQ_SMALL_NETLIST``, which points to the routed netlist of the layout flow, and uses the inner stages of the synthesis run that made it as hints. ``make equiv-large-flat`` proves the whole netlist of ``make synth-large`` in one job, which takes about 40 minutes and 6 GB. The RAM macros are black boxes in every job, compared at their pins.

A job proves that every power-up state of the netlist behaves as some power-up state of the RTL, cycle by cycle at the ports, with ``clk`` as the only clock. Registers need not pair one to one, so synthesis may merge or drop them. An x in the RTL must be matched whatever value it takes (``golden_x: free``). Some units read a FIFO entry past the last one in states that are never reached, or hold a constant x, and for those the tool's rule would let the x take any value. Every job below passed without that allowance. A job passes only when the checker ends with exit code 0. A difference, a run that stays undecided within its budget of 1,200 s, or a refused input fails the target, and the summary lists every job with its result.

The figures below come from ``make equiv-large`` and ``make equiv-small`` with two threads a job, on the RTL of commit 6f5242c, which holds the timing changes of the tracker, the filter and the smaller units. The machine's load average stood between 27 and 35, and the large build's run took 25 minutes with synthesis, so the equivalence targets stay outside CI. The routed netlist comes from the layout flow on the same RTL, and the synthesis netlist it started from is identical to that of ``make synth-small``. The whole large netlist was proved on the earlier RTL of commit 98aed92, by hand with the commands of ``make equiv-large-flat`` and a budget of 3,000 s, before the target was written, and has not been run again since.

==========================  ========  ========  ==========
Netlist                     Cells     Result    Time
==========================  ========  ========  ==========
``gha_ingress``             48,684    proved    88 s
``gha_sf``                  24,810    proved    71 s
``gha_trk``                 164,094   proved    753 s
``gha_dec``                 1,442     proved    5 s
``gha_snp``                 10,661    proved    15 s
``gha_bie``                 11,052    proved    10 s
``gha_bie_walk``            1,875     proved    4 s
``gha_dbuf``                59,944    proved    88 s
``gha_axi``                 15,109    proved    15 s
``gha_egr``                 16,012    proved    17 s
``gha_evc``                 7,234     proved    8 s
``gha_regs``                2,112     proved    6 s
``gha_dbg``                 18,568    proved    22 s
``gha_top``, glue           99        proved    4 s
small, synthesized          137,977   proved    182 s
small, routed               158,299   proved    176 s
large, whole (98aed92)      372,436   proved    2,432 s
==========================  ========  ========  ==========

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls`` runs ``smoke`` and ``random_traffic`` (seed 11, its full 20,000 cycles of traffic) on the small build's netlist in ``GLS_NETLIST``. The netlist is simulated with the ASAP7 RVT cell models of the PDK, with their timing blocks off, and with the project's own models of the RAM macros in ``rtl/lib/models``. Nothing has a start value, so every register and RAM row starts at x in four states. The testbench is compiled with ``GHA_TB_GLS``, which connects the netlist by its port names, holds reset for two rising edges (the shortest the specification allows), and asserts that every control output is known (0 or 1) in every cycle after reset. These outputs are the credit returns of every class, the valid of every outbound class, the AXI valids, ``m_axi_bready`` and ``m_axi_rready``, ``s_apb_pready``, ``irq`` and ``dom_ack``. A register that the design reads before it is reset or loaded turns one of them x and fails the run with the signal and the cycle.

The mesh, cache and memory models, the port checks and the final memory compare run as on the RTL. What reaches into RTL hierarchy is left out, because a flat netlist has none of it. These are the checkers of ``rtl/checkers``, which are bound into RTL modules, the debug unit's checker and the RAM shadow copies of the bind file, and the inclusion check, which reads the shadows (``GHA_TB_NO_SF_SHADOW``). Timing is not simulated.

==========================  ==================  ========  ======  =====================
Netlist                     Test                Cycles    Result  Known control outputs
==========================  ==================  ========  ======  =====================
small, synthesized          ``smoke``           638       pass    every cycle
small, synthesized          ``random_traffic``  20,774    pass    every cycle
small, routed               ``smoke``           638       pass    every cycle
small, routed               ``random_traffic``  20,774    pass    every cycle
==========================  ==================  ========  ======  =====================

Both netlists are those of commit 6f5242c, the routed one from the layout flow. The cycles are those after reset. ``random_traffic`` sends the same 5,934 requests on the netlist as on the RTL, and each run takes under half a minute.

Other cases run on a netlist when they are named in ``GLS_TESTS``. We ran twelve more once on the routed netlist of commit 98aed92 in this way, and all of them passed with every control output known: ``reset_first_cycle``, ``reset_alone``, ``reset_mid_traffic``, ``random_contention``, ``random_recall``, ``dom_exit_traffic``, ``regs_map``, ``err_log_irq``, ``axi_errors``, ``dbg_trace`` (155,430 cycles), ``hot_line`` and ``write_unique_outcomes``. The cases ``ecc_inject_modes`` and ``wi_overrides`` read the inclusion check, so they do not compile against a netlist.
