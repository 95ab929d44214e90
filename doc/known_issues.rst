============
Known Issues
============

.. sectnum::

Features not built
==================

The features listed below are specified but not in this release, each with
its reason.

=================================== ==========================================================
Feature                             State
=================================== ==========================================================
Repair readback                     Not built. FUSE_CTRL bit 1 is ILLEGAL, because the
                                    collars cannot capture their update stage.
Recovery after a chain failure      After CHAIN the table shows the fused spares with applied
                                    clear, and a test run does not apply them. The integrator
                                    must keep clients off those memories or reset to retry the
                                    load.
BIRA after a restart                After restart-from-address the replayed fails reach BIRA a
                                    second time, so the ALLOC registers of a diagnostic collar
                                    are for information only. Diagnostic results never reach
                                    the repair table.
=================================== ==========================================================

Failing tests and missed targets
================================

The tests of the test list marked as known failures, and the targets that
are not met, are listed below. Each stays in and does not fail CI.

=================================== ==========================================================
Item                                Reason
=================================== ==========================================================
Coverage cover points               make coverage took 67 minutes and merged 51 of the 58
                                    tests: lines 92.8%, branches 94.0%. Five long top-level
                                    tests timed out under Verilator without C++
                                    optimization, ram_unit did not build with coverage, and
                                    net_master_rand fails under Verilator's random start of
                                    the testbench itself. 36 of 189 cover points were missed.
                                    Several of them (sideband GRANT, DENY and PAUSE seen by a
                                    controller) are events every top-level test produces, so
                                    the sampling of those cover modules is suspect. Coverage
                                    is not part of CI because of its run time.
Layout of the full build            make pnr lays out a reduced build (1 controller of 2
                                    collars) and the hub alone, because the full build is far
                                    past 40,000 cells. No layout has more than one ring node.
Gate-level top-level test           The netlist passes its own gate-level test (make gate),
                                    not a test of the top-level testbench, which reads nets
                                    inside sno_top that synthesis flattens.
=================================== ==========================================================

Weaknesses
==========

The weaknesses listed below were found by reasoning, by a probe or by the
tools, and are not yet fixed.

=================================== ==========================================================
Weakness                            Detail
=================================== ==========================================================
Fault-detection placement           The faults of the measurement are placed as each
                                    controller reaches them, so a change of timing changes
                                    which faults are drawn at a given seed.
Power-on run time                   A power-on run tests every collar with MATS+, one collar
                                    at a time per controller, so it lasts about 5 × the
                                    largest controller's total depth in clk cycles.
Verilator builds                    The top-level testbench takes over ten minutes to build in
                                    Verilator, which is why coverage has not completed.
=================================== ==========================================================
