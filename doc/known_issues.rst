============
Known Issues
============

.. sectnum::

Features not built
==================

Every feature of the interface specification is built in release 1.0.

Failing tests and missed targets
================================

No test of the test list is marked as a known failure. The checks that are
not met are listed below, each with its reason.

=================================== ==========================================================
Item                                Reason
=================================== ==========================================================
Tests left out of coverage          make coverage runs 52 of the 85 tests of the list. The 33
                                    marked nocov in dv/tests.list are left out so that make ci
                                    stays well inside two hours on a machine of two cores,
                                    where it took 73 minutes with them left out.
                                    Seven of them run on file lists of their own (the four
                                    sweep builds, the reduced build and the two ports-only
                                    builds), and three need testbenches of their own
                                    (fault_detection, collar_unit, collar_unit_rinit). The
                                    default top-level build took 28 CPU-minutes in Verilator,
                                    and the seven other top-level builds are of its kind. The
                                    collar testbench alone gives 635 MB of C++. The other 23
                                    run on the default top-level build. Run once each on the
                                    same build outside CI, 22 of them took about 65 minutes of
                                    run time on a loaded host and reached one line and no bin
                                    that the 52 do not reach (sno_ctrl_regs.sv line 208, by
                                    top_ring_corrupt). top_robustness_1 did not end within 20
                                    minutes under Verilator, and top_robustness_2 took 17.
                                    Code that only the sweep, reduced and ports-only builds
                                    reach is not counted.
Cover point missed                  One bin is missed by the tests of make coverage and listed
                                    with its reason in dv/cov/shortfall.txt. No top-level test
                                    makes a functional request to a collar the test owns
                                    (cg_collar_owner.cp_functional_blocked.blocked). The
                                    collar unit tests do, but they are left out. Lines
                                    (93.3 %) and branches (94.9 %) are above their 90 %
                                    target.
=================================== ==========================================================

Weaknesses
==========

The weaknesses listed below were found by reasoning, by review or by the
tools. None of them gives a wrong verdict, corrupts data or hangs.

=================================== ==========================================================
Weakness                            Detail
=================================== ==========================================================
Layout of the full build            make pnr lays out a reduced build (1 controller of 2
                                    collars) and the hub alone, because the full build is far
                                    past 40,000 cells. No layout has more than one ring node.
BIRA after a restart at the top     top_diag_restart_bira checks ALLOC after a restart against
level                               the model and an uninterrupted run, but BIRA ignores a
                                    stuck-at fail it already holds, so the test would also
                                    pass if a replayed fail reached BIRA twice. seq_diag and
                                    seq_diag_rand check the BIRA input flag of every operation
                                    directly.
Restart point after the stop        ALLOC of a restarted collar is exact only for a restart
                                    point at or before the resume point of the stop. A later
                                    restart point, or one inside a pause element, skips the
                                    fails in between (doc/diagnosis.rst).
Standalone readback of a broken     A readback that finds the chain broken clears every
chain                               REPAIR_HELD bit, although no update stage changed. This is
                                    safe but takes repair_ready_o away from collars that still
                                    hold their entries until a reload or test runs restore
                                    them.
Abort before the collar grant       An ABORTED result of a collar that was never written has
                                    held clear and clears that collar's REPAIR_HELD bit,
                                    although its update stage did not change. The hub cannot
                                    tell it from a failed write-back, so it takes the safe
                                    reading.
RESUME after an abort               The hub never sends RESUME after ABORT_COLLAR, so the
                                    controller's rule that ignores it is checked by its
                                    assertion only, not by a top-level test. The watchdog form
                                    of ABORT meeting ABORT_COLLAR is not tested, only
                                    RUN_ABORT.
Ports-only mode                     In ports-only mode the testbench takes ownership as
                                    quiesce request and acknowledge both high, which is wider
                                    than the real window, and takes the applied flag from the
                                    grant, because neither is seen at the ports.
Mutant proofs                       M26 is proved equivalent on the default and max builds
                                    only. In the edge, min and ring builds the changed entry
                                    is never selected, which is argued but not proved. M13 is
                                    proved on the ring node only, and its line is now shared
                                    with the ring master.
Power-on run time                   A power-on run tests every collar with MATS+, one collar
                                    at a time per controller, so it lasts about 5 times the
                                    largest controller's total depth in clk cycles.
Verilator build time                A Verilator build of the default top-level testbench
                                    takes about 28 CPU-minutes at -O1 and gives 1.29 million
                                    lines of C++. More than half of it is the test processes,
                                    because Verilator inlines every module task at each call
                                    and refuses a task kept whole that reads module variables.
                                    The 64 collars, clients and macro models are each a module
                                    of their own, because each has its own parameters.
=================================== ==========================================================
