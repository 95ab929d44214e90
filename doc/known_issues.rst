============
Known Issues
============

.. sectnum::

Features not built
==================

Every feature of sections 1 to 18 of the interface specification is built
and tested at the top level, transparent March and in-field runs (section
16), the ROM and register-file signature test (section 17) and the CAM
match-line test (section 18) included. Their closure steps were run on the
present RTL: the fault-detection measurements, the cover points, the
proofs, the planted faults, synthesis of the default, ROM, CAM, edge and
max builds, layout of the reduced build with its ROM and CAM collars and of the hub,
and the gate-level run. What those runs do not reach is listed below.
Neighborhood-pattern-sensitive algorithms and shared-bus collars are not
built.

Failing tests and missed targets
================================

No test of the test list is marked as a known failure. The checks
that are not met are listed below, each with its reason.

=================================== ==========================================================
Item                                Reason
=================================== ==========================================================
Tests left out of coverage          make coverage runs 64 of the 232 tests of the list under
                                    Verilator, which count 91.7 % of lines and 94.6 % of
                                    branches. The 168 marked nocov in dv/tests.list run once
                                    each in the simulator (make test-rest), for the reasons
                                    below. Code that only they reach is not counted.

                                    Of the 44 tests of the signature test, the unit tests of
                                    the sequencer, comparator, controller registers and fuse
                                    unit on the ROM builds are covered, with ctrl_rom_sessions
                                    (the ROM configuration behind the APB bench),
                                    top_rom_small_client (the reduced build) and
                                    top_sig_pair_word (the default build). Together they
                                    hit all 29 cover points of signature passes, and
                                    ctrl_rom_sessions alone reaches the refused SIGNATURE
                                    sessions and the stop on a ROM collar. The others are
                                    nocov for the reasons below.

                                    - 14 of the 15 top_sig tests of the default build, whose
                                      tests cost several times more under Verilator. In a
                                      trial on the covered build, top_sig_pair_word alone
                                      reached a branch that no covered test reaches (the
                                      refusal of a pair word in sno_ctrl_regs), so it runs
                                      under coverage, and the 13 others reached nothing of
                                      their own. top_sig_fifo_fill was not measured.
                                    - The 11 top_rom tests of the ROM sweep build, which has
                                      no Verilator build under coverage. ctrl_rom_sessions
                                      runs sessions of the same configuration.
                                    - top_rom_small_model reaches nothing beyond
                                      top_rom_small_client on the same build (measured).
                                    - collar_rom and collar_rom_rinit, whose Verilator build
                                      took 413 CPU seconds. Their one signature line, the
                                      functional read of a ROM collar, is also reached by
                                      top_rom_small_client. Their other 13 lines and 16
                                      branches are generic collar code, not measured
                                      against the covered tests.
                                    - fuse_small_1 reaches nothing beyond the covered fuse
                                      tests (measured).
                                    - 15 of the 19 top_cam tests of the CAM sweep build,
                                      collar_cam, collar_cam_rinit, fuse_cam_1 and
                                      fuse_cam_2. In a trial with every CAM test but
                                      collar_cam_rinit and fuse_cam_2 under coverage, only
                                      top_cam_abort and top_cam_watchdog reached a point of
                                      their own, and the 17 tests now left out together
                                      reached nothing beyond top_cam_diag_stop,
                                      top_cam_abort, top_cam_abort_collar, top_cam_watchdog
                                      and the other covered tests. Those four run under
                                      coverage because the stop, RESUME and abort cover
                                      points of a CAM collar are reached only by the
                                      controller of a top-level CAM build. Their build took
                                      119 s on four cores and the four tests 30 s.
                                      collar_cam_rinit and fuse_cam_2 repeat collar_cam and
                                      fuse_cam_1 from random state and were not measured.
                                    - The three ROM measurements of dv/fault, on a build of
                                      their own.

                                    Seventeen run on builds of their own: the four sweep builds,
                                    the reduced build, the two ports-only builds and the ring
                                    build of fault_detection and its eight transparent parts.
                                    Five need testbenches that make coverage does not build:
                                    collar_unit, collar_unit_rinit and collar_unit_rinit3,
                                    whose testbench holds every collar form of the sweep (its
                                    verilation alone ran for more than ten minutes), and
                                    cmp_transp and cmp_transp_rinit, which would need a
                                    further build for two tests. tb_model_check checks the
                                    reference model and reaches no line of rtl/.

                                    Fourteen top-level tests ran under make coverage and
                                    reached no line, branch or bin that the 49 tests then
                                    covered miss: top_period_skips, top_diag_stop_rand,
                                    top_reload_keeps_held, top_transparent_dual_port,
                                    top_abort_after_repair, top_transparent_abort_run,
                                    top_transp_programs, top_abort_before_own,
                                    top_readback_clean, top_overflow, top_abort_cross,
                                    top_quiesce_timeout_rerun, top_apb_mats and
                                    top_held_abort_before_grant.

                                    Six unit tests ran under make coverage and together
                                    reached no line, branch or bin that the other covered
                                    tests miss (make cov-unique): fuse_unit_2, fuse_unit_3,
                                    seq_all_rand, seq_user, seq_builtin and seq_transp_rand.
                                    They took 138 s of CPU time there and take 36 s in the
                                    simulator.

                                    The other 71 top-level tests of the default build run in
                                    the simulator only, because a top-level test runs 2 to 11
                                    times longer under Verilator with coverage than in the
                                    simulator (top_abort_cross 62 s against 7 s,
                                    top_sideband_cross 608 s against 65 s, on the same shared
                                    machine), and make ci must stay inside its time. In a
                                    trial run with the unit tests and 20 top-level tests,
                                    top_bira_mats, top_diag_repeat, top_diag_restart_bira,
                                    top_jtag_mats, top_last_addr_1536 and top_march_geometries
                                    each reached nothing that the others missed, and
                                    top_resets and top_ring_retry each added at most 0.1
                                    points of lines, 0.2 of branches and one bin. The rest
                                    were not run under coverage.
