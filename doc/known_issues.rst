============
Known Issues
============

.. sectnum::

Features not built
==================

Every feature of the interface specification is built and tested at the
top level. Transparent March and in-field runs (section 16) were added after
release 1.0, and the closure steps listed below have not been done for them
yet.

=================================== ==========================================================
Step                                State
=================================== ==========================================================
Fault detection in transparent      fault_detection still measures sessions that are not
sessions                            transparent only. The 4,000-fault measurement from random
                                    content, the credit of stuck-at and transition faults to
                                    solid pairs only and MISR aliasing counted as a miss are
                                    not run. In two seeds of
                                    top_transparent_fault_classes no stuck-open fault and one
                                    of two write-destructive faults changed a signature.
Formal proofs                       No proof that an origin-relative write never reaches the
                                    macro before the origin read of its address has landed,
                                    or that no functional request is granted in a transparent
                                    run. The RTL assertions of sno_collar and sno_seq_transp
                                    check the first in every simulation.
Planted faults                      No mutant row is drawn over the new lines. The existing
                                    30 rows were run on the new RTL (24 killed, 5 proved
                                    equivalent, 1 waived).
Layout and gate level               make synth was run on the new RTL. make pnr and make gate
                                    were not, so their figures in doc/timing.rst are for the
                                    RTL before the change.
=================================== ==========================================================

Failing tests and missed targets
================================

No test of the test list is marked as a known failure. The checks that are
not met are listed below, each with its reason.

=================================== ==========================================================
Item                                Reason
=================================== ==========================================================
Tests left out of coverage          make coverage runs 64 of the 126 tests of the list. The 62
                                    marked nocov in dv/tests.list are left out so that make ci
                                    stays well inside two hours on a machine of two cores,
                                    where it took 74 minutes. Of the 41 tests added with
                                    transparent March and in-field runs, 12 run under
                                    coverage, one or two of each kind, and they reach every
                                    line of sno_seq_transp and sno_sched_period and every
                                    branch but one. The other 29, cmp_transp among them, are
                                    left out for run time. Aborts between two pairs are
                                    counted by the sequencer unit tests only, because
                                    top_transparent_abort_pairs is left out. As a result sno_misr counts 31 % of its lines,
                                    because its polynomial table is a function evaluated once
                                    per width and only the unit test runs other widths.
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
Transparent checks looser than the  The scoreboard accepts either readback value when own_gnt
specification                       first rises in the cycle after an ABORT is sent, where the
                                    specification gives readback set. It accepts the sweep of
                                    either element when the first operation not issued
                                    follows a pause element. A PAUSE inside a pause element
                                    is checked by no test.
Cut-off test pass                   No test makes a signature mismatch in a test pass that an
                                    abort cuts off while the rest of the interrupted address
                                    completes it, so the rule that such a pass makes no
                                    record is checked only where the signatures agree.
Origin-relative paired writes       The collar also takes the origin bit on the paired write
                                    of an interaction element, which rule T3 never lets a
                                    transparent form issue. It costs about 5 % of the cells
                                    of a wide collar.
Transparent start latency           A transparent collar issues its first operation one cycle
                                    later after the collar start than a normal session does,
                                    because the first element of each pass is registered for
                                    timing. The cycle counts keep 13 cycles of the 32
                                    allowed.
Layout estimate                     The layout estimate of make synth fell from +407 ps to
                                    +79 ps. Its worst path runs through the origin-relative
                                    write data of a collar to its macro port, and layout has
                                    not been run on this RTL.
Period counters                     Saturation of PERIOD_STARTED and PERIOD_SKIPPED is tested
                                    in the scheduler unit test with forced counters, not at
                                    the top level.
Verilator build time                Before transparent March, a Verilator build of the
                                    default top-level testbench took about 28 CPU-minutes at
                                    -O1 and gave 1.29 million lines of C++. More than half of
                                    it is the test processes, because Verilator inlines every
                                    module task at each call and refuses a task kept whole
                                    that reads module variables.
                                    The 64 collars, clients and macro models are each a module
                                    of their own, because each has its own parameters.
=================================== ==========================================================
