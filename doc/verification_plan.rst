..
   ===========================================================================
   verification_plan.rst : tests, cover points and coverage targets
   ===========================================================================

=================
Verification Plan
=================

.. sectnum::

Design
======

Sinoite-MBIST is verified against the interface specification by
self-checking testbenches. Each testbench has its own reference model or an
independent implementation, written from the specification, and compares
every result with it. The hardest units (network, scheduler, redundancy
analysis, register access, sequencer, comparator and collar) have unit
testbenches, and the top-level testbench drives sno_top through its JTAG
and APB ports with macro and client models.

The tests that count are the lines of the test list (``dv/tests.list``).
``make test`` runs them under the simulator, and ``make coverage`` runs the
same list under Verilator with the cover point modules of ``dv/cov`` bound
into the design. A testbench that exists but has no line in the list
verifies nothing in this plan.

Tests
=====

The tests of the list are given below, grouped by testbench. Every test has
a fixed seed. A test whose init field names a module starts that module
from random state. A test marked xfail is in the known-issues list.

===================== ================ ===================================================
Tests                 Testbench        What they check
===================== ================ ===================================================
net_seed1, net_seed2, tb_net           Three rings (0, 1 and 3 repeater stages) against a
net_node_rand,                         scoreboard: every status, one fault on every
net_master_rand                        header, payload, CRC and framing bit, bursts of 1
                                       to 16 bits, LINK, stale flits, node and core
                                       resets, refused resends, lost first sends, the
                                       node-down limit and random corrupted traffic
sched_unit_1,         tb_sched         Scheduler, hub registers and repair table with
sched_unit_2                           stub controllers: power-on run, arrival order,
                                       oversized collar, quiesce timeout, pause and
                                       resume, RUN_ABORT in every admission state,
                                       watchdog, BUSY rules, random runs
bira_unit,            tb_bira          Directed repair cases and random fail maps for
bira_unit_rand,                        five builds against an exhaustive allocator
bira_unit_maps17
seq_bg, seq_loader,   tb_seq           Background expander, loader legality and commit
seq_builtin,                           reasons, built-in algorithms, pair lists, user
seq_pairs, seq_user,                   programs with repeat, pause and interaction, hold,
seq_hold, seq_abort,                   abort and the whole set from random state
seq_all_rand
access_all,           tb_access        IDCODE, BYPASS, TAP and APB accesses, PSTRB,
access_rand_init                       PENDING and OVERRUN, locks and lock rejects, TAP
                                       and APB contention, trst and core reset in mid
                                       access, an access in the first cycle after reset
fuse_unit_1 to        tb_fuse          Power-up load (empty, records, superseded, one bad
fuse_unit_3                            copy, both bad, copies differ, blank copy A, chain
                                       faults), program and verify, OTP full, random
                                       damage, load time
collar_unit,          tb_collar        Functional and test traffic on every port type,
collar_unit_rinit                      ownership handover, repair register
ram_unit              tb_ram           RAM wrapper
cmp_unit,             tb_cmp           Comparator, FIFO and counters, repeat-read groups,
cmp_unit_rinit                         pops under traffic
tb_model_check        tb_model_check   Reference and macro models against each other
top_jtag_mats,        tb_top           sno_top through JTAG and APB with macro and client
top_jtag_mats_rand,                    models: MATS+ runs, injected faults, geometries,
top_apb_mats,                          the 16,384-word cycle count, the last address of
top_faults_mats,                       the 1,536-word collar, FIFO overflow, quiesce
top_march_geometries,                  timeout and rerun, ABORT crossings, budget, ring
top_cycles_16k,                        corruption and BIRA
top_last_addr_1536,
top_overflow,
top_quiesce_timeout_rerun,
top_abort_cross,
top_budget,
top_ring_corrupt,
top_bira_mats
top_resets,           tb_top           Resets and locks at the top level (xfail)
top_locks
fault_detection       tb_fault         The 4,000-fault detection run (xfail)
===================== ================ ===================================================

