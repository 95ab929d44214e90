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
counted. There are 27 tasks. On the RTL in which the paired write has no
origin path, the collar and seq tasks passed in the times listed in section
4. The other tasks were last run on the RTL with transparent March and the
period timer, where all 22 tasks then present passed in 31 s on 8 cores.
The comparator proof reads the MISR unit as well, and the scheduler proof
leaves the period timer's inputs free.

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
                            RL 3, 2P at RL 2, DP at RL 3 and ROM at RL 2.
                            Test bus, functional requests and macro read data
                            are free, so a controller that sends operations
                            too early is covered, and so is every descriptor,
                            with desc.transp and desc.origin set or clear on
                            the main and the paired operation. The ROM is
                            also sent writes, paired writes and repair
                            writes, which it must drop. It has no cover task,
                            because it reaches none of the write and repair
                            covers.
seq          sno_seq        One controller of three 8-bit collars of 4 words
                            (SP at RL 1, 2P at RL 2, DP at RL 3) and a ROM of
                            4 words at RL 2, one task per read latency. Up to
                            two pairs of MATS+ or SIGNATURE with a solid or
                            intra-word background, written while the
                            sequencer is idle. Session type, collar start,
                            the SIG_EXPECT valid bit, hold and abort are
                            free. No user program, no scrambling, no
                            restart, one read per group.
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
properties run in five tasks, one per collar type, and the seq properties
in three, one per read latency. Their time is the longest of those tasks.
For a bounded proof the depth is the number of cycles checked from reset.
The collar times were measured with three to eight tasks running at once on
the shared 8 cores, and the seq times and the seq and cmp cover times in a
make ci run on 8 cores, after the signature reads were added. The other rows
give the times of the run before the collar's write-mask and repair
properties were added. The collar ROM rows were measured with one task
running at a time.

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
test_op_needs_grant          sno_collar     5 collars   k-induction pass   \-        25
owned_op_was_accepted        sno_collar     5 collars   k-induction pass   \-        25
no_functional_while_owned    sno_collar     5 collars   k-induction pass   \-        25
functional_passes_through    sno_collar     5 collars   k-induction pass   \-        25
functional_granted_when_free sno_collar     5 collars   k-induction pass   \-        25
grant_after_drain            sno_collar     5 collars   k-induction pass   \-        25
grant_only_when_named        sno_collar     5 collars   k-induction pass   \-        25
grant_within_latency         sno_collar     5 collars   k-induction pass   \-        25
test_read_at_macro           sno_collar     5 collars   k-induction pass   \-        25
read_returns_on_time         sno_collar     5 collars   k-induction pass   \-        25
read_data_returned           sno_collar     5 collars   k-induction pass   \-        25
port_use_by_type             sno_collar     5 collars   k-induction pass   \-        25
test_write_enables           sno_collar     5 collars   k-induction pass   \-        25
pair_write_enables           sno_collar     5 collars   k-induction pass   \-        25
test_enables_only_on_writes  sno_collar     5 collars   k-induction pass   \-        25
repair_pins_need_grant       sno_collar     5 collars   k-induction pass   \-        25
repair_quiet_unless_owned    sno_collar     5 collars   k-induction pass   \-        25
repair_read_back             sno_collar     5 collars   k-induction pass   \-        25
test_write_data              sno_collar     5 collars   k-induction pass   \-        25
pair_write_data              sno_collar     5 collars   k-induction pass   \-        25
origin_register              sno_collar     5 collars   k-induction pass   \-        25
rom_macro_read_only          sno_collar     ROM, RL 2   k-induction pass   \-        7
rom_functional_write_refused sno_collar     ROM, RL 2   k-induction pass   \-        7
rom_chain_passes_by          sno_collar     ROM, RL 2   k-induction pass   \-        7
origin_write_spaced          sno_seq        4 x 4 words bmc3        pass   34        106
pair_never_origin            sno_seq        4 x 4 words bmc3        pass   34        106
signature_read_only          sno_seq        4 x 4 words bmc3        pass   34        106
rom_never_written            sno_seq        4 x 4 words bmc3        pass   34        106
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

