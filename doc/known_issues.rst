============
Known Issues
============

.. sectnum::

Features not built
==================

The features listed below are specified in the interface specification but
are not in this release. Each has its reason.

=================================== ==========================================================
Feature                             State in this release
=================================== ==========================================================
Repair readback                     Not built. FUSE_CTRL bit 1 is ILLEGAL, because the
                                    collars cannot capture their update stage.
Recovery after a chain failure      After CHAIN the table shows the fused spares with
                                    applied clear, and a test run does not apply them. The
                                    integrator must keep clients off those memories or reset
                                    to retry the load.
Diagnosis modes                     Not built. Stop-on-nth-fail, resume, restart-from-address
                                    and the repeat-read filter are refused: a nonzero write to
                                    DIAG_STOP, DIAG_CTRL, RESTART_ELEM or RESTART_ADDR is
                                    ILLEGAL. The intermittent flag of a fail record is zero.
Fault-detection measurement         Not built. The 4,000-fault run, the per-algorithm credit
                                    and the neighbor-bridge coverage with scrambling on and
                                    off have no test yet. The macro model injects stuck-at
                                    and transition faults only.
Repair-analysis measurement         Not built, because BIRA is not built.
Robustness measurement              The ring is tested against corruption, but the combined
                                    run with fuse-copy damage and the 2 ms bound is not.
Coverage, formal and layout targets Not built: make coverage, make formal, make pnr and make
                                    synth do not exist yet.
=================================== ==========================================================

Failing tests
=============

No test in the test list is marked as a known failure.

Weaknesses
==========

The weaknesses listed below were found by reasoning or by a probe and are
not yet fixed.

=================================== ==========================================================
Weakness                            Detail
=================================== ==========================================================
None recorded
=================================== ==========================================================