Features
========

Each feature of the interface specification is listed below with the tests
that check it and the cover points that show it was reached. "None" means
that no test of the list checks the feature. A family name (net, sched,
bira, seq, access, fuse, collar, cmp, top) stands for the tests of that
testbench.

Register access and resets
--------------------------

The access features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Configuration rules (cfg_check)           None                          None
Core reset alone, access in the first     access, net, top_resets       cg_node_response.not_ready,
cycle after it                            (xfail)                       cg_tap_capture.not_ready
TAP reset alone                           access                        cg_tap_capture.idle
Status codes per source                   access, top                   cg_access_status
APB4 slave (wait state, PSLVERR, PSTRB)   access, top_apb_mats          cg_access_status
TAP instructions and ACCESS register      access                        cg_tap_capture
rules (PENDING, OVERRUN, IDLE, NOT_READY)
Arbitration and locks, JTAG force         access, top_locks (xfail)     cg_access_status, cg_access_lock
========================================= ============================= ==================================

Registers
---------

The register features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
RUN_START, RUN_ABORT, RUN_STATUS, BUSY    sched, top                    cg_sched_down, cg_sched_run
BUDGET, QUIESCE_TIMEOUT, WATCHDOG,        sched, top_budget,            cg_sched_run
WEIGHT_SUM                                top_quiesce_timeout_rerun
INT_STATUS, INT_ENABLE, irq_o, error_o    sched, top_ring_corrupt       cg_sched_run
NET_RETRY, NET_LINK, NET_DROP             net, top_ring_corrupt         cg_master_access, cg_master_drop
REPAIR read-back                          sched, fuse                   None
LOCK_STATUS, LOCK_CTRL, LOCK_EVENT        access, top_locks (xfail)     cg_access_lock
FUSE_CTRL, FUSE_STATUS, FUSE_WARN         fuse                          cg_fuse_run, cg_fuse_event
Controller window, pair entries, element  seq_loader, top               None
words, PROG_COMMIT checks
RESULT and ALLOC registers                top                           cg_ctrl_result
FIFO_POP, FIFO_HIGH and the fail counters cmp, top_overflow             cg_fifo
========================================= ============================= ==================================

Test network
------------

The network features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Links, packets and CRC-16                 net, top_ring_corrupt         cg_node_request
Master resend on timeout or bad CRC,      net, top_ring_corrupt         cg_master_access
retry limit and LINK
Node-down limit                           net                           cg_master_access.node_down
Master drops                              net, top_ring_corrupt         cg_master_drop
Node execution rules and drops            net, top_ring_corrupt         cg_node_fault, cg_node_response
Node cache, replay and NOT_READY resend   net, top_ring_corrupt         cg_node_request, cg_node_fault,
                                                                        cg_node_response
Stale flits during a response             net                           cg_node_fault
========================================= ============================= ==================================

Scheduler and sideband
----------------------

The scheduler features are listed below. The sched tests use stub
controllers, so they check the hub side of the sideband only.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Admission in arrival order, budget        sched, top_budget             cg_sched_down, cg_sched_run
denial, weight sum
Quiesce handshake and timeout             sched,                        cg_sched_down
                                          top_quiesce_timeout_rerun
PAUSE, RESUME and ABORT_COLLAR            sched                         cg_sched_down
RUN_ABORT over queued, waiting and        sched, top_abort_cross        cg_sched_down
granted admissions
Run watchdog                              sched                         cg_sched_down, cg_sched_run
Power-on run                              sched                         cg_sched_down
Controller side of the sideband and the   top_abort_cross               cg_ctrl_down
crossings of the ordering table
Collar results and session errors         top                           cg_ctrl_result, cg_ctrl_done
========================================= ============================= ==================================

March execution, collar and comparator
--------------------------------------

The features of the controller datapath are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Built-in algorithms and user programs     seq, top_jtag_mats,           None
                                          top_march_geometries
