============
Known Issues
============

.. sectnum::

Features not built
==================

Every feature of sections 1 to 16 of the interface specification is built
and tested at the top level, transparent March and in-field runs (section
16) included. Their closure steps were run on the present RTL: the
fault-detection measurement of transparent sessions, the proofs, the
planted faults, synthesis, layout and the gate-level run. What those runs
do not reach is listed below.

The signature test of section 17 is specified and not built. The package
holds its shared definitions (the ROM port type and constant, configuration
rules 11 to 13 and their cases, the SIGNATURE code and the register
offsets), and no unit uses them yet. The sequencer still refuses algorithm
code 5 as reserved, no controller decodes SIG_EXPECT, SIG_LAST or
SIG_LAST_INFO, the collar, repair chain and fuse unit have no ROM form, the
sweep build ``SNO_CFG_ROM`` does not exist and the reduced build has no ROM
collar. The script rtl/builds/rom_sig.py, the seeded ROM images of
dv/tests/cases and the generated constants of the ROM collars of
``SNO_CFG_ROM`` and ``SNO_CFG_SMALL`` (rtl/builds/sno_top_rom_sig.svh and
rtl/builds/sno_top_small_sig.svh) are in place, checked against sno_misr by
rom_sig_unit and against the images by make lint, and no configuration uses
them yet. No other test of the feature has been written, so rows SR-01 to
SR-05 of the design review are not yet covered.

Failing tests and missed targets
================================

No test of the test list is marked as a known failure. The checks that are
not met are listed below, each with its reason.

=================================== ==========================================================
Item                                Reason
=================================== ==========================================================
Tests left out of coverage          make coverage runs 64 of the 150 tests of the list. The 86
                                    marked nocov in dv/tests.list are left out so that make ci
                                    stays inside two hours on a machine of two cores, where it
                                    took 74 minutes before the tests of the transparent review
                                    were added. Of the 65 tests added with transparent March,
                                    in-field runs and their review, 12 run under coverage, one
                                    or two of each kind, and they reach every line of
                                    sno_seq_transp and sno_sched_period and every branch but
                                    one. The tests of the transparent review, the
                                    fault-detection runs of transparent sessions and
                                    top_ctrl_read_only are left out, for run time and because
                                    they have not been run under Verilator. Aborts between two
                                    pairs are counted by the sequencer unit tests only.
                                    sno_misr counts 31 % of its lines, because its polynomial
                                    table is a function evaluated once per width and only the
                                    unit test runs other widths. Seven tests run on file lists
                                    of their own (the four sweep builds, the reduced build and
                                    the two ports-only builds), and six need testbenches of
                                    their own (fault_detection and its two transparent parts,
                                    collar_unit, collar_unit_rinit and collar_unit_rinit3).
                                    The default top-level build took 28 CPU-minutes in
                                    Verilator. The 23 tests of release 1.0 left out on the
                                    default build reached one line and no bin that the others
                                    do not (sno_ctrl_regs.sv line 208, by top_ring_corrupt).
                                    Code that only the sweep, reduced and ports-only builds
                                    reach is not counted.
make ci on two cores                The make ci time on a machine of two cores was not
                                    measured on the present tree. It was 74 minutes before 24
                                    tests (those of the transparent review, the two
                                    transparent fault-detection runs, top_ring_retry and
                                    top_ctrl_read_only), the sequencer proof and ten mutant
                                    rows were added. Those add about 26 runs of one to ten
                                    minutes, so the two-core time is estimated near 100
                                    minutes, which is inside the limit but not well inside it.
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
RESUME after ABORT_COLLAR           The hub never sends RESUME after ABORT_COLLAR for one
                                    grant, because a quiesce timeout sends ABORT_COLLAR
                                    instead of RESUME. The controller's rule that ignores such
                                    a RESUME is checked by its assertion only. The watchdog
                                    ABORT meeting ABORT_COLLAR is tested
                                    (top_transp_cutoff_crossed).
Ports-only mode                     In ports-only mode the testbench takes ownership as
                                    quiesce request and acknowledge both high, which is wider
                                    than the real window, and takes the applied flag from the
                                    grant, because neither is seen at the ports.
Mutant proofs                       M26 is proved equivalent on the default and max builds
                                    only. In the edge, min and ring builds the changed entry
                                    is never selected, which is argued but not proved. M13 is
                                    proved on the ring node only, and its line is now shared
                                    with the ring master. M35 (the reset value of the MISR) is
                                    waived, because the first read of every pass loads the
                                    MISR without its old state. No proof with the sequencer
                                    was attempted, and the table has no waiver left.
Power-on run time                   A power-on run tests every collar with MATS+, one collar
                                    at a time per controller, so it lasts about 5 times the
                                    largest controller's total depth in clk cycles.
Sequencer proof                     formal seq proves the spacing of origin-relative writes
                                    and that no paired operation carries the origin bit to 34
                                    cycles from reset, on collars of 4 words with MATS+ only
                                    and at most two pairs. It reaches the prediction pass, the
                                    first test-pass writes and the first sweep writes after an
                                    early abort, but not a whole sweep. The controller's
                                    one-cycle forwarding of the operation to the test bus, and
                                    that it keeps own high through a sweep and a PAUSE, are
                                    checked by the top-level tests only.
Transparent fault credit            Stuck-open faults, and state and idempotent couplings
                                    between two cells of one word, are not credited to any
                                    transparent built-in, because they are detected only for
                                    some contents or cell positions (doc/fault_coverage.rst).
                                    The transparent fault plan drew no bridge inside one word.
Random streams of the top-level     Each test task of tb_top is a process of its own, so
tests                               adding a test file changes the random stream that a seed
                                    gives every random test. A scenario that a seed once
                                    reached can be lost, and a new one found, by an unrelated
                                    change.
Cut-off test pass in the sequencer  seq_transp_rand seldom aborts inside the last address of a
unit test                           test pass, so the pass-last mark of a cut-off pass is
                                    checked there by top_transp_cutoff_complete and the
                                    top-level aborts rather than by the unit test.
Transparent start latency           A transparent collar issues its first operation one cycle
                                    later after the collar start than a normal session does,
                                    because the first element of each pass is registered for
                                    timing. The cycle counts keep 13 cycles of the 32 allowed.
Layout estimate                     The layout estimate of make synth moves between +13 ps and
                                    +262 ps from run to run. Its worst path runs through the
                                    origin-relative write data of a collar to its macro port.
                                    The layout of the reduced build, which holds that path,
                                    meets the clock with +912 ps.
Period counters                     Saturation of PERIOD_STARTED and PERIOD_SKIPPED is tested
                                    in the scheduler unit test with forced counters, not at
                                    the top level.
Verilator build time                Before transparent March, a Verilator build of the default
                                    top-level testbench took about 28 CPU-minutes at -O1 and
                                    gave 1.29 million lines of C++. More than half of it is
                                    the test processes, because Verilator inlines every module
                                    task at each call and refuses a task kept whole that reads
                                    module variables. The 64 collars, clients and macro models
                                    are each a module of their own, because each has its own
                                    parameters.
=================================== ==========================================================