The cover tasks are listed below with the time of their last run. Every
cover statement was reached.

========== ============ ====== ========
Proof      Task         Result Time (s)
========== ============ ====== ========
access_arb cover        pass   7
bira       cover        pass   14
cmp        cover        pass   48
cmp_fifo   cover        pass   4
collar     dp_rl3_cover pass   24
collar     sp_rl1_cover pass   23
collar     sp_rl3_cover pass   21
collar     tp_rl2_cover pass   24
seq        cover        pass   134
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
sva_seq.sv        sno_seq        origin_write_spaced and pair_never_origin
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

Transparent March
=================

The rule that an origin-relative write never reaches the macro before the
origin read of its address has landed is proved in two parts. The seq proof
checks at the sequencer's output, to the bound given in section 8, that
every origin-relative write, of a test pass or of the restore sweep, comes
RL + 1 cycles or more after the last origin read, and that this read was of
the same address. Holds and aborts
are free, so a PAUSE between the read and its write and the completion of
an interrupted address are included. The collar proof then shows, with the
test bus free, that the origin register loads on the edge that ends cycle
t + 1 + RL for an origin read accepted in cycle t, holds its value until the
next origin read, and that an origin-relative write accepted in cycle t'
reaches the macro in t' + 1 with the register XOR its pattern and every bit
enabled. The controller sends the sequencer's operations to the test bus
through one register in every cycle, so the spacing is kept, but the
controller is not part of either proof.

The collar model of the register takes the macro's read data XOR the read's
pattern. It is compared with the register only while the last origin read
carried desc.transp, as every origin read of a transparent session does.

The paired operation is covered on both sides. pair_never_origin shows that
the sequencer never sets desc.origin on a paired operation, and
pair_write_data and pair_write_enables show that the collar writes the pair's
own pattern under its own mask whatever desc.origin and the origin register
hold.

no_functional_while_owned already shows that no functional request is
granted while own names the collar or own_gnt is high. The test bus is free
in that proof, so it holds for transparent descriptors, origin reads and
writes, a restore sweep and a test bus left idle under PAUSE, and no new
property was needed. The cover points listed below show that these cases are
reached.

=============================== ================================================
Cover                           Reached
=============================== ================================================
cover_origin_write              An origin-relative write of a loaded, nonzero
                                register
cover_sweep_step                An origin read, RL idle cycles and the write of
                                the same address, as in the restore sweep, with
                                a functional request refused
cover_paused_write              An origin-relative write after more than RL + 1
                                idle owned cycles, each with a functional
                                request refused
cover_pair_beside_origin        A paired write in the cycle of an origin-relative
                                write (DP only)
cover_release_after_transparent A functional grant in the first cycle after the
                                release of a collar that ran transparent
                                operations
cover_origin_write (seq)        A test pass write exactly RL + 1 cycles after its
                                origin read
cover_held_write                A test pass write more than RL + 1 cycles after
                                its origin read
cover_sweep_write               A restore sweep write at RL 3
=============================== ================================================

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

The seq proof is bounded at 34 cycles from reset on collars of 4 words,
below MIN_DEPTH. The first origin read of a test pass can come at cycle 18,
so the bound covers the prediction pass, the first element of a MATS+ test
pass and the first address of the second at RL 1, the first three addresses
at RL 3, and the first writes of a restore sweep after an abort early in
the test pass, but not a whole sweep. March C-, March SS,
user programs, scrambling, restarts, more than two pairs and longer collars
are left to simulation, where sva_seq.sv checks both properties in every
sequencer unit test. An unbounded proof by PDR did not close within 8
minutes. Whether the controller keeps own high through the restore sweep and
a PAUSE, and the spacing at the test bus itself, are checked by the
top-level transparent tests only.