Operation order without idle cycles       seq, top_cycles_16k           None
Address sweep, row-fast and column-fast,  seq, top_march_geometries,    None
scrambling                                top_last_addr_1536
Backgrounds                               seq_bg, seq_pairs             None
Port interaction                          seq_user, collar              cg_collar_op, cg_collar_dual_port
Test bus ownership and functional path    collar, top                   cg_collar_owner
Test bus operations per port type         collar, top                   cg_collar_op
Fail records, FIFO, overflow and counters cmp, top_overflow,            cg_fifo, cg_fifo_clear
                                          top_faults_mats
Diagnosis (stop-on-nth-fail, restart,     seq_all_rand, cmp             None
repeat-read filter)
========================================= ============================= ==================================

Repair and fuses
----------------

The repair features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Redundancy analysis against an            bira                          cg_bira
exhaustive allocator
Repair table update rules                 sched, top_bira_mats          None
Verify pass after new spares              top_bira_mats                 cg_ctrl_result.repaired
Fuse load, program and verify             fuse                          cg_fuse_run, cg_fuse_event
Repair chain load and check               fuse, collar                  cg_collar_owner, cg_fuse_event
========================================= ============================= ==================================

Targets, invariants and corner cases
------------------------------------

The stated targets, the invariants and the corner cases are listed below.

========================================= ============================= ==================================
Item                                      Tests                         Cover points
========================================= ============================= ==================================
Cycle efficiency of March C- and March SS top_cycles_16k                None
Fault detection over 4,000 faults         fault_detection (xfail)       None
Repair analysis agreement over 2,000 maps bira                          cg_bira
Robustness with corrupted packets and     None (ring corruption alone   cg_master_access, cg_node_fault
fuse damage within 2 ms                   in net and top_ring_corrupt,
                                          fuse damage alone in fuse)
A fail is recorded exactly when the read  cmp, top_faults_mats          cg_fifo
differs
FIFO entries plus overflow equal the      cmp, top_overflow             cg_fifo
fails
A repair covers every fail within the     bira, top_bira_mats           cg_bira
spares
No test access without a grant            collar, top                   cg_collar_owner
Last address of a 1,536-word memory       top_last_addr_1536            None
March SS read, write, read at RL 3        None                          None
A cell failing one read in three          cmp (repeat-read groups)      None
A fuse record with one bad copy           fuse                          cg_fuse_event.bad_copy
Quiesce timeout mid-element and rerun     top_quiesce_timeout_rerun     cg_sched_down.deny_timeout
========================================= ============================= ==================================

Ordering
--------

The rows of the specification's ordering table are listed below.

========================================= ============================= ==================================
Meeting                                   Tests                         Cover points
========================================= ============================= ==================================
TAP and APB on one register               access (contend)              cg_access_status
Update-DR while an access is pending      access (pending)              cg_tap_capture.overrun
Two fails on one row back to back         cmp                           None
Fail while the FIFO is full with a pop    cmp                           cg_fifo.full_x_push_and_pop
A FIFO_POP request resent on the ring     net, top_ring_corrupt         cg_node_fault.replay
ABORT crossing a GRANT                    sched, top_abort_cross        cg_ctrl_down.grant_after_abort
ABORT crossing a RESULT                   sched, top_abort_cross        cg_ctrl_down.abort_after_result
PAUSE, RESUME or ABORT_COLLAR crossing a  sched (hub side)              cg_ctrl_down
RESULT
Functional and test request on one collar collar                        cg_collar_owner.blocked
RUN_START and a lock change               None                          None
========================================= ============================= ==================================

Cover points
========================================= ============================= ==================================
Configuration rules (cfg_check)           None                          None
Core reset alone, access in the first     net_seed1, net_seed2,         cg_node_response.not_ready
cycle after it                            net_node_rand, net_master_rand
TAP reset alone                           None                          None
Status codes per source                   None                          cg_access_status
APB4 slave (wait state, PSLVERR, PSTRB)   None                          cg_access_status
TAP instructions and ACCESS register      None                          cg_tap_capture
rules (PENDING, OVERRUN, IDLE, NOT_READY)
Arbitration and locks, JTAG force         None                          cg_access_status, cg_access_lock
========================================= ============================= ==================================

