Verification
============

Every unit is checked at the top level by the testbench in ``dv/tb`` and the cases in ``dv/tests/cases``, which run in the simulator on both builds with assertions on (``make test``). The hardest units also have a testbench of their own under ``dv/unit``. This page covers what the simulator cannot measure, which is line and branch coverage, and the cover points of the test plan. The formal proofs are described in the Formal proofs page.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` runs the tests again under Verilator with line and user coverage on. It builds the top-level testbench once a build, with every case in it (each case module is renamed and a small dispatcher runs the case named by ``+test``), and runs each case with its usual seed. It also builds and runs every unit testbench once, with the first seed of ``make test-unit`` and in the same variants (the register unit in its small, large and narrow-counter builds, the tracker in its small, large and recall runs). The case ``random_init`` runs with every variable of the model started from a random value, because Verilator cannot limit this to the design as the simulator does. The data files are merged with ``verilator_coverage`` by build and over all runs, and ``dv/coverage/report.py`` prints a table of lines and branches for every module, the totals and the cover points.

Only ``rtl/core`` and ``rtl/lib`` are measured. A point of a module that has several instances or parameter sets counts once and is covered when any of them reaches it. Verilator counts a line point for every block of statements, which includes each arm of an ``if`` or ``case``, and a branch point for each outcome of a ``?:`` and of an ``if`` that has no ``else``. Continuous assignments without a condition have no point.

The target fails when the total of lines or of branches over all runs is below 90%, when a cover point is never hit, when a run leaves no data, or when a run fails and is not listed as a known issue. A run that stops on an assertion writes no coverage data, so a known failing case adds nothing to the figures. The points that were never reached are listed in ``$(BUILD_DIR)/coverage/uncovered.txt`` with file and line.

Exclusions
~~~~~~~~~~

All exclusions are in ``dv/coverage/exclusions.vlt``, a Verilator configuration file that is passed to every coverage build, and each one has its reason written above it. The testbenches, the bound checkers and the simulation models of the RAM macros are left out because they are not part of the design.

Cover points
~~~~~~~~~~~~

The cover points are in ``dv/coverage/gha_cover.sv``, which is bound into ``gha_top`` only in the coverage builds. Verilator's ``get_coverage()`` returns 0, so the report reads every bin from the merged data file.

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

Only part of the target has been run. Its first full run was started on a machine whose 8 cores were shared with many other jobs (load average between 100 and 290). The small top-level testbench finished building after about 80 minutes and its 26 cases then ran in 21 s. The large testbench and the unit testbenches had not finished building, so the figures below are the small build at the top level alone, taken before the latest cases and RTL changes were merged, and they are not the target's total.

=================  ==================  ==================
Small build        Lines               Branches
=================  ==================  ==================
top-level cases    266 of 297 (89.6%)  650 of 692 (93.9%)
=================  ==================  ==================

The modules below 90% in that run were ``gha_regs`` (60.0% of lines, 83.3% of branches), ``gha_secded_enc`` and ``gha_secded_dec`` (no point reached, because no top-level case injects a single-bit filter error), ``gha_sf_victim`` (87.5% of branches), ``gha_trk_alloc`` (85.0% of branches) and ``gha_trk_chain`` (87.0% of branches). The register unit and the SECDED library are exercised by their own unit testbenches, which were not in this run. Two cases failed under Verilator. ``random_recall`` stopped on the tracker chain checker (``a_one_head``, a known issue), and ``throughput_full_sf`` stopped on the testbench watchdog at cycle 89,315 with no request completed for 20,000 cycles, although it passes in the simulator. Of the cover points, the corrected ECC error event was never reached.

Run time
--------

Building the top-level testbench of one build takes most of the time. Without coverage, on the same shared machine, it took 98 s with 8 compile jobs and 204 s with one, almost all of it in the C++ compiler. The outer make of ``make coverage`` hands its job slots (``COV_JOBS``, the number of cores) to the compiler runs of every build, so the two top-level builds and the fifteen unit builds share them. The runs themselves are short, because Verilator runs the smoke case in well under a second.
