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
Coverage in CI                      make coverage is not part of make ci. Each Verilator build
                                    of the top-level testbench takes about 30 CPU-minutes, and
                                    the test list needs eight of them (the default build, four
                                    sweep builds, the reduced build and two ports-only builds)
                                    besides the fault testbench. That is about three CPU-hours
                                    before any test runs, past the two-hour CI limit on a
                                    machine of two cores. The figures of the last make
                                    coverage run are given in the verification plan.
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
Verilator build time                A Verilator build of the top-level testbench takes about
                                    30 CPU-minutes at -O1, mostly in the C++ of the test
                                    tasks, whose hierarchical references into the collar array
                                    are expanded at every call site.
=================================== ==========================================================
