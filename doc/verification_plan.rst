..
   ===========================================================================
   verification_plan.rst : tests, proofs, cover points and targets
   ===========================================================================

=================
Verification Plan
=================

.. sectnum::

Design
======

Sinoite-MBIST is verified against the interface specification
(doc/interface.rst) and the datasheets it refers to. Every testbench is
self-checking. It carries its own reference model or an independent
implementation written from the specification, and compares every result
with it. The units with the most state (network, scheduler, redundancy
analysis, register access, sequencer, fuse controller, comparator, collar
and RAM wrapper) have unit testbenches. The top-level testbench drives
sno_top through its JTAG and APB ports, with behavioural macro models that
carry physical faults, functional clients and a scoreboard that follows
every operation on the macro port of each watched collar.

sno_top numbers the ports of RAM and ROM collars and of CAM collars by slot,
each kind apart. The top-level testbench counts the slots from the
configuration with its own code and maps the ports onto one view per collar
that holds the pins of both kinds, so the models, clients and scoreboard
see every collar alike. The pins of the other kind stay at zero in the view,
so the former checks that those pins are idle are now kept by the port
lists themselves. Outside the cycle of valid read data, and above the
width, the macro models drive words that are drawn anew at every clock
edge from the seed of the run, with a word of its own for port b, and the
same words fill the search outputs of a CAM model outside their valid cycle
and its match lines above the entries. A collar or comparator that took
read data one cycle early or late therefore sees data that differs from the
read.

Simulation is backed by formal proofs of eight units (doc/formal.rst) and by
Murphi models of the ring and sideband protocols (doc/models.rst). The
proofs hold the invariants that random simulation reaches least often, and
the models fix the ordering and replay rules that the RTL follows.

The tests that count are the lines of ``dv/tests.list``. ``make test`` runs
them under the simulator and fails on any test that fails and carries no
xfail mark. No line of the list carries an xfail mark. The status of each
test is the one reported by the last ``make test`` run, and this plan does
not repeat it. A testbench or test task with no line in the list verifies
nothing in this plan.

Tests
=====

Each test has a fixed seed. A start of X means that the design starts
from X. A module name means that every instance of that module, and all
below it, starts from random values drawn from the seed. The tests are
listed below by testbench.

tb_net
------

tb_net runs three rings side by side, with 0, 1 and 3 repeater stages on
every link, against a scoreboard.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
net_seed1                  1    X              Every status, one fault on every header, payload, CRC and framing bit,
                                               bursts of 1 to 16 bits, LINK, stale flits, node and core resets,
                                               refused resends, lost first sends and the node-down limit
net_seed2                  2    X              The same tests at a second seed
net_node_rand              4    sno_net_node   The same tests with every node starting from random state
net_master_rand            5    sno_net_master The same tests with the master starting from random state
========================== ==== ============== ======================================================================

tb_sched
--------

tb_sched holds the scheduler, the hub registers and the repair table, with
stub controllers, functional clients that acknowledge after a set delay or
never, and sva_sched.sv bound.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
sched_unit_1               1    sno_sched      Power-on run, arrival order, oversized collar, quiesce timeout, pause
                                               and resume, RUN_ABORT in every admission state, watchdog, BUSY rules
                                               and random runs. RUN_DONE is checked against a model of the runs,
                                               also when RUN_START or a period starts a finished member again in
                                               the cycle of the last DONE of its run, which the random runs must hit.
sched_unit_2               2    sno_sched      The same scenarios with 40 random runs (+rounds=40)
========================== ==== ============== ======================================================================

Both scheduler tests also run the period timer: starts on the mask, every
skip rule, an expiry meeting a RUN_START write, a PERIOD write in mid-count
and counter saturation.

tb_bira
-------

tb_bira runs 17 builds of the redundancy analysis against an exhaustive
allocator, with sva_bira.sv bound: every spare count from 0 rows and 0
columns to 4 rows and 2 columns with its fail list at the 2RC bound, the
directed build of the default spares, and a 4/2 build with a short list of
6 entries that must report OVERFLOWED. All but the short-list build make up
the measured set. The builds at 2/1 with F = 4 and at 4/2 with F = 16 also
check every map against the done_o bound of the BIRA datasheet, 7 and 28
cycles after the edge that takes finish_i.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
bira_unit                  1    X              Directed cases (stuck bit in an applied spare, crossing spare, the
                                               must-repair map of the design review with finish right after its
                                               last list write) and 2,000 random fail maps
bira_unit_rand             5    sno_bira       The same cases from random state
bira_unit_maps17           17   sno_bira       A second set of random maps (+bira_seed=17)
========================== ==== ============== ======================================================================

tb_seq
------

tb_seq drives the sequencer, the address generator and the background
expander, and checks every operation and every idle cycle against the March
reference.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
seq_bg                     1    X              Background expander for every background, intra-word pattern and
                                               mirrored half
seq_loader                 2    X              Element word legality and every PROG_COMMIT reject reason
seq_builtin                3    X              MATS+, March C- and March SS on several geometries, the 1,536-word
                                               collar in every order and its direction change at index 1,535
seq_pairs                  4    X              Pair lists with every background, intra-word k, both orders and main
                                               port B on every port type
seq_user                   5    X              User programs with repeat, pause and port interaction on SP, 2P and DP
                                               collars
seq_hold                   6    X              Hold in the middle of elements, pauses and repeats
seq_abort                  7    X              Abort in the middle of a run, then a clean run
seq_diag                   8    X              Repeat reads, stop at a group boundary and restart from a position
seq_diag_rand              9    sno_seq        The diagnosis tests from random state
seq_all_rand               11   sno_seq        Every tb_seq test in one run from random state
seq_transp                 12   X              Transparent passes of MATS+, March C-, March SS and user programs at
                                               RL 1, 2 and 3 against a model of the transform: every operation,
                                               flip, origin mark and spacing idle, T1 to T6, zero-mask pairs, aborts
                                               in up, down and pause elements with the split-polarity sweep
seq_transp_rand            13   sno_seq        Random transparent sessions and aborts from random state
========================== ==== ============== ======================================================================

tb_access
---------

tb_access drives the register access unit through its TAP and APB ports
against a model of the core.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
access_all                 1    X              IDCODE, BYPASS, TAP and APB round trips, PSTRB, PENDING and OVERRUN
                                               (also when the access ends during the shift), locks and lock rejects,
                                               TAP and APB contention, trst and core reset in mid access, short core
                                               resets swept across a TAP access, an access in the first cycle after
                                               reset
access_rand_init           7    sno_access     The same tests from random state
========================== ==== ============== ======================================================================

tb_fuse
-------

tb_fuse holds the fuse controller with its registers, the repair table, a
chain of repair registers and an OTP model.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
fuse_unit_1                1    X              Power-up load (empty, records, superseded, one bad copy, both bad,
                                               copies differ, blank copy A, chain faults), program and verify, OTP
                                               full, random damage and load time, readback (pass, stuck at 0 and 1,
                                               broken link, flipped update bits), reload, held bits and FUSE_STATUS
                                               after reset
fuse_unit_2                2    sno_fuse       The same tests from random state
fuse_unit_3                3    sno_fuse       The same tests from random state at another seed
========================== ==== ============== ======================================================================

tb_collar
---------

tb_collar runs ten collars of the default build and 36 collars that cover
every port type at RL 1, 2 and 3 and widths 8, 9, 72 and 144, mirrored and
plain, with sva_collar.sv bound. It checks test write enables against the
write-mask pattern, the repair capture and an all-zero response from a
collar that is not named.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
collar_unit                1    X              Functional and test traffic on every port type, drain before own_gnt,
                                               no test operation before the grant, release, repair register load and
                                               chain, the origin register of every port type at RL 1 to 3 with solid
                                               and intra-word flips and the write one cycle early
collar_unit_rinit          5    sno_collar     The same tests from random state
collar_unit_rinit3         3    sno_collar     The same tests from random state at another seed
========================== ==== ============== ======================================================================

tb_collar_rom runs the same bench on a build of one controller that holds
four ROM collars (RL 1 to 3, widths 8, 9, 72 and 144) and one single-port
collar. The macro model of a ROM collar holds the first words of the image
dv/tests/cases/rom_collar_unit.hex, cut to its width, reports any write,
bit-write enable, port b use or redundancy pin, and ignores writes. The
bench sends a ROM collar reads only. Its tests are listed below.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
collar_rom                 1    X              Test reads of every ROM at its RL against the image, functional reads
                                               on port a under the bypass with drain before own_gnt, every functional
                                               write on port a or b refused with the word unchanged, main_b ignored,
                                               the chain passed through in the same cycle under every strobe, a zero
                                               repair response, and the single-port collar as in collar_unit
collar_rom_rinit           4    sno_collar     The same tests from random state
========================== ==== ============== ======================================================================

tb_ram
------

tb_ram runs six RAM wrapper arrays, built from flops or the register file
macro, against a reference array.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
ram_unit                   1    X              Writes, reads of the word being written and read data held between
                                               reads, checked every cycle
========================== ==== ============== ======================================================================

tb_cmp
------

tb_cmp runs the comparator of two controllers of the default build and
three more of 12 collars each, which cover RL 1, 2 and 3 at widths 8, 9, 72
and 144, against a reference of the FIFO and counters, with
sva_cmp_fifo.sv bound. Reads of a masked operation expect the inversion on
the mask bits only.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
cmp_unit                   1    X              Fails on every collar with pops mixed in, back-to-back fails on one
                                               row, overflow, a pop and a fail while full, clear, repeat-read groups
                                               and a long random run