Registers
---------

The register features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
RUN_START, RUN_ABORT, RUN_STATUS, BUSY    sched_unit_1, sched_unit_2    cg_sched_down, cg_sched_run
BUDGET, QUIESCE_TIMEOUT, WATCHDOG,        sched_unit_1, sched_unit_2    cg_sched_run
WEIGHT_SUM
INT_STATUS, INT_ENABLE, irq_o, error_o    sched_unit_1, sched_unit_2    cg_sched_run
(run and watchdog sources)
INT_LINK, NET_RETRY, NET_LINK, NET_DROP   net_seed1, net_seed2,         cg_master_access, cg_master_drop
(master counters)                         net_node_rand, net_master_rand
REPAIR read-back                          sched_unit_1, sched_unit_2    None
LOCK_STATUS, LOCK_CTRL, LOCK_EVENT        None                          cg_access_lock
FUSE_CTRL, FUSE_STATUS, FUSE_WARN         None                          cg_fuse_run, cg_fuse_event
Controller window, pair entries, element  None                          None
words, PROG_COMMIT checks
RESULT and ALLOC registers                None                          cg_ctrl_result
FIFO_POP, FIFO_HIGH and the fail counters None                          cg_fifo
========================================= ============================= ==================================

Test network
------------

The network features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Links, packets and CRC-16                 net_seed1, net_seed2,         cg_node_request
                                          net_node_rand, net_master_rand
Master resend on timeout or bad CRC,      net_seed1, net_seed2,         cg_master_access
retry limit and LINK                      net_node_rand, net_master_rand
Node-down limit                           net_seed1, net_seed2,         cg_master_access.node_down
                                          net_node_rand, net_master_rand
Master drops                              net_seed1, net_seed2,         cg_master_drop
                                          net_node_rand, net_master_rand
Node execution rules and drops            net_seed1, net_seed2,         cg_node_fault, cg_node_response
                                          net_node_rand, net_master_rand
Node cache, replay and NOT_READY resend   net_seed1, net_seed2,         cg_node_request, cg_node_fault,
                                          net_node_rand, net_master_rand cg_node_response
Stale flits during a response             net_seed1, net_seed2,         cg_node_fault
                                          net_node_rand, net_master_rand
========================================= ============================= ==================================

Scheduler and sideband
----------------------

The scheduler features are listed below. The sched tests use stub
controllers, so they check the hub side of the sideband only.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Admission in arrival order, budget        sched_unit_1, sched_unit_2    cg_sched_down, cg_sched_run
denial, weight sum
Quiesce handshake and timeout             sched_unit_1, sched_unit_2    cg_sched_down
PAUSE, RESUME and ABORT_COLLAR            sched_unit_1, sched_unit_2    cg_sched_down
RUN_ABORT over queued, waiting and        sched_unit_1, sched_unit_2    cg_sched_down
granted admissions
Run watchdog                              sched_unit_1, sched_unit_2    cg_sched_down, cg_sched_run
Power-on run                              sched_unit_1, sched_unit_2    cg_sched_down
Controller side of the sideband and the   None                          cg_ctrl_down
crossings of the ordering table
Collar results and session errors         None                          cg_ctrl_result, cg_ctrl_done
========================================= ============================= ==================================

March execution, collar and comparator
--------------------------------------

The features of the controller datapath are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Built-in algorithms and user programs     None                          None
Operation order without idle cycles       None                          None
Address sweep, row-fast and column-fast,  None                          None
scrambling
Backgrounds                               None                          None
Port interaction                          None                          cg_collar_op, cg_collar_dual_port
Test bus ownership and functional path    None                          cg_collar_owner
Test bus operations per port type         None                          cg_collar_op
Fail records, FIFO, overflow and counters None                          cg_fifo, cg_fifo_clear
========================================= ============================= ==================================