make ci on two cores                The aim is 30 minutes on a machine of two cores, the limit
                                    60 minutes and 110 CPU minutes. .ci/run on a clean clone
                                    with an empty HOME, confined to two cores (taskset) with
                                    nothing else running, took 7,688 s (128 minutes) and
                                    15,275 CPU seconds (255 minutes) and passed 232 of 232
                                    tests, so the limit and the aim are missed, and the run is
                                    also past the two hours in which a CI run must end. The
                                    stages took 117 s (lint), 7 s (elab), 502 s (formal), 1 s
                                    (access-openocd), 2,639 s (coverage), 3,989 s (test-rest)
                                    and 425 s (mutants). The same tree took 3,001 s on eight
                                    cores of the same machine. The machine was slower on that
                                    day: the trees measured before, which differ from it only
                                    in one top-level test, one RTL comment and the documents,
                                    took 4,415 s on two cores and 1,205 s on eight, and make
                                    lint and make formal, whose inputs differ by that comment
                                    alone, took 117 s and 502 s against 86 s and 310 s on two
                                    cores. The difference was not divided further.
done_o at 4/2 with F = 16           The redundancy analysis datasheet gives done_o at most
                                    28 cycles after finish_i at 4 spare rows, 2 spare
                                    columns and a list of 16 entries. A list longer than 8
                                    entries reads its slot pairs one cycle late to meet the
                                    clock, and its cascade waits that cycle when the list
                                    was written just before it, so the bound from the step
                                    counts is 29. It applies to the edge and max builds.
                                    Taking the pairs from the update stage instead, as the
                                    shorter lists do, was last tried before the match stage
                                    counted the list entries, and missed 3.0 ns in the max
                                    build by 146.4 ps at best (make synth). It has not been
                                    tried on the present RTL. The most seen in bira_unit is
                                    21 cycles, so its check of 28 passes.
=================================== ==========================================================

Weaknesses
==========

The weaknesses listed below were found by reasoning, by review or by the
tools. Apart from the TAP result at a core reset edge, which is described
in its row, none of them gives a wrong verdict, corrupts data or hangs.

