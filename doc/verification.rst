Verification
============

Every unit is checked at the top level by the testbench in ``dv/tb`` and the cases in ``dv/tests/cases``, which run in the simulator on both builds with assertions on (``make test``). The hardest units also have a testbench of their own under ``dv/unit``. This page covers what the simulator cannot measure, which is line and branch coverage, and the cover points of the test plan. The formal proofs are described in the Formal proofs page.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` runs the tests again under Verilator with line and user coverage on. It builds the top-level testbench once a build with every case in it, and runs each case with its usual seed. Each case module is renamed, and a small dispatcher starts the case named by ``+test``. Every case is started from an ``initial`` block of its own, because Verilator inlines each task into the process that calls it. A single process that called every case gave one C++ function of 375,000 lines, and the first build of the small testbench took about 80 minutes on a heavily loaded machine. A case that needs testbench defines of its own gets a binary of its own (``dbg_non_intrusion``, which is built with the second home). The C++ of every coverage build is compiled at ``-O0``, which roughly halves the compile time at the cost of slower runs (see Run time).

Every unit testbench is built and run once, with the first seed of ``make test-unit`` and in the same variants (the register unit in its small, large and narrow-counter builds, the tracker in its small, large and recall runs). The recall run uses the binary of the small tracker run, since both are built from the same sources. The case ``random_init`` runs with every variable of the model started from a random value, because Verilator cannot limit this to the design as the simulator does. The data files are merged with ``verilator_coverage`` by build and over all runs, and ``dv/coverage/report.py`` prints a table of lines and branches for every module, the totals and the cover points.

Only ``rtl/core`` and ``rtl/lib`` are measured. A point of a module that has several instances or parameter sets counts once and is covered when any of them reaches it. Verilator counts a line point for every block of statements, which includes each arm of an ``if`` or ``case``, and a branch point for each outcome of a ``?:`` and of an ``if`` that has no ``else``. Continuous assignments without a condition have no point.

A top-level run passes when the binary exits with status 0 after ``TEST PASSED`` and has printed no error. A unit run passes when it exits with status 0, prints its own pass line (``1 passed, 0 failed`` or ``TEST PASSED``) and prints no error. Only passing runs count towards the figures. The report fails in any of these cases:

- A run fails and is not listed as a known issue in ``dv/known_issues.txt``.
- An expected run has no result, or a passing run left no data.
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

The figures below are from one full run of ``make coverage`` (eight jobs) on a fresh build folder. Every case of both builds and every unit run passed, and the report passed with all 48 cover points hit. The cover points of the second home in the ``dbg_non_intrusion`` binary count together with those of the first, as for any module with several instances.

======================  ====================  ====================
Runs                    Lines                 Branches
======================  ====================  ====================
large build, top level  424 of 428 (99.1%)    929 of 938 (99.0%)
small build, top level  427 of 430 (99.3%)    934 of 942 (99.2%)
unit testbenches        265 of 269 (98.5%)    649 of 656 (98.9%)
all runs                427 of 430 (99.3%)    939 of 942 (99.7%)
======================  ====================  ====================

Over all runs, every module but one is at 90% or more of lines and of branches. ``gha_trk_queue`` has 9 of 11 lines, because no instance pushes on both of its ports in one cycle (the handoff queue ties its second push to 0). The other points that no run reaches are the recovery arm of the data buffer's merge state machine (encoding 3 is never entered), a trigger branch that clears a counter while it saturates, and one branch each in ``gha_bie_walk`` and ``gha_trk_retire``.

Run time
--------

Building the top-level testbenches takes most of the time. The full run above took 22 minutes (1,348 s) on the 8-core machine, beside one proof run and with the machine otherwise nearly idle at its end. An earlier full run took 36 minutes (2,184 s) with the one-minute load average between 7 and 34 (median 15), and its parts were as follows.

==================================  ==========================================================
Step                                Time
==================================  ==========================================================
top-level build, large              902 s (C++ compile 716 s), four builds side by side
top-level build, small              588 s (C++ compile 474 s)
``dbg_non_intrusion`` builds        830 s large, 380 s small
unit builds                         80 to 200 s each, the tracker 515 s and 530 s
top-level runs                      1,365 s of CPU time for the large build, 249 s for the small
unit runs                           36 s of CPU time in all
==================================  ==========================================================

The longest runs are ``throughput_full_sf`` (209 s of CPU time) and ``dbg_trace`` (193 s) in the large build. The C++ is compiled at ``-O0``, so these runs are slower than they would be at ``-Os``. In exchange a sample file of the small testbench compiled in 8.5 s of CPU time instead of 16.1 s. The tracker unit testbench also gives one C++ function of 284,000 lines, because its cycle task is inlined at every call.