Repair and fuses
----------------

The repair features are listed below.

========================================= ============================= ==================================
Feature                                   Tests                         Cover points
========================================= ============================= ==================================
Redundancy analysis against an            bira_unit, bira_unit_rand,    cg_bira
exhaustive allocator                      bira_unit_maps17
Repair table update rules                 sched_unit_1, sched_unit_2    None
Verify pass after new spares              None                          cg_ctrl_result.repaired
Fuse load, program and verify             None                          cg_fuse_run, cg_fuse_event
Repair chain load and check               None                          cg_collar_owner, cg_fuse_event
========================================= ============================= ==================================

Targets, invariants and corner cases
------------------------------------

The stated targets, the invariants and the corner cases are listed below.

========================================= ============================= ==================================
Item                                      Tests                         Cover points
========================================= ============================= ==================================
Cycle efficiency of March C- and March SS None                          None
Fault detection over 4,000 faults         None                          None
Repair analysis agreement over 2,000 maps bira_unit, bira_unit_rand,    cg_bira
                                          bira_unit_maps17
Robustness with corrupted packets and     None (ring corruption alone   cg_master_access, cg_node_fault
fuse damage                               in the net tests)
A fail is recorded exactly when the read  None                          cg_fifo
differs
FIFO entries plus overflow equal the      None                          cg_fifo
fails
A repair covers every fail within the     bira_unit, bira_unit_rand,    cg_bira
spares                                    bira_unit_maps17
No test access without a grant            None                          cg_collar_owner
Last address of a 1,536-word memory       None                          None
March SS read, write, read at RL 3        None                          None
A cell failing one read in three          None                          None
A fuse record with one bad copy           None                          cg_fuse_event.bad_copy
Quiesce timeout mid-element and rerun     sched_unit_1, sched_unit_2    cg_sched_down.deny_timeout
                                          (scheduler side only)
========================================= ============================= ==================================

Ordering
--------

The rows of the specification's ordering table are listed below.

========================================= ============================= ==================================
Meeting                                   Tests                         Cover points
========================================= ============================= ==================================
TAP and APB on one register               None                          cg_access_status
Update-DR while an access is pending      None                          cg_tap_capture.overrun
Two fails on one row back to back         None                          None
Fail while the FIFO is full with a pop    None                          cg_fifo.full_x_push_and_pop
A FIFO_POP request resent on the ring     net_seed1, net_seed2,         cg_node_fault.replay
                                          net_node_rand, net_master_rand
ABORT crossing a GRANT                    sched_unit_1, sched_unit_2    cg_ctrl_down.grant_after_abort
                                          (hub side)
ABORT crossing a RESULT                   sched_unit_1, sched_unit_2    cg_ctrl_down.abort_after_result
                                          (hub side)
PAUSE, RESUME or ABORT_COLLAR crossing a  sched_unit_1, sched_unit_2    cg_ctrl_down
RESULT                                    (hub side)
Functional and test request on one collar None                          cg_collar_owner.blocked
RUN_START and a lock change               None                          None
========================================= ============================= ==================================

Cover points
============

The cover points are covergroups in modules under ``dv/cov``, bound into
the design by ``dv/cov/cov_bind.sv``. They read only the ports of the unit
they are bound to, so they stay valid when its internals change. Every bin
of every covergroup is a cover point of this plan, and every cross is a
plain cross of two coverpoints. The covergroups are listed below.

==================== ================== ================================= ======
Covergroup           Bound into         Sampled at                        Bins
==================== ================== ================================= ======
cg_access_status     sno_access_arb     Each response to TAP or APB       23
cg_access_lock       sno_access_arb     A JTAG force frees an APB lock    1
cg_tap_capture       sno_access_cdc_tck Each Capture-DR of ACCESS         10
cg_master_access     sno_net_master     The end of each access            21
cg_master_drop       sno_net_master     Each NET_DROP count, by the last  3
                                        header seen