=================================== ==========================================================
Weakness                            Detail
=================================== ==========================================================
Layout of the full build            make pnr lays out a reduced build (1 controller of 4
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
                                    M46 is proved on the ROM build only. M50 is proved on the
                                    SIG_EXPECT table alone in seven builds. In the reduced
                                    build the four-entry table would take index 4 as entry 0,
                                    so that build is proved behind the register layer, with
                                    the other blocks of the controller as black boxes. M07
                                    (the reset value of next_entry_q in the sequencer) is
                                    proved on controller 0 of the default build, with abort
                                    held low in the cycle of a collar start. That the
                                    controller never raises the two together is the
                                    assertion start_without_abort of sno_ctrl_run.sv, checked
                                    in every simulation of a controller and not proved. M54
                                    (the reset value of the
                                    CAM-ML step counter) is proved on controller 1 of the CAM
                                    build.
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
Cut-off test pass in the sequencer  seq_transp_rand seldom aborts inside the last address of a
unit test                           test pass, so the pass-last mark of a cut-off pass is
                                    checked there by top_transp_cutoff_complete and the
                                    top-level aborts rather than by the unit test.
Transparent start latency           A transparent collar issues its first operation one cycle
                                    later after the collar start than a normal session does,
                                    because the first element of each pass is registered for
                                    timing. The cycle counts keep 13 cycles of the 32 allowed.
Layout estimate                     The layout estimate of make synth moved between +13 ps and
                                    +262 ps from run to run in release 1.2, gave +7 ps on the
                                    default build of release 1.3 and gives +151 ps on the
                                    present RTL, whose collar ports no longer carry the
                                    constant CAM bits. Its worst path runs from the request
                                    register of a collar to its macro port. The layout of the
                                    reduced build, which holds that path, meets the clock
                                    with +950.4 ps (make pnr).
RAM fields on ROM collar ports      A ROM collar takes the RAM port structs, so its macro and
                                    functional ports carry write data, bit-write enables,
                                    port b and the redundancy pins, which it holds at zero.
                                    That is 808 constant output bits of sno_top per ROM
                                    collar (663 of the macro request, 145 of the functional
                                    response). Synthesis drives each constant output bit
                                    through a buffer of its own, so the three ROM collars of
                                    the ROM sweep build carry about 2,400 such buffers, a
                                    count from the port widths that was not measured on its
                                    own. The default build has no ROM collar.
CAM port group by macro             A port array cannot have zero elements, so the CAM port
                                    group of sno_top is declared only when the build defines
                                    SNO_CAM_PORTS. Elaboration stops when the macro and the
                                    configuration disagree, so a build cannot lose its CAM
                                    ports without notice, but the file list of every build
                                    with CAM collars must define the macro.
Period counters                     Saturation of PERIOD_STARTED and PERIOD_SKIPPED is tested
                                    in the scheduler unit test with forced counters, not at
                                    the top level.
Verilator run time                  Under Verilator with coverage a top-level test of the
                                    default build runs 650 to 700 clk cycles per second, so
                                    the 15,000-cycle fuse load before each test takes about
                                    20 s. Verilator evaluates all 64 collars in every cycle. A
                                    profile of top_apb_mats found the time spread over their
                                    sequential blocks, the largest of which hold the per-bit
                                    loops of the background generators. The simulator
                                    evaluates only what changes and is several times faster
                                    on these tests.
TAP result at a core reset edge     A core reset clears the acknowledge synchronizer of the
                                    TAP and the response behind it asynchronously. When it
                                    asserts within the setup window of the tck edge at which
                                    the TAP takes an acknowledge, the result register can
                                    load part of the response and part of the reset value,
                                    so one access can report OK with some read data bits
                                    zero. Simulation cannot show this race, and no test
                                    makes it. Loading the result one tck edge after the
                                    acknowledge, from core registers that the reset leaves
                                    alone, would remove it.
ALLOC of a DENIED result            ALLOC[k] of a DENIED result holds the entry of the last
                                    grant the controller took since core reset, which can
                                    belong to another collar (section 6.5 of the interface
                                    specification states it).
Planted fault M21                   M21 changes the sum of spare rows left in sno_bira. The
                                    final search now reads the registered count, so the sum
                                    feeds only the assertion that compares the two
                                    (spares_left_registered), and bira_unit kills M21 through
                                    that assertion.
Stuck cells of                      top_transparent_fault_overflow places its two stuck cells
top_transparent_fault_overflow      in one word. Two stuck cells in different words can cancel
                                    in the MISR, and the test checks that every pair
                                    mismatches exactly when a stuck IO falls inside its flip
                                    mask, which aliasing would break.
Reset of the ROM fault bench        In a random start state the reset synchronizer of the clk
                                    domain can start asserted. Its output then never falls, so
                                    in simulation the asynchronous resets below it act only at
                                    the first clock edge (1.5 ns), where the registers still
                                    hold their start state. The range assertions of the RAM
                                    wrapper saw these values as indexes past the depth of
                                    SIG_EXPECT, and then of the hub repair table and the fuse
                                    shadow (seeds 2, 3 and 6 of tb_rom_fault). The three
                                    tables now drop a write and read entry 0 at such an index,
                                    and seeds 2 to 9 run clean. Any other assertion without a
                                    reset qualifier can still see the start state at that
                                    edge.
SIG_EXPECT write at START           top_sig_expect_start and top_sig_expect_done find the
                                    cycle in which a write is taken from the ring, because
                                    the register interface is not seen at the ports. They
                                    bound it between the end of the request and the start of
                                    the response, and the rule of section 17.4 is checked at
                                    both ends of that window. The assertion that keeps the
                                    table still while the controller runs was one cycle too
                                    strict for a write decoded in the cycle in which START is
                                    taken, which the rule executes. The write lands in the
                                    first running cycle, before any pass reads the entry, and
                                    the assertion now allows it.
Function calls in wait              Verilator 5.052 evaluates a function call inside a wait
conditions                          condition once, before the wait, and never again.
                                    top_sig_fifo_fill waited on the scoreboard's record count
                                    that way, so under Verilator it went on only at its time
                                    limit, after the FIFO had filled, and failed its own
                                    check (FIFO_COUNT 29 and OVERFLOW_COUNT 6 against 32 and
                                    3). It now polls the count at each falling clock edge and
                                    gives the specified counts in both simulators. No other
                                    wait condition of the testbench calls a function.
Fault measurements                  fault_detection and its eight transparent parts spend
                                    almost all of their time simulating the design. On the
                                    ring build a clk cycle costs about 25 us of CPU time, and
                                    the parts run 52 million cycles, with every controller
                                    busy for over 99 % of each part. The ring build has one
                                    collar per controller, and the eight controllers already
                                    test eight faults side by side, so a part cannot run
                                    more at once. fault_detection tests up to 12 faults in a
                                    session and is bound by the register accesses of its one
                                    APB port. Changes to the fault bench that skip idle work
                                    saved no time that could be told from the load of the
                                    machine, and were not kept.
Two-port tables in the testbench    The functional client writes on port a only, so a table of
                                    a two-port collar is loaded into the macro model directly
                                    (top_sig_not_valid) rather than through the functional
                                    port.
CAM proofs                          The CAM proofs run at 16 to 20 entries and 8 or 9 bits.
                                    That the invalidate sweep ends before the ABORTED RESULT
                                    is proved for the sequencer up to its done output. The
                                    controller's part, that the RESULT follows the whole
                                    sweep, is an assertion of sno_ctrl checked by the
                                    top_cam abort tests only. The sequencer's bound checker
                                    (sva_seq.sv) runs in the sequencer unit tests, not in the
                                    top-level tests. The proof of the sweep covers its entry
                                    order and valid bit, and its all-zero word is checked in
                                    simulation only.
Second abort in the sweep           The hub passes no second RUN_ABORT or watchdog ABORT to a
                                    controller that is already aborting, so the rule that the
                                    invalidate sweep ignores a second abort is reached at the
                                    top level only for a RUN_ABORT after an ABORT_COLLAR.
                                    seq_cam_abort checks hold, restart and a second abort
                                    during the sweep at the unit. PAUSE and RESUME are
                                    checked at the top level, where top_cam_abort and
                                    top_cam_watchdog require both messages to reach the
                                    controller inside the 48- and 128-entry sweeps.
Search-line bridges in the split    CAM-ML catches every AND and OR bridge of adjacent search
layout                              lines in the interleaved layout of the macro, which the
                                    fault measurement uses. The CAM core model also offers a
                                    split layout (all true lines, then all complement lines).
                                    There, at an odd width, the AND bridge of true line w − 1
                                    and complement line 0 escapes, because both alternating
                                    words hold the same value in their first and last bits
                                    (cam_model_check expects this one escape, and
                                    doc/fault_coverage.rst says so).
=================================== ==========================================================
