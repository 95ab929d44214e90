..
   ===========================================================================
   formal.rst : formal proof results
   ===========================================================================

=============
Formal Proofs
=============

.. sectnum::

Design
======

The formal proofs cover, at small configurations, what random simulation
reaches least often: the order of grants and pops, exclusive ownership of a
macro or a controller, fail records that are never lost or duplicated, and
progress within a bound. Each proof wraps one RTL unit in a module under
dv/formal (``sno_fv_*.sv``) that builds a reduced ``sno_cfg_t`` with
``collar_entry()`` and ``perm_identity()``, constrains the inputs to what
the interface specification allows, and holds the properties. The RTL is
read with SYNTHESIS defined, so its own assertion section is left out of
the proofs.

SymbiYosys takes immediate assertions and clocked ``assert property`` of a
single expression only, so every property is written in that form in the
wrapper. The same property is written again as concurrent SVA for the
simulator, as listed in section 5.

Every proof file has a cover task that reaches the trigger of each property
(a tracked record popped behind others, own_gnt after the longest drain, a
replayed resend, a repair with both spare kinds and so on), so that no
property holds vacuously. Where a property states a bound, a cover reaches
the bound itself, so the bound is also the tightest one.

Running
=======

``make formal`` runs every task of every ``dv/formal/*.sby`` file in parallel
under build/formal, with one directory and one log per task, and prints one
line per task. A task passes only when SymbiYosys reports PASS. A timeout
(FORMAL_TIMEOUT, 900 s), a tool error or an undecided proof fails it. A task
named in dv/formal/xfail.list is a known failure, which is printed but not
counted. The last run, on the RTL with transparent March and the period
timer, passed all 22 tasks in 31 s on 8 cores. In that RTL the collar
proof expects every bit enabled for a transparent or origin-relative write,
the comparator proof reads the MISR unit as well, and the scheduler proof
leaves the period timer's inputs free. No property of transparent March
itself is proved yet (doc/known_issues.rst).

The engines are used as listed below.

============================ ==================================================
Engine                       Use
============================ ==================================================
smtbmc yices, mode prove     k-induction, unbounded
abc pdr, mode prove          Property-directed reachability, unbounded
smtbmc bitwuzla, mode bmc    Bounded, from reset to the stated depth
abc bmc3, mode bmc           Bounded, to reach a known counterexample
smtbmc yices, mode cover     Reachability of every cover statement
============================ ==================================================

Configurations
==============

The configuration and the environment of each proof are listed below.
Every proof starts from reset, and reset may be asserted again in any
cycle.

============ ============== ====================================================
Proof        Unit           Configuration and environment
============ ============== ====================================================
cmp          sno_cmp        One controller of three SP collars, 8 bits wide, at
                            RL 1, 2 and 3. Operations, read data, collar
                            changes, pops and clears are free.
cmp_fifo     sno_cmp_fifo   4 entries of 8 bits. Pushes, pops and clears are
                            free. One pushed record, picked freely, is
                            followed through the FIFO.
collar       sno_collar     8-bit collars, one task each: SP at RL 1, SP at
                            RL 3, 2P at RL 2 and DP at RL 3. Test bus,
                            functional requests and macro read data are free,
                            so a controller that sends operations too early
                            is covered.
access_arb   sno_access_arb Two controllers. Each source holds its request
                            until ready and then waits for its response. The
                            core takes a request within 2 cycles and answers
                            it within 3.
net_node     sno_net_node   Node 0 of 2. Flits come in whole packets: sop, a
                            free number of payload flits, eop, in consecutive
                            cycles. Header, payload and CRC are free. The
                            registers answer within REG_RSP_MAX cycles.
sched        sno_sched      Two controllers of two collars, weights 3, 5, 2
                            and 4. Controllers keep the sideband rules and
                            send RESULT within 4 cycles of a GRANT. Quiesce
                            timeout up to 3 cycles, watchdog up to 15, budget
                            fixed while a run is active. Acknowledges are free
                            while requested and fall at most one cycle after
                            the request. Repair entries are held at zero.
bira         sno_bira       2 spare rows, 1 spare column, fail list of 4, an
                            8-bit collar with fails in rows 0 to 3. Fails come
                            between start and finish with consistent bit
                            fields. The start entry is any legal entry,
                            applied or not.
============ ============== ====================================================

Results
=======

The result of every property in the last run is listed below. A task holds
several properties, so the run time is that of the whole task. The collar
properties run in four tasks, one per collar type, and their time is the sum
of the four. For a bounded proof the depth is the number of cycles checked
from reset. The times of the rows other than the collar rows are those of
the run before the collar's write-mask and repair properties were added.
Every task passed again in the last make formal run, in 1 to 58 s each.

============================ ============== =========== =========== ====== ========= ========
Property                     Unit           Config      Engine      Result Depth     Time (s)
============================ ============== =========== =========== ====== ========= ========
counts_balance               sno_cmp        3 x 8 bit   k-induction pass   \-        27
fifo_count_in_range          sno_cmp        3 x 8 bit   k-induction pass   \-        27
fail_count_exact             sno_cmp        3 x 8 bit   k-induction pass   \-        27
fifo_count_exact             sno_cmp        3 x 8 bit   k-induction pass   \-        27
overflow_count_exact         sno_cmp        3 x 8 bit   k-induction pass   \-        27
pop_count_exact              sno_cmp        3 x 8 bit   k-induction pass   \-        27
empty_pop_removes_nothing    sno_cmp        3 x 8 bit   k-induction pass   \-        27
count_follows_model          sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        13
tracked_inside               sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        13
pops_in_order                sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        13
test_op_needs_grant          sno_collar     4 collars   k-induction pass   \-        22
owned_op_was_accepted        sno_collar     4 collars   k-induction pass   \-        22
no_functional_while_owned    sno_collar     4 collars   k-induction pass   \-        22
functional_passes_through    sno_collar     4 collars   k-induction pass   \-        22
functional_granted_when_free sno_collar     4 collars   k-induction pass   \-        22
grant_after_drain            sno_collar     4 collars   k-induction pass   \-        22
grant_only_when_named        sno_collar     4 collars   k-induction pass   \-        22
grant_within_latency         sno_collar     4 collars   k-induction pass   \-        22
test_read_at_macro           sno_collar     4 collars   k-induction pass   \-        22
read_returns_on_time         sno_collar     4 collars   k-induction pass   \-        22
read_data_returned           sno_collar     4 collars   k-induction pass   \-        22
port_use_by_type             sno_collar     4 collars   k-induction pass   \-        22
test_write_enables           sno_collar     4 collars   k-induction pass   \-        22
pair_write_enables           sno_collar     4 collars   k-induction pass   \-        22
test_enables_only_on_writes  sno_collar     4 collars   k-induction pass   \-        22
repair_pins_need_grant       sno_collar     4 collars   k-induction pass   \-        22
repair_quiet_unless_owned    sno_collar     4 collars   k-induction pass   \-        22
repair_read_back             sno_collar     4 collars   k-induction pass   \-        22
single_grant                 sno_access_arb 2 ctrl      pdr         pass   \-        11
one_access_at_a_time         sno_access_arb 2 ctrl      pdr         pass   \-        11
response_to_open_source      sno_access_arb 2 ctrl      pdr         pass   \-        11
owner_only_forwarded         sno_access_arb 2 ctrl      pdr         pass   \-        11
run_only_owned               sno_access_arb 2 ctrl      pdr         pass   \-        11
lock_taken_only_by_force     sno_access_arb 2 ctrl      pdr         pass   \-        11
absent_locks_free            sno_access_arb 2 ctrl      pdr         pass   \-        11
access_answered_in_time      sno_access_arb 2 ctrl      pdr         pass   \-        11
jtag_served_in_time          sno_access_arb 2 ctrl      pdr         pass   \-        11
apb_served_in_time           sno_access_arb 2 ctrl      pdr         pass   \-        11
idle_grants_at_once          sno_access_arb 2 ctrl      pdr         pass   \-        11
answer_passed_on             sno_access_arb 2 ctrl      pdr         pass   \-        11
no_replay_executed           sno_net_node   node 0 of 2 pdr         pass   \-        23
no_uncached_resend_executed  sno_net_node   node 0 of 2 pdr         pass   \-        23
one_execution_per_packet     sno_net_node   node 0 of 2 pdr         pass   \-        23
executed_well_formed         sno_net_node   node 0 of 2 pdr         pass   \-        23
executed_as_sent             sno_net_node   node 0 of 2 pdr         pass   \-        23
weight_sum_matches_grants    sno_sched      2 x 2       pdr         pass   \-        61
weight_within_budget         sno_sched      2 x 2       pdr         pass   \-        61
granted_collar_quiesced      sno_sched      2 x 2       pdr         pass   \-        61
result_releases_collar       sno_sched      2 x 2       pdr         pass   \-        61
answer_only_to_admission     sno_sched      2 x 2       pdr         pass   \-        61
no_grant_after_abort_sent    sno_sched      2 x 2       bmc3        pass   20        14
grant_closed_in_time         sno_sched      2 x 2       bmc         pass   28        37
repair_covers_fail           sno_bira       2/1, F = 4  bmc         pass   18        86
spares_within_build          sno_bira       2/1, F = 4  bmc         pass   18        86
old_spares_kept              sno_bira       2/1, F = 4  bmc         pass   18        86
failed_entry_unchanged       sno_bira       2/1, F = 4  bmc         pass   18        86
status_in_entry              sno_bira       2/1, F = 4  bmc         pass   18        86
============================ ============== =========== =========== ====== ========= ========

The cover tasks of the same run are listed below. Every cover statement was
reached.

========== ============ ====== ========
Proof      Task         Result Time (s)
========== ============ ====== ========
access_arb cover        pass   7
bira       cover        pass   14
cmp        cover        pass   55
cmp_fifo   cover        pass   4
collar     dp_rl3_cover pass   9
collar     sp_rl1_cover pass   8
collar     sp_rl3_cover pass   9
collar     tp_rl2_cover pass   8
net_node   cover        pass   10
sched      cover        pass   13
========== ============ ====== ========

Simulation counterparts
=======================

The bind modules listed below hold the concurrent form of the properties.
Each binds to every instance of its unit and can be added to any file list
that contains the unit.

================= ============== ===========================================================
File              Bound to       Properties
================= ============== ===========================================================
sva_cmp_fifo.sv   sno_cmp_fifo   Counts, empty pop and pop order against a reference queue
sva_collar.sv     sno_collar     Every collar property
sva_access_arb.sv sno_access_arb Order, lock and step-by-step service properties
sva_net_node.sv   sno_net_node   Every node property
sva_sched.sv      sno_sched      Weight sum, release, answers and the message order
sva_bira.sv       sno_bira       Every BIRA property, over all failing bits of a run
================= ============== ===========================================================

The properties listed below are not repeated in a bind module, because the
RTL assertion named already checks them in simulation.

======================= ============== =====================
Property                Unit           RTL assertion
======================= ============== =====================
counts_balance          sno_cmp_fifo   counts_balance
fifo_count_in_range     sno_cmp_fifo   count_in_range
absent_locks_free       sno_access_arb absent_free_a
jtag_served_in_time     sno_access_arb no_double_pass_jtag_a
apb_served_in_time      sno_access_arb no_double_pass_apb_a
weight_within_budget    sno_sched      a_weight_budget
granted_collar_quiesced sno_sched      a_granted_quiesced
grant_closed_in_time    sno_sched      a_result_granted
======================= ============== =====================

The service bounds of access_arb and sno_sched hold only under the latency
of the environment in section 3. In simulation the arbiter is checked step
by step instead: idle_grants_at_once, answer_passed_on and the two
no_double_pass assertions of the RTL together give the bound.

Counterexample
==============

no_grant_after_abort_sent found the case below. The interface specification
(Scheduler) requires that an admission granted but not yet sent to an
aborted controller is denied with ABORTED, so that GRANT never follows ABORT
on one channel.

===== =================================================================
Cycle Event
===== =================================================================
1     RUN_START for controller 1
4     Controller 1 sends ADMIT for its collar 0
8     The acknowledge has been seen, the scheduler takes the grant
      decision, and RUN_ABORT for controller 1 arrives in the same cycle
9     ABORT and the GRANT answer are both owed to controller 1
10    ABORT is sent first
11    GRANT is sent, with the weight held until the controller's
      ABORTED RESULT
===== =================================================================

The scheduler now turns a GRANT that is owed but not yet sent into
DENY(ABORTED) when its controller is aborted, and releases the weight and
the quiesce request when that denial leaves on the channel. The proof model
and sva_sched.sv release a collar on such a denial as well. The property
passes to depth 20, and the scheduler unit test passes at seeds 1 to 4 with
40 random rounds and sva_sched.sv in its file list. Without the late GRANT a
grant is now held at most 7 cycles in the proof environment, so the bound of
grant_closed_in_time was lowered from 10 to 8 cycles, which its cover reaches.

Limits
======

The proofs run at the sizes of section 3 and say nothing beyond them. The
comparator proof covers the fail accounting but not the syndrome, so the
rule that a fail is recorded exactly when the read data differs is left to
simulation. The BIRA proof is bounded at 18 cycles, which holds maps of up
to about five fails, and its rows are limited to four. The scheduler
progress bound is checked to 28 cycles only, and the time an admission
waits for its answer is not proved, because it grows with the grants held
by the other controller.