cg_node_request      sno_net_node       A request header for the node     8
cg_node_response     sno_net_node       The status flit of its response   5
cg_node_fault        sno_net_node       NODE_DROP, NODE_STALE and         3
                                        NODE_REPLAY counts
cg_sched_down        sno_sched          Each hub-to-controller message,   10
                                        by kind and reason
cg_sched_up          sno_sched          Each controller-to-hub message    3
cg_sched_run         sno_sched          Every cycle: budget reached,      4
                                        watchdog, run done, run error
cg_ctrl_down         sno_ctrl           Each message accepted, by kind    14
                                        and by crossing
cg_ctrl_result       sno_ctrl           Each RESULT sent                  14
cg_ctrl_done         sno_ctrl           Each DONE sent                    3
cg_collar_op         sno_collar         Each operation of the owned       15
                                        collar, port type by kind
cg_collar_dual_port  sno_collar         Each operation on a dual-port     2
                                        collar, main port
cg_collar_owner      sno_collar         Every cycle: functional request   6
                                        blocked, grant, release, repair
                                        load, chain shift and update
cg_fifo              sno_cmp_fifo       Each push or pop, level by event  15
cg_fifo_clear        sno_cmp_fifo       Each START clear                  2
cg_bira              sno_bira           Each result, outcome by start     16
                                        entry
cg_fuse_run          sno_fuse           The end of a load or program run  7
cg_fuse_event        sno_fuse           Every cycle: bad copy, damaged    4
                                        record, chain error, OTP write
==================== ================== ================================= ======

A crossing in cg_ctrl_down is a message that the controller receives after
the message it crosses has been sent: ABORT after DONE or after a RESULT
with no grant open, GRANT after ABORT, and PAUSE, RESUME or ABORT_COLLAR
for a collar whose RESULT has been sent.

Coverage
========

``make coverage`` builds every test of the list with Verilator
(``--coverage-line --coverage-user``, assertions on), runs it and merges
the data of the passing tests with ``verilator_coverage``. A catalog build
of sno_top in the default configuration adds every line, branch and bin at
count zero, so that code that no test instantiates is counted as missed.
Line and branch coverage is reported for the files of ``rtl/`` only, per
file and in total, merged over all instances. A branch is an arm of an
``if``, ``case`` or conditional operator. The work area is
``build/coverage``, with annotated sources in ``build/coverage/annotate``.

The targets are listed below. The run fails when one is missed.

==================== =========================================================
Measure              Target
==================== =========================================================
Lines of rtl/        90 %
Branches of rtl/     90 %
Cover points         Every bin hit or excluded
==================== =========================================================

Exclusions are kept in ``dv/cov/exclusions.txt``, one a line with its
reason. Code between ```ifndef SYNTHESIS`` and ```endif`` is excluded
because it holds assertions and their helpers only. The simulation model of
the register file macro is excluded because it stands in for a hard macro.
The cross bin of a single-port collar with a paired read is excluded
because a single-port collar never issues paired writes.

A test that fails is not merged, and the run then fails. Note that
net_master_rand fails under Verilator at time zero: Verilator's random
start state covers the testbench as well as sno_net_master, so the ring
monitor sees a clock edge with random flits before the reset falls.

Results
=======

The run of ``make coverage`` on this list was stopped after the first 16
tests (net, sched, bira and seven seq tests). The figures below were
reported by ``dv/cov/report.py`` from the data of the 15 of them that
passed and the catalog, so the remaining tests of the list (access, fuse,
collar, ram, cmp, seq_all_rand and every top test) are not in them. The
full run has not been measured.

===================================== ==========================================
Measure                               Result
===================================== ==========================================
Lines of rtl/                         52.9 %
Branches of rtl/                      46.2 %
Cover points                          63 of 189 hit, 1 excluded, 125 missed
Build time of one testbench           4 to 8 minutes on a loaded machine
Build time of the catalog             3 to 5 minutes
===================================== ==========================================