cmp_unit_rinit             5    sno_cmp        The same tests from random state
cmp_unit_rinit9            9    sno_cmp        The same tests from random state at another seed
cmp_transp                 1    X              Prediction and test streams against an independent MISR model at
                                               widths 32 to 144: no record for equal signatures, one signature
                                               record per mismatch, SIG outputs of the first mismatch, overflow,
                                               back-to-back pairs and restore reads
cmp_transp_rinit           6    sno_cmp        cmp_transp from random state
rom_sig_unit               1    X              tb_rom_sig on its own file list: every ROM image of the manifests
                                               ``rtl/builds/*.roms`` through sno_misr at the M of its build (144
                                               and 128), up and then down, equal to the constant of the generated
                                               ``rtl/sno_rom_pkg.sv`` and to the rom_signature of its collar in
                                               ``SNO_CFG_ROM`` and ``SNO_CFG_SMALL``, and another signature with one
                                               bit of the image changed
========================== ==== ============== ======================================================================

tb_model_check
--------------

tb_model_check checks the reference models of the top-level testbench
against each other, without RTL.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
tb_model_check             1    X              Physical backgrounds, sweeps, and stuck-at and transition faults under
                                               MATS+, between the March model and the macro model
========================== ==== ============== ======================================================================

tb_top
------

tb_top drives sno_top in the default build unless its file list names
another configuration through SNO_TOP_CFG (the sweep builds of rtl/builds
and the reduced build SNO_CFG_SMALL). Every session that a test runs has its
results, counters and fail records compared with the scoreboard, and the
FIFO is read until empty. With SNO_TB_PORTS_ONLY defined the testbench reads
no net inside the design. It then takes grants and results from the quiesce
handshake, the macro ports and the registers, and refuses every test that
needs an inner net. make gate runs top_gate_session_ports on the synthesized
netlist of the reduced build.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
top_jtag_mats              1    X              IDCODE, a lock and MATS+ on the 1,536-word collar over JTAG, with
                                               functional traffic on its neighbors
top_jtag_mats_rand         3    sno_top        top_jtag_mats from random state
top_apb_mats               1    X              top_jtag_mats over APB
top_faults_mats            5    sno_top        Unrepairable and repairable stuck-at and transition maps, then a clean
                                               rerun
top_march_geometries       1    X              Four controllers at once over mixed collars, all three algorithms,
                                               both orders, port B, scrambling on and off
top_cycles_16k             1    X              Grant-to-result cycles of March C- and March SS on the 16,384-word
                                               collar at RL 2
top_last_addr_1536         1    X              A stuck cell at the last sweep index of the 1,536-word collar and the
                                               direction change there
top_overflow               1    X              FIFO overflow from 40 stuck words and from a stuck IO, with exact
                                               counters
top_quiesce_timeout_rerun  1    X              Acknowledge dropped in element 1 and never returned, then a clean
                                               rerun
top_abort_cross            1    X              RUN_ABORT swept across the grant and across the result of a collar
top_budget                 1    X              A collar above BUDGET denied, two controllers sharing a budget, BUDGET
                                               write BUSY during a run
top_resets                 1    X              Core reset alone in mid test, short core resets across a TAP write,
                                               TAP reset alone
top_tap_core_reset         1    X              TAP writes with core resets of 1 ns to 9 cycles before, at and after
                                               the launch edge, launches and Capture-DR on tck edges 1 to 7 after
                                               the core leaves reset, and APB in its first cycle (min build)
top_locks                  1    X              Lock rules, JTAG force, LOCK_EVENT, irq_o, PSTRB, DECODE and diagnosis
                                               writes to an idle controller
top_ring_corrupt           1    X              Register traffic with 1 packet in 500 corrupted, a burst past the
                                               retry limit, resent FIFO pops
top_ring_retry             1    X              A type bit of a first send to node 0 flipped on link 0 for reads and
                                               writes: one resend with retry set, sequence numbers run on, NET_RETRY
                                               and NODE_DROP counts
top_ctrl_read_only         1    X              Every read-only controller register written over APB and the
                                               signature registers over JTAG after a failing transparent run:
                                               ILLEGAL, contents kept
top_bira_mats              1    X              Repairable and unrepairable maps under March C- against the exhaustive
                                               allocator
top_diag_stop              1    X              Writes of the four diagnosis registers while running: BUSY, contents
                                               kept; stop on the third fail, writes while stopped, resume to the end
top_diag_restart           1    X              Restart 40 sweep steps before the stop, no false fail, DIAGNOSTIC
                                               result
top_diag_repeat            1    X              Repeat reads (R = 3) with a cell failing one read in three
top_diag_stop_rand         7    sno_top        top_diag_stop from random state
top_user_programs          1    X              Loader rejects, ILLEGAL_PROGRAM sessions, repeats, pauses, every
                                               direction, 16 elements
top_port_interaction       1    X              Paired writes on 2P and DP, none on SP, and March SS at RL 3 on a
                                               read-destructive cell
top_power_on_run           1    X              Power-on run of every collar with reset values, RUN_ABORT while idle,
                                               then a configured run
top_fuse_load              1    X              Power-up load of planted records, fused spares in use, programming a
                                               BIRA result, reload
top_robustness_1           1    X              Sessions under ring corruption and fuse damage, each correct or
                                               reported within 2 ms
top_robustness_2           2    X              top_robustness_1 at a second seed
top_fail_one_in_three      1    X              A cell failing one read in three on four collars over three power-ups
top_abort_after_repair     1    X              A verify pass aborted by a lost acknowledge leaves the repair table and
                                               the redundancy pins at the granted entry, then a clean rerun repairs
top_scramble_both_ways     1    X              A row repaired with scrambling on needs no second spare with
                                               scrambling off, and the reverse
top_diag_restart_bira      1    X              Stop on the fifth fail, restart before it, run to the end: records,
                                               ALLOC against the BIRA model and an uninterrupted run, DIAGNOSTIC
                                               result
top_sweep_default          1    X              The sweep session of every build: extreme and random collars with
                                               random faults, BWE in the pair list, a repair on every collar with
                                               spares
top_sweep_edge             1    X              top_sweep_default on the edge build (4 spare rows, 2 spare columns)
top_sweep_min              1    X              top_sweep_default on the min build (1 spare row, no spare column)
top_sweep_max              1    X              top_sweep_default on the max build (8 controllers of 16 collars)
top_sweep_ring             1    X              top_sweep_default on the ring build (8 controllers of one collar)
top_readback_clean         1    X              Readback after a clean load: FUSE_CHAIN clean, every REPAIR_HELD bit,
                                               pins equal to the table
top_readback_chain_faults  1    X              Load with the chain stuck at 0 and at 1, a broken link and a flipped
                                               update bit: CHAIN, FUSE_CHAIN and the held bits
top_readback_reload        1    X              Reload after a chain failure: held bits, repair_ready_o, no pin change
                                               on a collar that held its entry
top_readback_test_run      1    X              A test run after a failed load applies a fused spare, its client then
                                               reads and writes the repaired row
top_readback_fuse_ctrl     1    X              FUSE_CTRL command rules, ILLEGAL and BUSY
top_readback_power_on_run  1    X              Recovery by the power-on run after a failed load
top_readback_reload_rand   5    sno_top        top_readback_reload from random state
top_sideband_cross         1    X              PAUSE, RESUME and ABORT_COLLAR swept across the RESULT of a collar,
                                               crossings counted and classed
top_run_done_restart       1    X              RUN_DONE of a run whose finished controller is started again by
                                               RUN_START or by a period in every cycle from 8 before to 8 after
                                               its last DONE, and of the restart, each within 16 cycles (edge build)
top_watchdog_quiesce       1    X              Run watchdog with a client that never acknowledges, then a clean rerun
top_watchdog_ring          1    X              Run watchdog while a ring node gets no requests, LINK below the node-
                                               down limit, then clean reruns
top_run_lock_race          1    X              RUN_START from APB against a JTAG lock change, swept across the same
                                               arbiter cycle in both orders
top_mask_faults            1    X              Write-mask stuck-at-0 and stuck-at-1 on SP, 2P and DP collars caught
                                               by BWE, missed by March C-
top_held_readback          1    X              A stuck update-stage bit: RESULT held clear, REPAIR_HELD clear,
                                               repair_ready_o low
top_abort_before_own       1    X              RUN_ABORT between GRANT and own_gnt: no repair write, held clear
top_abort_final            1    X              RESUME after ABORT_COLLAR restarts no issue, the first of ABORT and
                                               ABORT_COLLAR gives the error
top_reload_keeps_held      1    X              A failed reload keeps the held bits of collars restored by test runs,
                                               a passing reload sets every applied flag
top_apb_mats_ports         1    X              top_apb_mats with checks at the ports only
top_gate_session           1    X              The gate-level session on the reduced build (SNO_CFG_SMALL): JTAG
                                               MATS+ and APB March C- with a stuck-at cell per collar
top_gate_session_ports     1    X              top_gate_session with checks at the ports only, the run that make gate
                                               repeats on the netlist
========================== ==== ============== ======================================================================

Transparent March and in-field runs
-----------------------------------

The transparent tests run on the default build from random macro content.
The scoreboard models the transform, both passes with the spacing idles,
the MISR and the restore sweep, and checks every operation, its port, its
write data and every idle cycle at the macro ports, the signature records
and SIG registers, and that every word is unchanged after the run. Aborts
and pauses are checked at the cycles the specification gives for them.

=================================== ==== ======= =============================================================
Test                                Seed Start   Checks
=================================== ==== ======= =============================================================
top_transparent_single_port         1    X       MATS+, March C- and March SS on SP collars, RL 1 to 3, widths
                                                 8, 9 and 144, solid and intra-word masks with zero-mask pairs
top_transparent_two_port            2    X       The same on 2P collars
top_transparent_dual_port           3    X       The same on DP collars, main port A and B
top_transparent_user_program        1    X       User programs with a transparent form, repeats and pauses
top_transparent_cycles_16k          1    X       Grant to result of MATS+ and March C- on the 16,384-word collar
                                                 at RL 2, against 12n + 32 and 22n + 32
top_transparent_cycles_16k_ss       1    X       March SS on the same collar, against 38n + 32
top_transparent_then_normal         4    sno_top A normal session after a transparent one behaves as in 1.0
top_transparent_fault_classes       1    X       Every fault class of the macro model, verdicts, one signature
                                                 record per mismatching pair, counters and SIG registers
top_transparent_fault_classes_3     3    X       The same at another seed
top_transparent_fault_overflow      1    X       39 mismatching pairs on one controller: FIFO full and
                                                 OVERFLOW_COUNT
top_transparent_falling_transition  1    X       A falling transition fault under transparent MATS+ gives FAIL
top_transparent_abort_run           1    X       RUN_ABORT in the prediction pass, between an origin read and its
                                                 write, in down elements and column-fast pairs: content kept,
                                                 sweep and release bound
top_transparent_abort_watchdog      1    X       The same stops by the run watchdog
top_transparent_abort_quiesce       1    X       The same stops by a quiesce timeout, and in a pause
top_transparent_abort_sweep         1    X       A second RUN_ABORT and a quiesce drop during the sweep, ignored
top_transparent_abort_pairs         1    X       Stops between two pairs need no sweep
top_transparent_unrepaired_held     1    X       Transparent runs keep REPAIR_HELD and repair_ready_o on collars
                                                 with and without a fused repair
top_transp_refusals                 1    X       Every refusal cause and their order: no ADMIT, no macro
                                                 operation, ILLEGAL_PROGRAM and STATUS 23:21
top_transp_refusals_rand            4    sno_top top_transp_refusals from random state
top_transp_programs                 1    X       STATUS 20 and 19:17 for programs breaking each of T1 to T6
top_transp_narrow                   1    X       Zero-mask pairs skipped with pair_na on 8, 9 and 18-bit collars
top_transp_client                   1    X       A client requesting every cycle is never granted while owned and
                                                 reads its own data back after the run
top_transp_client_rand              5    sno_top top_transp_client from random state
top_transp_client_abort             1    X       The same with RUN_ABORT in the test pass
top_transp_pause_origin             1    X       PAUSE and RESUME between an origin read and its write
top_transp_pause_down               1    X       PAUSE in down elements of both passes
top_transp_repair_grant             1    X       Read-back at grant in five states of the update stage, no repair
                                                 write, table unchanged
top_infield_refused                 1    X       In-field start of a session that is not transparent:
                                                 NOT_TRANSPARENT, no operation at any macro port
top_period_runs                     2    X       Periods started on the predicted cycle, PERIOD writes in
                                                 mid-count, PERIOD 0
top_period_runs_rand                7    sno_top top_period_runs from random state
top_period_skips                    3    X       One skip per cause, PERIOD_SKIPPED and INT_STATUS PERIOD_SKIP
top_period_start_race               4    X       A RUN_START write swept across an expiry
top_period_fail_hold                5    X       A failing in-field run survives the next expiries until
                                                 TRANSP_FAIL is cleared
top_period_reset                    6    X       Core reset in mid-count, skips while the power-up load runs
top_held_infield_abort              1    X       ABORT crossing the GRANT of an in-field run keeps REPAIR_HELD
top_held_abort_before_grant         1    X       The same for an ordinary run
top_transparent_fault_mats          1    X       One fault of each class credited to transparent MATS+ on
                                                 solid pairs, row-fast and column-fast: FAIL and one signature
                                                 record per failing pair
top_transparent_fault_march_cm      2    X       The same for March C-, with decoder faults on intra-word
                                                 pairs
top_transparent_fault_march_ss      3    X       The same for March SS, with read- and write-destructive
                                                 faults and a coupling only the down elements sensitize
top_transparent_sof_escape          4    X       A stuck-open cell passes inside the address order and fails
                                                 at its first and last word, for each built-in
top_transparent_wdf_escape          5    X       Write-destructive cells pass MATS+ and March C-, and a bit
                                                 outside F of an intra-word pair fails only for one content
top_transp_cutoff_fault             1    X       A cell read wrongly before RUN_ABORT or the watchdog cuts the
                                                 test pass: no record, counters and SIG registers clear,
                                                 ABORTED result, content restored
top_transp_cutoff_complete          6    X       The same when the rest of the interrupted address completes
                                                 the pass
top_transp_cutoff_pairs             2    X       A mismatch in the pair before the abort keeps its one record
                                                 and the SIG registers
top_transp_cutoff_pause             3    X       PAUSE and RESUME inside a pause element: the pause keeps the
                                                 rest of its count, exact cycles to the RESULT
top_transp_cutoff_crossed           4    X       The watchdog ABORT and a quiesce-timeout ABORT_COLLAR within
                                                 one cycle, both orders: one RESULT, its reason, weight and
                                                 quiesce released once
top_transp_cutoff_late_ack          5    X       An acknowledge that returns during the sweep after
                                                 ABORT_COLLAR: no further message
top_transp_gnt_run                  1    X       own_gnt first high in the cycle after the ABORT of RUN_ABORT,
                                                 and one cycle either side: readback, held, REPAIR_HELD,
                                                 repair_ready_o
top_transp_gnt_watchdog             2    X       The same for the watchdog ABORT
top_transp_gnt_quiesce              3    X       The same for a quiesce-timeout ABORT_COLLAR
top_transp_pause_cut_up             1    X       RUN_ABORT with cycle m + 5 on the first and last cycle of a
                                                 pause element and on the operation after it, ahead of an up
                                                 element: one sweep, its direction, flips and cycles
top_transp_pause_cut_down           2    X       The same ahead of a down element
top_pause_start_resume              1    X       March C-: a PAUSE in every cycle from GRANT + 1 to the third
                                                 operation, then RESUME: no operation while held, the rest
                                                 delayed by the hold
top_pause_start_abort               2    X       The same ended by a quiesce timeout: ABORTED result, release
top_pause_start_transp_resume       3    X       top_pause_start_resume in a transparent MATS+ session
top_pause_start_transp_abort        4    X       top_pause_start_abort in a transparent MATS+ session, content
                                                 kept
=================================== ==== ======= =============================================================

Signature test
--------------

The signature tests run on the sweep build ``SNO_CFG_ROM`` (ROM collars of
64 × 8 at RL 1, 1,536 × 9 at RL 3 and 16,384 × 144 at RL 2 beside a
single-port, a dual-port and a two-port collar), on the reduced build with
its ROM collar and on the default build. The macro model loads each ROM
from ``dv/tests/cases/rom_d<depth>_w<width>.hex``. The reference model
computes every signature from the image or the loaded table, so a wrong
generated constant fails the ROM tests, and it checks the 2n reads of each
pass, their order, the cycles between them, the record, the RESULT and
SIG_LAST. Unit tests of the sequencer, comparator, controller registers and
fuse unit run on the same builds.

=================================== ==== ======= =============================================================
Test                                Seed Start   Checks
=================================== ==== ======= =============================================================
seq_sig_words                       1    X       SIGNATURE pair words with zero and nonzero background, order
                                                 and intra-word fields, sig_named_o and the refusal input
seq_sig_rom                         1    X       ROM passes whatever the pair list holds: read order, element
                                                 numbers, first and last marks, no check or BIRA input
seq_sig_pairs                       1    X       SIGNATURE pairs beside transparent March pairs with and
                                                 without a valid entry, holds and aborts inside a pass
cmp_sig                             1    X       MISR compaction and compare against an independent model on
                                                 the ROM and reduced builds, record fields and cycle, SIG_LAST,
                                                 first-mismatch registers, cut-off passes, FIFO overflow
cmp_sig_rinit                       2    sno_cmp cmp_sig from random state
ctrl_sig_regs                       1    X       SIG_EXPECT decode, DECODE, ILLEGAL and BUSY with the cycle of
                                                 START, register reads during a pending compare, SIG_LAST
ctrl_rom_sessions                   1    X       Controller 0 of the ROM build over APB: ROM sessions that pass
                                                 and fail, a stop reached by the signature record, the
                                                 refusals, SIGNATURE pairs against SIG_EXPECT, pauses, a quiesce
                                                 timeout, aborts and the restore sweep of a following pair
fuse_rom_1, fuse_rom_2              1, 2 X, fuse Chain of (N − R) × CHAIN_W stages, record copies naming a
                                                 ROM, chain faults, readback, reload, programming, ROM held bits
fuse_small_1                        1    X       The same on the reduced build
fuse_cam_1, fuse_cam_2              1, 2 X, fuse The same on the CAM sweep build, CAM collars with no stage, no
                                                 record owed and held bits set by readbacks only
top_rom_model                       1    X       Model signatures of the images against the build constants (a
                                                 self-check) and the change of each ROM fault class
top_rom_small_model                 1    X       The same on the reduced build
top_rom_mixed                       1    X       Every ROM collar of both controllers with March C- on the RAM
                                                 collars, scramble on
top_rom_por                         1    X       Power-on run with ROM collars
top_rom_transparent                 1    X       Transparent session with a failing ROM, then an in-field run
top_rom_wrong_image                 1    X       One word changed: FAIL, one record, SIG_PRED and SIG_SEEN, then
                                                 the good image passing with SIG_LAST
top_rom_pause_abort                 1    X       PAUSE and RESUME, RUN_ABORT and a quiesce timeout inside a pass
top_rom_diag_stop                   1    X       DIAG_STOP of 1 reached by a failing ROM, resumed with restart
top_rom_client                      1    X       Functional reads of ROMs through runs, writes and port b refused
top_rom_small_client                1    X       The same on the reduced build
top_rom_cycles_16k                  1    X       Grant to result of the 16,384-word ROM at RL 2 within 2n + 32,
                                                 2n reads in 2n cycles
top_rom_fuse                        1    X       Record copies naming a ROM, readbacks, a broken chain link
top_sig_tables                      1    X       Two tables on two collars of one controller in one in-field
                                                 run, and a collar whose entry is not valid
top_sig_transparent                 2    X       March C- and SIGNATURE pairs, port b on a dual-port collar
top_sig_normal_refused              1    X       ILLEGAL_PROGRAM and refusal 4 with no admit and no macro
                                                 operation, in-field refusal, SIGNATURE past PAIR_COUNT
top_sig_pair_word                   1    X       Pair words with nonzero fields ILLEGAL over APB and JTAG
top_sig_expect_regs                 1    X       Register rules of SIG_EXPECT, BUSY while running and stopped
top_sig_regfile                     3    X       A table written through the functional port, checked,
                                                 corrupted and checked again, and an abort inside its pass
top_sig_pause                       1    X       Three pauses inside one pass give the same signature
top_sig_not_valid                   1    X       Entries cleared and never written, main_b on a two-port collar
top_sig_last                        2    X       SIG_LAST over matching and failing passes, START clearing it
top_sig_abort_edge                  1    X       RUN_ABORT moved read by read across the last read of a pass
top_sig_cut_watchdog                1    X       Watchdog inside a SIGNATURE pass on a RAM collar: ABORTED at
                                                 once, no record, no compare, no sweep, SIG_LAST unchanged
top_sig_cut_quiesce                 1    X       The same for a quiesce timeout, and the next collar still run
top_sig_fifo_fill                   1    X       38 signature records over three collars: FIFO_COUNT,
                                                 OVERFLOW_COUNT and POP_COUNT against FAIL_COUNT, popped records
                                                 against the model
top_sig_expect_start                1    X       A SIG_EXPECT write moved cycle by cycle across START: BUSY or
                                                 executed by the rule of section 17.4, the entry used exactly
                                                 when executed
top_sig_expect_done                 1    X       The same across DONE
top_rom_result_hub                  1    X       ROM RESULTs (FAIL, transparent PASS, aborted) leave the ROM
                                                 table entries and REPAIR_HELD bits, which readbacks alone set
rom_fault_model                     1    X       The fault model of tb_rom_fault against the images and layouts
rom_fault_detection                 1    sno_top 1,000 ROM faults drawn before the run (section 17.5 classes)
rom_content_check                   1    sno_top 1,000 corruptions of one word of a loaded table
=================================== ==== ======= =============================================================

CAM match-line test
-------------------

The CAM tests run on the sweep build ``SNO_CFG_CAM`` (CAM collars of 16 × 8
at SL 1, 48 × 9 at SL 3 and 128 × 144 at SL 2 beside a single-port, a
dual-port and a ROM collar). The macro model of a CAM collar is built on the
CAM core model of dv/tb/tb_cam_pkg.sv, which lays the search lines out
interleaved and injects every fault class of section 18.5. The reference
model lists the operations of CAM-ML, the writes of the invalidate sweep and
the expected response word of every search. The scoreboard checks each
operation at the macro port in order, each sweep write with the all-zero
word and the valid bit clear, each response word on the test bus at S4+SL,
each record with its CAM flag, the RESULT fields and the unchanged repair
table entry. Unit tests of the collar, sequencer, comparator and fuse unit
run CAM collars on their own benches.

=================================== ==== ========== =============================================================
Test                                Seed Start      Checks
=================================== ==== ========== =============================================================
collar_cam                          1    X          Five CAM collars (16 × 8 SL 1 to 128 × 144 SL 2, 17 and 100
                                                    entries): functional writes and searches, drain before
                                                    own_gnt, CAM-ML through the test bus against cam_expect,
                                                    random test traffic
collar_cam_rinit                    6    sno_collar The same tests from random state
seq_cam                             1    X          CAM-ML streams on the three geometries against the algorithm
                                                    table and a CAM model, 20n + 4w + 4 operations with no gap
seq_cam_abort                       2    X          Holds, restart and repeat settings, aborts at every phase with
                                                    the invalidate sweep and its all-zero word, transparent
                                                    sessions
seq_cam_rand                        3    sno_seq    60 random runs from random state
cmp_cam                             1    X          Expected words of every pattern at the first and last entry,
                                                    wrong match lines, address, hit and multi-hit, records over
                                                    the response width, CAM-ML in issue order, FIFO overflow
cmp_cam_rinit                       7    sno_cmp    The same tests from random state
cam_model_check                     1    X          The CAM core model: CAM-ML on good CAMs, every fault class,
                                                    the search-line bridges with and without the alternating words
top_cam_model                       1    X          The reference list of CAM-ML against the core model and the
                                                    expected words against the package
top_cam_mixed                       1    X          A normal session over RAM, ROM and CAM collars with March
                                                    pairs: CAM-ML on each CAM, RESULT PASS with BIRA NONE
top_cam_por                         1    X          Power-on run with the CAM collars
top_cam_transparent                 1    X          Transparent session: pair_na, no operation at a CAM macro
top_cam_infield                     1    X          The same for an in-field run
top_cam_client                      1    X          Functional writes and searches through runs, the client held
                                                    off while owned and finding an empty CAM after each run
top_cam_cycles                      1    X          Grant to result of the 128 × 144 CAM at SL 2 against
                                                    20n + 4w + 32, no idle cycle
top_cam_rsp_sl                      1    X          Wrong match lines, address, hit and multi-hit at SL 1, 2 and 3,
                                                    multi-hit in bit 136 of the 128-entry CAM
top_cam_sl_bridge                   1    X          AND and OR bridges of the complement line of bit b and the
                                                    true line of bit b + 1 on every CAM, both layouts
top_cam_sig_refused                 1    X          A normal session naming SIGNATURE beside the CAMs refused at
                                                    START, nothing at a CAM macro
top_cam_diag_stop                   1    X          DIAG_STOP on CAM records, RESUME_POINT and RESUME_ADDR, RESUME
                                                    with the next operation
top_cam_fifo_overflow               1    X          A stuck search line: FAIL_COUNT = FIFO_COUNT + POP_COUNT +
                                                    OVERFLOW_COUNT, the first records against the model
top_cam_pause                       1    X          PAUSE and RESUME inside CAM-ML, issue stopped and resumed
top_cam_abort                       1    X          RUN_ABORT in M1, M4 and M6: the invalidate sweep entry by
                                                    entry, one write a cycle at the macro and on the test bus,
                                                    the all-zero word (bg SOLID, not inverted) with valid 0,
                                                    the ABORTED RESULT within n + 8 cycles of the abort, every
                                                    entry invalid and zero. In the 48- and 128-entry sweeps a
                                                    PAUSE and a RESUME reach the controller at least four
                                                    cycles before the last sweep write and change nothing
top_cam_abort_collar                1    X          The same for ABORT_COLLAR
top_cam_watchdog                    1    X          The same for the watchdog, with a PAUSE and a RESUME in the
                                                    128-entry sweep
top_cam_quiesce_timeout             1    X          The same for a quiesce timeout
top_cam_core_reset                  1    X          Core reset in M4 of the 48-entry CAM: no sweep, the next
                                                    session passes
top_cam_restart                     1    X          Restart-from-address acts as a plain resume, the repeat-read
                                                    filter issues each search once
cam_fault_detection                 1    sno_top    1,000 CAM faults drawn before the run (section 18.5 classes)
=================================== ==== ========== =============================================================

tb_fault
--------

tb_fault runs the fault-detection measurement on the ring build (8
controllers of one collar, no spares), as described in
doc/fault_coverage.rst.

========================== ==== ============== ======================================================================
Test                       Seed Start          Checks
========================== ==== ============== ======================================================================
fault_detection            1    sno_top        4,000 faults of the credited classes and 400 bridges, each record
                                               explained by an injected fault
fault_detection_transp_1   1    sno_top        The transparent plan of 4,000 faults and 400 bridges from random
                                               content, one eighth of it, each fault alone on its collar
fault_detection_transp_2   1    sno_top        The second eighth of the same plan, and so on to
to _8                                          fault_detection_transp_8
========================== ==== ============== ======================================================================

Features
========

The features of the interface specification are listed below by its
sections, with the tests, proofs and models that check them and the cover
points that show they were reached. "None" means that nothing checks the
feature. The short names of the table below stand for groups of tests.

========== ============================================================
Name       Tests
========== ============================================================
net        net_seed1, net_seed2, net_node_rand, net_master_rand
sched      sched_unit_1, sched_unit_2
bira       bira_unit, bira_unit_rand, bira_unit_maps17
access     access_all, access_rand_init
fuse       fuse_unit_1, fuse_unit_2, fuse_unit_3
collar     collar_unit, collar_unit_rinit, collar_rom, collar_rom_rinit
cmp        cmp_unit, cmp_unit_rinit, cmp_unit_rinit9
top        every test of tb_top
========== ============================================================

A proof is named by its file in dv/formal, for example formal sched. The
Murphi models are the ring model and the sideband model. A cover point is
named by covergroup and bin, or by covergroup alone for all of its bins.

Configuration and ports
-----------------------

The configuration and port features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Configuration rules (cfg_check)        make lint (one rejected case per   None                     None
                                       rule in dv/tests/cases, one legal
                                       limit case and one with ROM
                                       collars)
sno_top ports and observed nets        top                                None                     None
Port slots by macro kind and the       make lint (the CAM cfg cases with  None                     None
SNO_CAM_PORTS rule                     the macro), every top-level test
                                       of the default, CAM and reduced
                                       builds
Unit boundary rules                    net (register answers within       formal net_node, formal  None
                                       REG_RSP_MAX), access               access_arb
Macro port use by port type            collar, top                        formal collar            cg_collar_op
                                                                          (port_use_by_type)
Redundancy pins                        collar, top_fuse_load              None                     cg_collar_owner.cp_repair_load
====================================== ================================== ======================== ======================================

Clocks, resets and register access
----------------------------------

The reset and access features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Core reset alone                       access, net, top_resets,           ring model (node reset)  cg_node_response.not_ready,
                                       top_tap_core_reset                                          cg_tap_capture.not_ready
Access in the first cycle after reset  access_all, top_resets,            None                     cg_access_status
                                       top_tap_core_reset
TAP reset alone                        access, top_resets                 None                     cg_tap_capture.idle
Status codes per source                access, top_locks,                 None                     cg_access_status, cg_tap_capture
                                       top_ring_corrupt
APB4 slave (wait, PSLVERR, PSTRB)      access, top_locks, every APB top   None                     cg_access_status
                                       test
TAP instructions and ACCESS rules      access, top_jtag_mats, top_resets  None                     cg_tap_capture
Arbitration, locks and JTAG force      access, top_locks                  formal access_arb        cg_access_status, cg_access_lock
====================================== ================================== ======================== ======================================

Register map
------------

The register features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
RUN_START, RUN_ABORT, RUN_STATUS       sched, top, top_power_on_run,      None                     cg_sched_down, cg_sched_run
                                       top_fuse_load (BUSY before
                                       repair_ready_o)
BUDGET, WEIGHT_SUM and BUSY rules      sched, top_budget                  formal sched             cg_sched_run.cp_budget_full
QUIESCE_TIMEOUT, WATCHDOG              sched, top_quiesce_timeout_rerun   None                     cg_sched_run.cp_watchdog
INT_STATUS, INT_ENABLE, irq_o, error_o sched, top_locks,                  formal sched (RUN_DONE)  cg_sched_run, cg_access_lock
                                       top_ring_corrupt,
                                       top_power_on_run, top_fuse_load
NET_RETRY, NET_LINK, NET_DROP          net, top_ring_corrupt              None                     cg_master_access, cg_master_drop
LOCK_STATUS, LOCK_CTRL, LOCK_EVENT     access, top_locks                  formal access_arb        cg_access_lock
FUSE_CTRL, FUSE_STATUS, FUSE_WARN      fuse, top_fuse_load                None                     cg_fuse_run, cg_fuse_event
REPAIR read-back                       sched, top_fuse_load,              None                     None
                                       top_abort_cross
Controller window and C rules          seq_loader, top_user_programs,     None                     None
                                       top_locks, top_ring_corrupt
Pair entries                           seq_pairs, top_march_geometries,   None                     None
                                       top_ring_corrupt
Element words and PROG_COMMIT          seq_loader, top_user_programs      None                     cg_ctrl_done.illegal_program
RESULT and ALLOC                       top                                None                     cg_ctrl_result
====================================== ================================== ======================== ======================================

Test network
------------

The network features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Links, packets and CRC-16              net, top_ring_corrupt,             ring model               cg_node_request
                                       top_robustness_1 and 2
Master resend, retry limit and LINK    net, top_ring_corrupt              ring model               cg_master_access
Sequence numbers after LINK            net                                ring model               cg_master_access.link
Node-down limit                        net                                ring model               cg_master_access.cp_node_down
Master drops                           net, top_ring_corrupt              None                     cg_master_drop
Node execution rules and drops         net, top_ring_corrupt              formal net_node          cg_node_fault.cp_drop
Node cache, replay, NOT_READY resend   net, top_ring_corrupt              formal net_node, ring    cg_node_request,
                                                                          model                    cg_node_fault.cp_replay
Stale flits during a response          net                                None                     cg_node_fault.cp_stale
====================================== ================================== ======================== ======================================

Sideband and scheduler
----------------------

The sideband and scheduler features are listed below. The sched tests use
stub controllers, so they check the hub side of the sideband only.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Admission order and budget denial      sched, top_budget                  formal sched, sideband   cg_sched_down.deny_budget, cg_sched_up
                                                                          model
Quiesce handshake and timeout          sched, top_quiesce_timeout_rerun   formal sched, sideband   cg_sched_down.deny_timeout
                                                                          model
PAUSE, RESUME and ABORT_COLLAR         sched, top_quiesce_timeout_rerun   sideband model           cg_sched_down, cg_ctrl_down
                                       (ABORT_COLLAR),
                                       top_sideband_cross,
                                       top_abort_final
Run watchdog with real controllers     top_watchdog_quiesce,              None                     cg_sched_down.abort_watchdog
                                       top_watchdog_ring
RUN_ABORT in every admission state     sched, top_abort_cross             formal sched, sideband   cg_sched_down.deny_aborted
                                                                          model
Run watchdog                           sched                              None                     cg_sched_down.abort_watchdog
Power-on run                           sched, top_power_on_run            None                     cg_sched_down.start
Controller side of the sideband        top_abort_cross,                   sideband model           cg_ctrl_down, cg_ctrl_done
                                       top_quiesce_timeout_rerun,
                                       top_budget
====================================== ================================== ======================== ======================================

Test bus and collar
-------------------

The collar features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Ownership, drain and own_gnt           collar, top                        formal collar            cg_collar_owner.cp_grant
Operation timing at RL 1 to 3          collar, top_port_interaction       formal collar            cg_collar_op
Functional path                        collar, top_jtag_mats,             formal collar            cg_collar_owner.cp_functional_blocked
                                       top_apb_mats
Repair register and chain              collar, fuse, top_fuse_load        None                     cg_collar_owner
====================================== ================================== ======================== ======================================

March execution
---------------

The features of March execution are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Session and pair_na                    seq_pairs, top_march_geometries    None                     cg_ctrl_result.cp_pair_na
Built-in algorithms                    seq_builtin, top_jtag_mats,        None                     None
                                       top_march_geometries,
                                       top_cycles_16k
User programs                          seq_user, seq_loader,              None                     None
                                       top_user_programs
Operation order without idle cycles    every tb_seq test, top_cycles_16k, None                     None
                                       top_user_programs
Address sweep and scrambling           seq_builtin, top_march_geometries, None                     None
                                       top_last_addr_1536
Backgrounds                            seq_bg, seq_pairs, tb_model_check, None                     None
                                       top_march_geometries
Port interaction                       seq_user, top_port_interaction     None                     cg_collar_op, cg_collar_dual_port,
                                                                                                   cg_ctrl_result.cp_interact_na
Bit-write-enable test (BWE) and write  seq_builtin, collar, cmp,          formal collar            None
masks                                  tb_model_check, top_mask_faults,   (test_write_enables)
                                       top_sweep_*
====================================== ================================== ======================== ======================================

Comparator, fail records and diagnosis
--------------------------------------

The comparator features, and the diagnosis controls of doc/diagnosis.rst,
are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
Fail detection and record fields       cmp, top, fault_detection          None                     cg_fifo
FIFO, overflow and counters            cmp, top_overflow, top             formal cmp, formal       cg_fifo, cg_fifo_clear
                                                                          cmp_fifo
FIFO_POP of an empty FIFO              cmp, top (after every session)     formal cmp               None
Stop on the nth fail and resume        seq_diag, seq_diag_rand,           None                     None
                                       seq_all_rand, top_diag_stop,
                                       top_diag_stop_rand
Restart from an address                seq_diag, top_diag_restart         None                     cg_ctrl_result.cp_diagnostic
BIRA input bound of a restart replay   seq_diag, seq_diag_rand,           None                     None
                                       top_diag_restart_bira
Repeat-read filter                     cmp, seq_diag, top_diag_repeat     None                     None
Diagnosis register rules               top_diag_stop, top_locks           None                     None
====================================== ================================== ======================== ======================================

Repair and fuses
----------------

The repair features are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
BIRA against exhaustive allocator      bira, top_bira_mats,               formal bira              cg_bira
                                       top_faults_mats
Fail in an applied spare               bira_unit                          formal bira              cg_bira.cp_spare_bad
Verify pass after new spares           top_bira_mats, top_fuse_load,      None                     cg_ctrl_result.repaired
                                       top_fail_one_in_three
ABORTED result keeps the table entry   top_abort_cross,                   None                     cg_ctrl_result.aborted
                                       top_quiesce_timeout_rerun
DIAGNOSTIC result keeps the entry      top_diag_restart                   None                     cg_ctrl_result.cp_diagnostic
Fuse load and repair_ready_o           fuse, top_fuse_load,               None                     cg_fuse_run.load
                                       top_power_on_run
Fuse programming and verify            fuse, top_fuse_load                None                     cg_fuse_run.programming,
                                                                                                   cg_fuse_event.cp_otp_write
Repair chain check                     fuse, top_readback_chain_faults    None                     cg_fuse_event.cp_chain_error
Readback, FUSE_CHAIN and REPAIR_HELD   fuse, top_readback_clean,          None                     None
                                       top_readback_chain_faults,
                                       top_readback_fuse_ctrl
Reload and recovery after CHAIN        fuse, top_readback_reload,         None                     None
                                       top_readback_test_run,
                                       top_readback_power_on_run,
                                       top_reload_keeps_held
Repair write at grant and RESULT held  top (scoreboard at every grant),   formal collar            None
                                       top_held_readback,
                                       top_abort_before_own
====================================== ================================== ======================== ======================================

Errors
------

The error codes are listed below with the tests that raise them.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
ILLEGAL_PROGRAM                        top_user_programs                  None                     cg_ctrl_done.illegal_program
BUDGET                                 sched, top_budget                  sideband model           cg_ctrl_result.budget
QUIESCE_TIMEOUT                        sched, top_quiesce_timeout_rerun   sideband model           cg_ctrl_result.quiesce_timeout
WATCHDOG                               sched                              None                     cg_ctrl_result.watchdog
ABORTED                                sched, top_abort_cross             sideband model           cg_ctrl_result.aborted
LINK                                   net, top_ring_corrupt              ring model               cg_access_status.link
FUSE                                   fuse, top_fuse_load                None                     cg_fuse_run.fuse
PROGRAM_VERIFY                         fuse                               None                     cg_fuse_run.program_verify
OTP_FULL                               fuse                               None                     cg_fuse_run.otp_full
CHAIN                                  fuse                               None                     cg_fuse_run.chain
====================================== ================================== ======================== ======================================

Ordering
--------

The rows of the ordering table of the specification are listed below.

====================================== ================================== ======================== ======================================
Feature                                Tests                              Proofs and models        Cover points
====================================== ================================== ======================== ======================================
TAP and APB on one register            access_all (contend)               formal access_arb        cg_access_status
Update-DR while an access is pending   access_all (pending,               None                     cg_tap_capture.cp_overrun
                                       finish_in_shift)
Two fails on one row back to back      cmp                                formal cmp_fifo          None
Fail while the FIFO is full with a pop cmp                                formal cmp_fifo          cg_fifo.x_level_event
A FIFO_POP request resent on the ring  net, top_ring_corrupt              formal net_node, ring    cg_node_fault.cp_replay
                                                                          model
ABORT crossing a GRANT                 sched, top_abort_cross             formal sched, sideband   cg_ctrl_down.abort_in_grant
                                                                          model
ABORT crossing a RESULT                sched, top_abort_cross             sideband model           cg_ctrl_down.abort_after_result
PAUSE, RESUME, ABORT_COLLAR vs RESULT  sched, top_sideband_cross          sideband model           cg_ctrl_down.pause_after_result,
                                                                                                   resume_after_result,
                                                                                                   abort_collar_after_result
Functional and test request together   collar                             formal collar            cg_collar_owner.cp_functional_blocked
RUN_START and a lock change            None                               formal access_arb        None
                                                                          (run_only_owned)
====================================== ================================== ======================== ======================================

Invariants
==========

The four invariants of the requirements and the fifth of transparent
March are listed below with what checks them. The RTL assertions run in every simulation, and the bind
modules named run in the unit tests whose file lists contain them.

=== ========================== ================================== ================================== ===============
No. Invariant                  Tests                              Proofs and assertions              Cover points
=== ========================== ================================== ================================== ===============
1   A fail is recorded exactly cmp (reference comparator, bits    formal cmp (fail_count_exact),     cg_fifo
    when the read data differs above the width ignored), top      which covers the count but not the
                               (every record popped and compared  syndrome
                               in order), fault_detection (no
                               record without a fault, no fail on
                               a clean collar)
2   FIFO entries plus pops     cmp, top_overflow, top (counters   formal cmp (counts_balance and the cg_fifo,
    plus overflow equal the    after every session),              exact counts), RTL assertion       cg_fifo_clear
    fail count                 top_robustness_1 and 2,            counts_balance, sva_cmp_fifo.sv
                               fault_detection
3   A repair covers every      bira, top_bira_mats,               formal bira (repair_covers_fail,   cg_bira
    recorded fail and never    top_faults_mats,                   spares_within_build, bounded at 18
    uses more spares than      top_fail_one_in_three,             cycles), sva_bira.sv
    exist                      top_fuse_load
4   No test access reaches a   collar (no operation before        formal collar                      cg_collar_owner
    functional port without a  own_gnt), top (scoreboard on the   (test_op_needs_grant,
    grant                      macro port with functional         no_functional_while_owned),
                               clients)                           sva_collar.sv, formal sched
                                                                  (granted_collar_quiesced),
                                                                  sideband model
5   After a transparent run of top_transparent_* and top_transp_* formal collar (origin_register,     cg_transp_abort
    a fault-free memory,       (content snapshot at own_gnt       test_write_data, pair_write_data,
    completed or aborted at    compared at release), collar       no_functional_while_owned), formal
    any cycle, every word      (origin register)                  seq (origin_write_spaced,
    holds its value at the                                        pair_never_origin, bounded at 34
    grant, and no functional                                      cycles), sva_collar.sv, sva_seq.sv
    request is granted in
    between
=== ========================== ================================== ================================== ===============

Corner cases
============

The corner cases of the requirements are listed below with the tests
that reach them.

======================================== ========================== ==========================================================
Corner case                              Tests                      Checks
======================================== ========================== ==========================================================
Last address of a 1,536-word memory      top_last_addr_1536,        The direction change at the last address is seen on the
                                         seq_builtin                macro port and the stuck cell there is named in the
                                                                    record. seq_builtin checks index 1,535 as row 383,
                                                                    position 3
March SS read, write, read at RL 3       top_port_interaction       March SS on collar 0.14 (RL 3) with a read-destructive
                                                                    cell, operation count and records against the model
A cell failing one read in three         top_fail_one_in_three,     Every run ends FAIL and REPAIRABLE. With R = 3 each read
                                         top_diag_repeat, cmp       group gives one record marked intermittent
A fuse record with one bad copy          fuse, top_fuse_load,       The good copy is loaded and FUSE_WARN counts the bad one
                                         top_robustness_1 and 2     (cg_fuse_event.cp_bad_copy)
Quiesce timeout mid-element, rerun       top_quiesce_timeout_rerun  ABORTED with QUIESCE_TIMEOUT, at most 16 operations after
                                                                    the fall, table entry and WEIGHT_SUM unchanged, then a
                                                                    clean run
======================================== ========================== ==========================================================

Targets
=======

The targets are listed below with the make target that measures each.
The figures are those recorded in README.md, doc/fault_coverage.rst,
doc/fuse.rst and doc/known_issues.rst.

============================== ================================ ============================ ==================================
Target                         Requirement                      Make target                  Last recorded result
============================== ================================ ============================ ==================================
March C- on 16,384 words       Grant to result within 10n + 32  make test (top_cycles_16k)   10n + 24, no idle cycle
March SS on 16,384 words       Grant to result within 22n + 32  make test (top_cycles_16k)   22n + 24, no idle cycle
Fault detection                At least 99 % of 4,000 credited  make test (fault_detection)  8,595 of 8,595 credited faults
                               faults                                                        (100.00 %)
Fault detection, transparent   At least 99 % of 4,000 credited  make test                    7,394 of 7,394 credited faults
sessions                       faults from random content,      (fault_detection_transp_1    (100.00 %), none aliased
                               aliasing counted as a miss       to 8)
Repair analysis                At least 98 % of the repairable  make test (bira_unit)        1,995 of 1,995 repairable maps
                               maps among 2,000, no                                          among 3,450, no false repair
                               unrepairable map called
                               repairable
Robustness                     Correct result or reported error make test (top_robustness_1  Every session correct or reported,
                               within 2 ms                      and 2)                       worst 15,115 cycles
Power-up fuse load             Within 2 ms (666,000 cycles),    make test (fuse_unit_1 to 3) 14,950 to 20,157 cycles
                               readback included
Transparent cycles on 16,384   Grant to result within 12n, 22n  make test                    12n + 19, 22n + 19, 38n + 19, no
words                          and 38n + 32                     (top_transparent_cycles_16k  idle cycle beyond the spacing
                                                                and its _ss variant)         rule
Release after a transparent    RESULT within (RL + 2)n + 16 of  make test                    (RL + 2)n + 6
abort                          the sweep's first read           (top_transparent_abort_*)
Signature pass on 16,384 words Grant to result within 2n + 32,  make test                    2n + 18 (32,786 cycles), 2n reads
at RL 2                        no idle cycle at the direction   (top_rom_cycles_16k)         in 2n cycles
                               change
ROM fault detection            At least 99 % of 1,000 faults    make test                    1,000 of 1,000 (100.00 %), none
                               drawn before the run, aliasing   (rom_fault_detection)        aliased
                               counted as a miss
Content check                  FAIL for each of 1,000           make test                    1,000 of 1,000 FAIL, PASS with
                               corruptions of one word, PASS    (rom_content_check)          none
                               with none
CAM fault detection            At least 99 % of 1,000 faults    make test                    1,000 of 1,000 (100.00 %), every
                               drawn before the run, an entry   (cam_fault_detection)        record equal to the model's
                               fault named by a record
Line and branch coverage       90 % of rtl/ each                make coverage                91.7 % of lines, 94.6 % of
                                                                                             branches over 64 of the 232
                                                                                             tests
Cover points                   Every bin hit or excluded        make coverage                292 of 296 hit, 4 excluded,
                                                                                             none missed
============================== ================================ ============================ ==================================

Cover points and coverage
=========================

The cover points are covergroups in modules under ``dv/cov``, bound into
the design by ``dv/cov/cov_bind.sv``. They read only the ports of the unit
they are bound to, so they stay valid when its internals change. Every bin
is a cover point of this plan, and every cross is a plain cross of two
coverpoints. The covergroups are listed below.

==================== ================== ============================================== ====
Covergroup           Bound into         Sampled at                                     Bins
==================== ================== ============================================== ====
cg_access_status     sno_access_arb     Each response to TAP or APB                    23
cg_access_lock       sno_access_arb     A JTAG force frees an APB lock                 1
cg_tap_capture       sno_access_cdc_tck Each Capture-DR of ACCESS                      10
cg_master_access     sno_net_master     The end of each access                         21
cg_master_drop       sno_net_master     Each NET_DROP count, by the last header seen   3
cg_node_request      sno_net_node       A request header for the node                  8
cg_node_response     sno_net_node       The status flit of its response                5
cg_node_fault        sno_net_node       NODE_DROP, NODE_STALE and NODE_REPLAY counts   3
cg_sched_down        sno_sched          Each hub-to-controller message, by kind and    10
                                        reason
cg_sched_up          sno_sched          Each controller-to-hub message                 3
cg_sched_run         sno_sched          Every cycle: budget reached, watchdog, run     4
                                        done, run error
cg_ctrl_down         sno_ctrl           Each message accepted, by kind and by crossing 14
cg_ctrl_result       sno_ctrl           Each RESULT sent                               14
cg_ctrl_done         sno_ctrl           Each DONE sent                                 3
cg_collar_op         sno_collar         Each operation of the owned collar, port type  15
                                        by kind
cg_collar_dual_port  sno_collar         Each operation on a dual-port collar, main     2
                                        port
cg_collar_owner      sno_collar         Every cycle: functional request blocked,       6
                                        grant, release, repair load, chain shift and
                                        update
cg_fifo              sno_cmp_fifo       Each push or pop, level by event               15
cg_fifo_clear        sno_cmp_fifo       Each START clear                               2
cg_bira              sno_bira           Each result, outcome by start entry            16
cg_fuse_run          sno_fuse           The end of a load or program run               7
cg_fuse_event        sno_fuse           Every cycle: bad copy, damaged record, chain   4
                                        error, OTP write
cg_sig_pass          sno_seq            The first read of each signature pass, ROM or  9
                                        pair, by port type and read latency
cg_sig_break         sno_seq            A hold or an abort inside a signature pass,    8
                                        ROM or pair
cg_sig_skip          sno_seq            A collar start that skips a SIGNATURE pair     1
                                        for want of a valid SIG_EXPECT entry
cg_sig_word          sno_seq            Each SIGNATURE pair word refused, by its first 3
                                        nonzero field
cg_sig_compare       sno_cmp_sig        Each signature compare, matched or not         2
cg_sig_session       sno_ctrl_run       Each DONE of a session refused for SIGNATURE,  2
                                        normal or in-field
cg_sig_stop          sno_ctrl_run       A stop on the nth fail while a ROM collar runs 1
cg_sig_expect        sno_ctrl_regs      Each answer to a SIG_EXPECT write              3
cg_cam_element       sno_seq            Each CAM-ML operation, by element and          18
                                        background word
cg_cam_pattern       sno_seq            Each search of M2, M4, M5 or M6 at entry 0 or  14
                                        n − 1, by pattern
cg_cam_key_bit       sno_seq            Each M3 search at key bit 0 or w − 1           2
cg_cam_latency       sno_seq            The first operation of each CAM-ML run, by SL  3
cg_cam_hold          sno_seq            A hold inside CAM-ML or inside its invalidate  2
                                        sweep
cg_cam_sweep         sno_seq            The last write of an invalidate sweep that     1
                                        wrote entries 0 to n − 1 once, in order
cg_cam_transparent   sno_seq            A CAM collar start in a transparent session,   1
                                        with pair_na
cg_cam_fail          sno_cmp            Each CAM fail record, by the field that holds  3
                                        its wrong bits
cg_cam_diag          sno_ctrl_run       A stop on the nth fail and a RESUME while a    2
                                        CAM collar runs
cg_cam_abort         sno_ctrl_run       Each ABORTED RESULT of a CAM collar after its  3
                                        sweep, by the reason it carries
cg_cam_result        sno_ctrl_run       Each RESULT of a CAM collar in a normal        3
                                        session, by verdict
==================== ================== ============================================== ====

A crossing in cg_ctrl_down is a message that the controller receives after
the message it crosses has been sent: ABORT after DONE or after a RESULT
with no grant open, GRANT after ABORT, and PAUSE, RESUME or ABORT_COLLAR
for a collar whose RESULT has been sent.

``make coverage`` runs every test of the list that is not marked ``nocov``
under Verilator (``--coverage-line --coverage-user``, assertions on) and
merges the data of the passing tests. Each testbench is built once, and
each of its tests runs once, so the verdict of a test and its counts come
from the same run. The builds and runs are parallel make targets. The data
of each test holds every line, branch and bin of its build, also those at
count zero, so code that no test reaches counts as missed. Line and branch
coverage is reported for the files of ``rtl/`` only, merged over all
instances. A branch is an arm of an ``if``, ``case`` or conditional
operator. Annotated sources are written to ``build/coverage/annotate``.

The run fails when a test fails or leaves no data, and when a target of
section 6 is missed beyond the known shortfall of ``dv/cov/shortfall.txt``.
That file gives a floor for a figure below its target and names every missed
bin with its reason, and each of its entries is also in
doc/known_issues.rst. A listed bin that is hit again is reported, so that it
can leave the list.

Exclusions are kept in ``dv/cov/exclusions.txt``, one a line with its
reason. Code between ```ifndef SYNTHESIS`` and ```endif`` is excluded
because it holds assertions only. The simulation model of the register file
macro is excluded because it stands in for a hard macro. The cross bin of a
single-port collar with a paired read is excluded because a single-port
collar never issues paired writes. The GRANT-after-ABORT crossing is
excluded because the hub never sends it, which the scheduler proof holds.
The overflowed outcome of a controller result is excluded because BIRA can
overflow only on a build whose fail list is shorter than 2·R·C, and every
top-level build has exactly 2·R·C entries. bira_unit checks that outcome on
its own build. The ALL pattern at the last entry is excluded because CAM-ML
searches for ALL only in M2, at entry 0, and that search expects every
entry to match.

``make coverage`` is part of ``make ci`` and runs 64 of the 232 tests: the
unit tests but those of the collar and transparent comparator testbenches
and of the fuse unit on the small and CAM builds, six unit tests that reach
nothing the others miss and the model checks, the ROM sessions of
ctrl_rom_sessions, 20 tests of the default top-level build, four of the CAM
sweep build and top_rom_small_client on the reduced build. ``make ci`` runs
the 166 tests marked ``nocov`` once in the simulator (``make test-rest``),
so every test of the list runs once per CI run, and ``make test`` runs the
whole list in the simulator outside CI. A top-level test runs several times slower
under Verilator with coverage than in the simulator, because Verilator
evaluates every collar in every cycle, and each Verilator build of a
testbench costs minutes of CPU time. The covered set is therefore the one
that met the targets of section 6 at release 1.1, less the tests that
reached no line, branch or bin that the rest miss (``make cov-unique``
lists the points that only the named tests reach), with the three signature
tests that alone reach some signature cover point or branch and the four
CAM tests named below. doc/known_issues.rst lists the other tests with their reasons. The cover points of transparent runs and the
period timer (dv/cov/cov_transp.sv) count the pass in which an abort is
taken (before the first pass, prediction, test with its sweep, between
pairs), the port type and read latency of each transparent collar, the flip
mask kind of each pair, the transparent verdicts and pair_na, each refusal
cause, periods started and skipped, and each skip cause.

The cover points of the CAM match-line test (dv/cov/cov_cam.sv) count
every element of CAM-ML with each background word it runs, the ALL, NONE,
LOW and HIGH patterns at entry 0 and n − 1, the first and last key bit of
M3, the search latencies 1, 2 and 3, a PAUSE inside CAM-ML, pair_na of a
CAM collar in a transparent session, and failing searches whose wrong bits
lie only in the match lines, only in the encoded address or only in the
multi-hit bit. At the controller they count a stop on the nth fail and the
RESUME after it, the PASS, FAIL and ABORTED verdicts, and an ABORTED
RESULT after the invalidate sweep for each abort kind. The kind is read
from the reason of the RESULT: ABORTED for ABORT, WATCHDOG for the
watchdog and QUIESCE_TIMEOUT for ABORT_COLLAR, which the scheduler sends
only on a quiesce timeout. The controller points are reached only in a
top-level CAM build, so top_cam_diag_stop, top_cam_abort,
top_cam_abort_collar and top_cam_watchdog run under coverage on their own
Verilator build of tb_top. The other CAM cover points are reached by the
sequencer and comparator unit tests of the CAM build.

The cover points of the signature test (dv/cov/cov_sig.sv) count ROM passes
and SIGNATURE pairs by port type and RL, a hold (PAUSE) and an abort inside
a pass of either kind, compares that match and that mismatch, a SIGNATURE
pair skipped because its SIG_EXPECT entry is not valid, and the refusals
of section 17: a SIGNATURE pair word with a nonzero background, intra-word
or order field, a session that is not transparent naming SIGNATURE (normal
and in-field START), and a SIG_EXPECT write answered BUSY or ILLEGAL. A
refused pair word is counted at the write port of the sequencer, where the
word is checked. The register block hands the sequencer accepted words
only, so the sequencer unit tests reach that bin and the top-level tests
do not. A stop on the nth fail while a ROM collar runs is counted as one
reached by a signature record, because that record is the only fail a ROM
collar makes.

The top-level tests are classes of one package (dv/tb/tb_top_pkg.sv), each
extending the environment class tb_env and selected by ``+test=NAME``, so
the code of every test is compiled once. The environment reaches the design
through the virtual interface of dv/tb/tb_top_if.sv, and the testbench
module keeps only the clocks, the design, one macro and client model per
collar, the forces that a class cannot make and the port assertions. The
macro and client models take the collar index as a port, so every instance
shares one compiled model. The model code is compiled at -O1, because at
-O0 a top-level test ran eight times slower for 60 % of the build time.

Other checks
============

The checks listed below run outside the test list. Those marked CI are
run by ``make ci``.

==================== === ==========================================================================================
Make target          CI  What it checks
==================== === ==========================================================================================
make lint            yes Lint of the default build, of each unit build that has its own file list and of the four
                         sweep builds (edge, max, min, ring), elaboration of the configuration cases of
                         dv/tests/cases, each of which must be rejected by its own cfg_check rule, and a rerun of
                         rtl/builds/rom_sig.py on every manifest ``rtl/builds/*.roms`` and its ROM images, which
                         fails when the committed generated file ``rtl/builds/*_sig.svh`` differs
make elab            yes Synthesis elaboration of the same builds for latches, loops and undriven or multiply
                         driven nets
make formal          yes Every task of the eight proofs of dv/formal, with covers that reach every property trigger
                         and bound (doc/formal.rst)
make mutants         yes Each row of dv/mutants/mutants.tsv planted in a copy of rtl/ must make its named test fail
make access-openocd  yes IDCODE and ACCESS scans through OpenOCD against the access unit
make model           no  The ring and sideband Murphi models, exhaustively at their sizes (doc/models.rst)
make gate            no  top_gate_session_ports on the RTL of the reduced build and then on its synthesized
                         netlist from X: every control output known after reset, then a JTAG and an APB session
make coverage        yes The tests of the list not marked nocov under Verilator, with line, branch and cover point
                         counting
make test-rest       yes The tests marked nocov in the simulator
make test            no  Every test of the list in the simulator
==================== === ==========================================================================================

The mutant table holds 57 rows over the units of dv/mutants/units.list,
each naming the test that must kill it. The first 30 were drawn over the
whole RTL of release 1.0. Three of them left the table when their lines were
rewritten, the last (M18) with the ROM chain table, and two rows were drawn
in place of the first two. The next ten were drawn
with ``draw.py --since 9dc5e35`` over the lines added or changed since that
release, five from the 290 control lines and five from the 123 datapath
lines of that pool. The last ten were drawn with ``draw.py 10 --since
bf0f405`` over the lines of the signature test added since release 1.1,
five from the 76 control lines and five from the 69 datapath lines. The
last ten were drawn with ``draw.py 10 --since 4120f58 --ignore-space`` over
the lines of the CAM match-line test added since release 1.2, five from the
117 control lines and five from the 76 datapath lines. The option
``--ignore-space`` leaves out lines that a change only re-indented, which
would otherwise have put two lines of the transparent sequencer in the
pool. M38 and M52 left the table when the CAM change rewrote their lines
(the BIRA input of the controller now also drops CAM records, and the ROM
flag of a collar comes from the package mask). A file
shared by several units, such as sno_misr.sv, is given to the smallest
enabled unit whose file list holds it.

The outcome of the table is summarized below.

=========== ===== ====== ========== ======
Range       Rows  Killed Equivalent Waived
=========== ===== ====== ========== ======
M01 to M32  29    23     5          1
M33 to M42  9     8      0          1
M43 to M52  9     7      2          0
M53 to M62  10    9      1          0
=========== ===== ====== ========== ======

Five of the rows M01 to M32 are proved equivalent. M07 sets the next pair
entry of the sequencer (next_entry_q) to all ones at reset. Its valid bit is
set only with a write of the entry, and the transparent flag only by a
collar start, which also writes it. The first element that a transparent
session registers from the old entry is not taken in the cycle after the
start, so the reset value reaches no output (M07.eqy, unbounded, on
controller 0 of the default build). The proof holds abort low in the cycle
of a collar start, as the controller does (assertion start_without_abort of
sno_ctrl_run.sv, checked in simulation). With abort free there, an
aborted transparent start followed by a restart shows the reset value at
the ports of the sequencer, which is why the release 1.0 proof on the
sequencer alone no longer closes.

Of the rows M33 to M42, eight were killed by the test named when they were
drawn. M42, a write to SIG_PRED or SIG_SEEN taken as OK, survived top_locks
and is killed by top_ctrl_read_only, which was added for it. M35 sets the
MISR to all ones at reset and is waived, because the first read of every
prediction and test pass clears the MISR, so the reset value reaches no
output. A proof on sno_cmp alone cannot show this, since its inputs are
free to end a pass that never began. The table has now used both of its
waivers.

Each of the rows M43 to M52 names a unit test, and seven of them were
killed by the test named when they were drawn. M45 sets the pair descriptor of a signature read to all
ones. It survived seq_sig_words, which runs no signature read, and is
killed by seq_sig_rom, both by the pair assertions of sno_seq and by a
check of the pair fields of every signature read that was added to the
sequencer signature bench for it. Two rows are proved equivalent. M46 sets
the ROM flag of the comparator at reset. The flag is loaded from the ROM
table in the first cycle after reset, and its only read waits for the end
of a signature pass, which cannot come sooner (M46.eqy, unbounded, on the
ROM build). M50 widens the write bound of the SIG_EXPECT table by one
entry. The RAM wrapper drops a write past a depth that is not a power of
two, and a table of 16 entries has no index past its depth, so the bound
changes nothing in the default, max, edge, ROM, CAM, ring and min builds
(M50.eqy, on their tables alone). The reduced build has four collars per
controller, so its table would take index 4 as entry 0. The register layer
decodes only entries below the table depth, which M50_small.eqy proves on
the controller of that build, with its other blocks kept as black boxes
(unbounded).

Each of the rows M53 to M62 names the cheapest CAM test that reaches its
line, and nine were killed by it when they were drawn (seq_cam, cmp_cam,
fuse_cam_1 and top_cam_restart). M54 sets the reset value of the CAM-ML
step counter to all ones. Every collar start loads the counter, and before
the first start the CAM-ML state is idle, so the reset value reaches no
output (M54.eqy, unbounded, on controller 1 of the CAM build). The rows
M53 to M62 took under a minute with ``JOBS=2``, the baseline runs of their
tests included.

``make mutants`` runs every row of an enabled unit, and ``ROWS`` (for
example ``ROWS=M43-M52``) keeps it to the rows named. The rows M33 to M42
took 421 s with ``JOBS=4`` on a shared host, the baseline runs of their
eight tests included. The rows M43 to M52 took 13 s with ``JOBS=2``, the
baseline runs of their six unit tests included. The mutant stage of the last
``make ci`` run on two cores ran the 59 rows then in the table in 193 s with
the baselines taken from the test stages, and found 47 killed, 8
equivalent and 2 waived, and M38 and M52 with their lines gone, which then
left the table. The status of each row is that of the last make mutants run,
recorded in the table. A row that survives fails
the run unless it is waived (at most two) or shown equivalent.

``make mutant-proofs`` reruns the proofs of the rows marked equivalent,
one eqy file per row in dv/mutants/eqy/, with further files for M26 (two)
and M50 (one). A proof passes only when every partition is proved, by
induction or by PDR, so each result is unbounded. The last run with
``JOBS=3`` on a shared host took 59 minutes. M54 failed in that run,
because its file named the CAM-ML unit without the generate block that
now holds it, and the time given is that of its rerun after the names were
corrected. With the two rows selected, ``make mutants`` found M07 and M50
surviving seq_pairs and ctrl_sig_regs.

The time of each proof is listed below.

=========== ========
Proof       Time (s)
=========== ========
M07         461
M08         145
M10         16
M13         17
M26         89
M26_default 401
M26_max     1102
M46         166
M50         281
M50_small   591
M54         35
=========== ========

Not checked
===========

The gaps listed below are known. Each is either unchecked or checked
only in part.

==================================== ==============================================================================
Item                                 State
==================================== ==============================================================================
Comparator syndrome in proof         The comparator proof covers the fail accounting only, so the first invariant
                                     rests on simulation.
Proof sizes                          The proofs hold at the small configurations of doc/formal.rst. The BIRA proof
                                     is bounded at 18 cycles and the scheduler progress bound at 28. The GRANT-
                                     after-ABORT exclusion rests on the bounded scheduler order proof and on the
                                     sva_sched.sv assertion.
Murphi model scope                   The models leave out flits, the CRC, time, the repair entry, the watchdog and
                                     the functional clients (doc/models.rst).
sva_access_arb.sv                    No file list of the test list contains it, so its properties are checked by
                                     the proof alone.
Bind modules in tb_top               The top-level file list binds no sva_*.sv module. The RTL assertions still
                                     run.
Fault detection limits               Spare cells, port-interaction faults of 2P and DP macros and retention faults
                                     are outside the measurement. The intermittent cell and the write-mask faults
                                     are not credited to any algorithm (top_mask_faults checks the latter).
RESUME after an abort                The hub never sends RESUME after ABORT_COLLAR, so the controller rule that
                                     ignores it is checked by its assertion only. The watchdog form of ABORT
                                     meeting ABORT_COLLAR is not tested.
BIRA input after a restart           top_diag_restart_bira cannot tell a replayed fail that reached BIRA twice,
                                     because BIRA ignores a stuck-at fail it holds. seq_diag and seq_diag_rand
                                     check the input flag directly.
Coverage                             make coverage leaves out the 168 tests marked nocov (doc/known_issues.rst),
                                     so code that only they reach, among them the sweep, reduced, ports-only and
                                     ring builds, is not counted.
Gate-level test                      The netlist is simulated without timing, on the reduced build only.
==================================== ==============================================================================
