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
``collar_entry()``, ``cam_entry()`` and ``perm_identity()``, constrains the
inputs to what the interface specification allows, and holds the
properties. The RTL is read with SYNTHESIS defined, so its own assertion
section is left out of the proofs.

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
counted. There are 39 tasks, 10 of them for the CAM feature. In the last
run, ``make formal JOBS=2`` on a machine of 8 cores that other work kept at
a load of 10 to 12, all of them passed in 444 s, with 857 s of task time.
The longest task was seq.rl2 at 141 s, and the CAM tasks took 6 s to 42 s
(seq_cam.cover). Every task stays far below the timeout. The task times
given below are those of this run, so they are longer than on an idle
machine. The comparator proof reads the MISR unit as well, and the
scheduler proof leaves the period timer's inputs free.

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
                            changes, pops and clears are free. The sig task
                            holds the collar while the comparator is busy and
                            leaves signature reads unchecked, as the
                            controller and the sequencer do. The cam tasks
                            take CAM collars of 16 x 8 at SL 1, 17 x 8 at SL 2
                            and 20 x 9 at SL 3, hold the collar while the
                            comparator is busy and answer every search at SL
                            with a free response word.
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
collar_cam   sno_collar     CAM collars of 16 x 8 at SL 1, 17 x 8 at SL 2 and
                            16 x 9 at SL 3, one task each, beside an SP
                            collar. Test bus, functional requests, macro
                            search outputs and chain strobes are free, so
                            pair, origin and repair operations and operations
                            sent before own_gnt are all tried.
seq          sno_seq        One controller of three 8-bit collars of 4 words
                            (SP at RL 1, 2P at RL 2, DP at RL 3) and a ROM of
                            4 words at RL 2, one task per read latency, so the
                            RL 2 task takes the 2P collar and the ROM. Up to
                            two pairs of MATS+ or SIGNATURE with a solid or
                            intra-word background, written while the
                            sequencer is idle. Session type, collar start,
                            the SIG_EXPECT valid bit, hold and abort are
                            free. No user program, no scrambling, no
                            restart, one read per group.
seq_cam      sno_seq        One controller of a CAM of 16 x 8 at SL 1 and an SP
                            collar of 4 words. Up to two MATS+ pairs with a
                            solid background, written while the sequencer is
                            idle. Collar start, session type, hold, abort and
                            restart are free, but a collar starts only while
                            the sequencer is idle and never with an abort or
                            a restart, and only the CAM runs transparent.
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
                            RUN_DONE is checked only while no RUN_START has
                            named a running controller, which the hub refuses.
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
in three, one per read latency. The collar_cam properties run in three
tasks, one per search latency. Their time is the longest of those tasks,
and the collar ROM rows give the time of the ROM task alone. The cmp
signature properties run in the sig task and the CAM record properties in
the cam task. The seq_cam properties are proved by PDR in the prove task
and also checked to 30 cycles by the bmc task, which took 24 s. For a
bounded proof the depth is the number of cycles checked from reset.
run_done_at_run_end was added to the safety task after that run. On the
RTL before the run-done check masked the controllers started in the same
cycle, it failed at depth 7, where the last DONE of a run meets a
RUN_START of its finished member. On the present RTL the safety task,
with it, proved in 36 s in ``make ci`` on eight cores.

============================ ============== =========== =========== ====== ========= ========
Property                     Unit           Config      Engine      Result Depth     Time (s)
============================ ============== =========== =========== ====== ========= ========
counts_balance               sno_cmp        3 x 8 bit   k-induction pass   \-        6
fifo_count_in_range          sno_cmp        3 x 8 bit   k-induction pass   \-        6
fail_count_exact             sno_cmp        3 x 8 bit   k-induction pass   \-        6
fifo_count_exact             sno_cmp        3 x 8 bit   k-induction pass   \-        6
overflow_count_exact         sno_cmp        3 x 8 bit   k-induction pass   \-        6
pop_count_exact              sno_cmp        3 x 8 bit   k-induction pass   \-        6
empty_pop_removes_nothing    sno_cmp        3 x 8 bit   k-induction pass   \-        6
record_at_read_stage         sno_cmp        3 x 8 bit   k-induction pass   \-        10
compare_record_at_pass_end   sno_cmp        3 x 8 bit   k-induction pass   \-        10
signature_read_records_once  sno_cmp        3 x 8 bit   k-induction pass   \-        10
count_follows_model          sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        3
tracked_inside               sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        3
pops_in_order                sno_cmp_fifo   4 x 8 bit   pdr         pass   \-        3
test_op_needs_grant          sno_collar     5 collars   k-induction pass   \-        9
owned_op_was_accepted        sno_collar     5 collars   k-induction pass   \-        9
no_functional_while_owned    sno_collar     5 collars   k-induction pass   \-        9
functional_passes_through    sno_collar     5 collars   k-induction pass   \-        9
functional_granted_when_free sno_collar     5 collars   k-induction pass   \-        9
grant_after_drain            sno_collar     5 collars   k-induction pass   \-        9
grant_only_when_named        sno_collar     5 collars   k-induction pass   \-        9
grant_within_latency         sno_collar     5 collars   k-induction pass   \-        9
test_read_at_macro           sno_collar     5 collars   k-induction pass   \-        9
read_returns_on_time         sno_collar     5 collars   k-induction pass   \-        9
read_data_returned           sno_collar     5 collars   k-induction pass   \-        9
port_use_by_type             sno_collar     5 collars   k-induction pass   \-        9
test_write_enables           sno_collar     5 collars   k-induction pass   \-        9
pair_write_enables           sno_collar     5 collars   k-induction pass   \-        9
test_enables_only_on_writes  sno_collar     5 collars   k-induction pass   \-        9
no_write_without_bus_write   sno_collar     5 collars   k-induction pass   \-        9
repair_pins_need_grant       sno_collar     5 collars   k-induction pass   \-        9
repair_quiet_unless_owned    sno_collar     5 collars   k-induction pass   \-        9
repair_read_back             sno_collar     5 collars   k-induction pass   \-        9
test_write_data              sno_collar     5 collars   k-induction pass   \-        9
pair_write_data              sno_collar     5 collars   k-induction pass   \-        9
origin_register              sno_collar     5 collars   k-induction pass   \-        9
rom_macro_read_only          sno_collar     ROM, RL 2   k-induction pass   \-        5
rom_functional_write_refused sno_collar     ROM, RL 2   k-induction pass   \-        5
rom_chain_passes_by          sno_collar     ROM, RL 2   k-induction pass   \-        5
origin_write_spaced          sno_seq        4 x 4 words bmc3        pass   34        141
pair_never_origin            sno_seq        4 x 4 words bmc3        pass   34        141
signature_read_only          sno_seq        4 x 4 words bmc3        pass   34        141
rom_never_written            sno_seq        4 x 4 words bmc3        pass   34        141
signature_pass_read_only     sno_seq        4 x 4 words bmc3        pass   34        141
cut_pass_issues_nothing      sno_seq        4 x 4 words bmc3        pass   34        141
single_grant                 sno_access_arb 2 ctrl      pdr         pass   \-        2
one_access_at_a_time         sno_access_arb 2 ctrl      pdr         pass   \-        2
response_to_open_source      sno_access_arb 2 ctrl      pdr         pass   \-        2
owner_only_forwarded         sno_access_arb 2 ctrl      pdr         pass   \-        2
run_only_owned               sno_access_arb 2 ctrl      pdr         pass   \-        2
lock_taken_only_by_force     sno_access_arb 2 ctrl      pdr         pass   \-        2
absent_locks_free            sno_access_arb 2 ctrl      pdr         pass   \-        2
access_answered_in_time      sno_access_arb 2 ctrl      pdr         pass   \-        2
jtag_served_in_time          sno_access_arb 2 ctrl      pdr         pass   \-        2
apb_served_in_time           sno_access_arb 2 ctrl      pdr         pass   \-        2
idle_grants_at_once          sno_access_arb 2 ctrl      pdr         pass   \-        2
answer_passed_on             sno_access_arb 2 ctrl      pdr         pass   \-        2
no_replay_executed           sno_net_node   node 0 of 2 pdr         pass   \-        6
no_uncached_resend_executed  sno_net_node   node 0 of 2 pdr         pass   \-        6
one_execution_per_packet     sno_net_node   node 0 of 2 pdr         pass   \-        6
executed_well_formed         sno_net_node   node 0 of 2 pdr         pass   \-        6
executed_as_sent             sno_net_node   node 0 of 2 pdr         pass   \-        6
weight_sum_matches_grants    sno_sched      2 x 2       pdr         pass   \-        39
weight_within_budget         sno_sched      2 x 2       pdr         pass   \-        39
granted_collar_quiesced      sno_sched      2 x 2       pdr         pass   \-        39
result_releases_collar       sno_sched      2 x 2       pdr         pass   \-        39
answer_only_to_admission     sno_sched      2 x 2       pdr         pass   \-        39
run_done_at_run_end          sno_sched      2 x 2       pdr         pass   \-        36
no_grant_after_abort_sent    sno_sched      2 x 2       bmc3        pass   20        6
grant_closed_in_time         sno_sched      2 x 2       bmc         pass   28        25
repair_covers_fail           sno_bira       2/1, F = 4  bmc         pass   18        39
spares_within_build          sno_bira       2/1, F = 4  bmc         pass   18        39
old_spares_kept              sno_bira       2/1, F = 4  bmc         pass   18        39
failed_entry_unchanged       sno_bira       2/1, F = 4  bmc         pass   18        39
status_in_entry              sno_bira       2/1, F = 4  bmc         pass   18        39
test_op_needs_grant          sno_collar_cam 3 CAMs      k-induction pass   \-        7
owned_op_was_accepted        sno_collar_cam 3 CAMs      k-induction pass   \-        7
no_functional_while_owned    sno_collar_cam 3 CAMs      k-induction pass   \-        7
functional_granted_when_free sno_collar_cam 3 CAMs      k-induction pass   \-        7
functional_passes_through    sno_collar_cam 3 CAMs      k-induction pass   \-        7
functional_response          sno_collar_cam 3 CAMs      k-induction pass   \-        7
grant_after_drain            sno_collar_cam 3 CAMs      k-induction pass   \-        7
grant_within_latency         sno_collar_cam 3 CAMs      k-induction pass   \-        7
test_write_content           sno_collar_cam 3 CAMs      k-induction pass   \-        7
test_search_key              sno_collar_cam 3 CAMs      k-induction pass   \-        7
response_on_time             sno_collar_cam 3 CAMs      k-induction pass   \-        7
response_data                sno_collar_cam 3 CAMs      k-induction pass   \-        7
no_repair_response           sno_collar_cam 3 CAMs      k-induction pass   \-        7
cam_write_or_search          sno_seq        CAM 16 x 8  pdr         pass   \-        20
cam_transparent_quiet        sno_seq        CAM 16 x 8  pdr         pass   \-        20
cam_transparent_na           sno_seq        CAM 16 x 8  pdr         pass   \-        20
cam_normal_applicable        sno_seq        CAM 16 x 8  pdr         pass   \-        20
sweep_in_order               sno_seq        CAM 16 x 8  pdr         pass   \-        20
sweep_whole_before_done      sno_seq        CAM 16 x 8  pdr         pass   \-        20
sweep_flagged                sno_seq        CAM 16 x 8  pdr         pass   \-        20
search_records_once          sno_cmp        3 CAMs      k-induction pass   \-        19
search_record_fields         sno_cmp        3 CAMs      k-induction pass   \-        19
============================ ============== =========== =========== ====== ========= ========

The cover tasks are listed below with the time of their last run. Every
cover statement was reached.

========== ============= ====== ========
Proof      Task          Result Time (s)
========== ============= ====== ========
access_arb cover         pass   2
bira       cover         pass   3
cmp        cover         pass   34
cmp        sig_cover     pass   7
cmp        cam_cover     pass   15
cmp_fifo   cover         pass   1
collar     dp_rl3_cover  pass   9
collar     sp_rl1_cover  pass   7
collar     sp_rl3_cover  pass   8
collar     tp_rl2_cover  pass   8
collar_cam cam_sl1_cover pass   5
collar_cam cam_sl3_cover pass   4
seq        cover         pass   107
seq_cam    cover         pass   42
net_node   cover         pass   3
sched      cover         pass   8
========== ============= ====== ========

Simulation counterparts
=======================

The bind modules listed below hold the concurrent form of the properties.
Each binds to every instance of its unit and can be added to any file list
that contains the unit.

================= ============== ===========================================================
File              Bound to       Properties
================= ============== ===========================================================
sva_cmp_fifo.sv   sno_cmp_fifo   Counts, empty pop and pop order against a reference queue
sva_collar.sv     sno_collar     Every collar property but no_write_without_bus_write
sva_seq.sv        sno_seq        origin_write_spaced, pair_never_origin and the seq_cam
                                 properties but cam_write_or_search
sva_access_arb.sv sno_access_arb Order, lock and step-by-step service properties
sva_net_node.sv   sno_net_node   Every node property
sva_sched.sv      sno_sched      Weight sum, release, answers, the message order and the run end
sva_bira.sv       sno_bira       Every BIRA property, over all failing bits of a run
================= ============== ===========================================================

The properties listed below are not repeated in a bind module, because the
RTL assertion named already checks them in simulation.

=========================== ============== ===========================
Property                    Unit           RTL assertion
=========================== ============== ===========================
counts_balance              sno_cmp_fifo   counts_balance
fifo_count_in_range         sno_cmp_fifo   count_in_range
absent_locks_free           sno_access_arb absent_free_a
jtag_served_in_time         sno_access_arb no_double_pass_jtag_a
apb_served_in_time          sno_access_arb no_double_pass_apb_a
weight_within_budget        sno_sched      a_weight_budget
granted_collar_quiesced     sno_sched      a_granted_quiesced
grant_closed_in_time        sno_sched      a_result_granted
no_write_without_bus_write  sno_collar     no_write_without_bus_write
signature_read_only         sno_seq        a_signature_read_only
rom_never_written           sno_seq        a_rom_never_written
signature_pass_read_only    sno_seq        a_signature_pass_read_only
cut_pass_issues_nothing     sno_seq        a_signature_cut_quiet
record_at_read_stage        sno_cmp        record_at_read_stage
compare_record_at_pass_end  sno_cmp        compare_record_at_pass_end
signature_read_records_once sno_cmp        signature_read_records_once
owned_op_was_accepted (CAM) sno_collar_cam cam_write_from_bus,
                                           cam_search_from_bus
test_op_needs_grant (CAM)   sno_collar_cam ungranted_stays_off
cam_write_or_search         sno_seq        a_cam_write_or_search
search_records_once         sno_cmp        cam_search_records_once
search_record_fields        sno_cmp        cam_search_record_fields
=========================== ============== ===========================

The sno_cmp assertions are written once per read latency, in the generate
block g_record_stage, because they look back RL + 5 cycles. The RTL
assertions run in every unit and top-level test that holds the unit, so
the signature properties are also checked across the controller in the
top-level ROM and signature tests.

The service bounds of access_arb and sno_sched hold only under the latency
of the environment in section 3. In simulation the arbiter is checked step
by step instead: idle_grants_at_once, answer_passed_on and the two
no_double_pass assertions of the RTL together give the bound.

Transparent March
=================

The rule that an origin-relative write never reaches the macro before the
origin read of its address has landed is proved in two parts. The seq proof
checks at the sequencer's output, to the bound given in section 10, that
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

Signature pass
==============

A signature pass must not write the memory it reads, and it makes at most
one fail record, at its compare. Both rules are proved in parts, as the
transparent rules are.

The seq proof shows that while a signature pass is open, from its first read
to its last, the sequencer issues signature reads only
(signature_pass_read_only), and that each is a read with no paired
operation, no descriptor and no check (signature_read_only). The controller
puts the sequencer's operation on the test bus through one register, and an
assertion of sno_ctrl checks in simulation that the bus carries no write and
no paired operation while a pass is open there. The collar proof shows, with
the test bus free, that a granted collar writes its macro only in the cycle
after it accepted a test write or a paired operation
(no_write_without_bus_write). no_functional_while_owned already keeps
functional requests off the macro while the collar is owned, so no write
reaches a macro port during a pass. A ROM collar never drives a write,
whatever the test bus and the functional client send (rom_macro_read_only),
and the sequencer sends it signature reads only (rom_never_written), which
the RL 2 task of the seq proof checks on the ROM of its configuration.

The seq proof also shows that once an abort comes while a pass is open, the
sequencer issues nothing until the next collar starts
(cut_pass_issues_nothing), so a cut pass never issues its last read. The sig
task of the cmp proof then shows three properties. Every record belongs to
the read in its record stage, which a read on the test bus in cycle t
reaches in cycle t + 5 + RL (record_at_read_stage). A compare record belongs
to the last read of a signature pass or of a transparent test pass
(compare_record_at_pass_end). A signature read makes no record unless it is
the last of its pass, and there it makes the compare record only
(signature_read_records_once). The reads of one pass reach the record stage
in different cycles and only the last may record, so a completed pass makes
at most one record and a cut pass makes none.

The sig task assumes that the collar does not change while the comparator
is busy and that signature reads are not checked. The controller keeps the
collar from its grant until the comparator has drained, and
signature_read_only shows the second. The cover points listed below show
that the cases of these properties are reached.

========================= ======================================================
Cover                     Reached
========================= ======================================================
cover_read_run            A granted test read after a read, with a functional
                          write request refused (collar, RAM tasks)
cover_rom_last            The last read of a ROM pass
cover_paused_signature    A signature read with hold high inside its pass
cover_cut_signature       An abort in the cycle of a signature read inside its
                          pass
cover_signature_record    A record in the record stage of a signature read
cover_record_after_cut    A record of a signature read after a pass was cut by
                          the start of the next
========================= ======================================================

CAM match-line test
===================

Four rules of the CAM feature are proved at 16 entries, each in the unit
that makes it hold, and each is also asserted in simulation. The rules, the
proof tasks and the concurrent assertions are listed below.

=========================== ========================= =============================================
Rule                        Proof (task)              Simulation
=========================== ========================= =============================================
A CAM collar receives only  collar_cam (cam_sl1 to    sno_collar_cam cam_write_from_bus,
writes and searches at its  cam_sl3):                 cam_search_from_bus, ungranted_stays_off,
macro                       owned_op_was_accepted,    sno_seq a_cam_write_or_search, and the
                            test_op_needs_grant.      CAM operation assertion of sno_ctrl
                            seq_cam (bmc, prove):
                            cam_write_or_search
In a transparent session a  seq_cam (bmc, prove):     sva_seq cam_transparent_quiet_a,
CAM collar receives no      cam_transparent_quiet,    cam_transparent_na_a,
operation                   cam_transparent_na,       cam_normal_applicable_a, sno_ctrl
                            cam_normal_applicable     cam_transparent_quiet
After an abort every entry  seq_cam (bmc, prove):     sva_seq cam_sweep_in_order_a,
is written invalid exactly  sweep_in_order,           cam_sweep_whole_before_done_a,
once before the RESULT      sweep_whole_before_done,  cam_sweep_flagged_a, sno_ctrl
                            sweep_flagged             cam_sweep_before_result
Each failing search makes   cmp (cam):                sno_cmp cam_search_records_once,
exactly one record          search_records_once,      cam_search_record_fields
                            search_record_fields
=========================== ========================= =============================================

The collar proof leaves the test bus, the functional port and the macro's
search outputs free. It shows that ports a and b and the redundancy pins
stay at zero, that an owned collar writes or searches its macro only in the
cycle after it accepted a test write or search from the bus, and that
without own_gnt only granted functional requests reach the macro. Pair,
origin and repair operations are sent as well and are dropped. The seq
proof shows that every operation the sequencer issues for a CAM is a write
or a checked search, with no pair, signature, port B, origin or
transparent bit, and that BIRA is never told of it.

The sequencer decides applicability when the collar starts. In a
transparent session a CAM collar gets no operation and ends with pair_na
set, and in a normal session pair_na is never set for it. The controller
assertion cam_transparent_quiet checks the same at the test bus in the
top-level tests.

The sweep is proved at the sequencer's output. An abort taken before the
last CAM-ML operation has left the sequencer is followed only by
invalidating writes (cam_valid 0) to entries 0, 1 and so on, one per
operation, with restore and busy high and done low until all 16 have been
issued. done is raised only after the sixteenth, so no entry is skipped or
written twice. The RESULT is sent by the controller after the drain, which
is not part of any proof. The assertion cam_sweep_before_result of sno_ctrl
closes that gap in simulation. It counts the trailing run of invalidating
writes of entries 0, 1 and so on at the test bus and requires, at the
RESULT of a CAM-ML run cut before its last operation, verdict ABORTED and a
run of exactly n. Any other operation restarts the count, so the
interleaved writes of M6 never reach n. It runs in top_cam_abort,
top_cam_abort_collar and top_cam_watchdog. The sequencer's own assertions
in sva_seq.sv run in the sequencer unit tests, seq_cam, seq_cam_abort and
seq_cam_rand among them.

The cam task of the cmp proof follows each search from issue with its
pattern and index, builds the good CAM's word with ``cam_expect``, and
compares it with the free response word over ``cmp_width``. A record comes
exactly three cycles after a wrong response (RL + 5 after the issue), never
otherwise, with cam set, row the index of the search and col 0. The
simulation form in sno_cmp keeps its own delay line of the issued searches,
apart from the comparator's expected-data path, and checks every CAM
search in the cmp_cam and top_cam tests.

Each assertion was shown to fail by planting one fault in a scratch copy of
the RTL and running the tests and proof tasks named below. The copies were
discarded afterwards.

A CAM collar has no port a or b, so a fault that drives port a with its test
operations can no longer be planted and has no row.

============================== ============================================ ==========================
Fault                          Tests failed, by the assertion               Proof failed
============================== ============================================ ==========================
CAM-ML run in a transparent    top_cam_transparent (cam_transparent_quiet), seq_cam bmc,
session                        seq_cam and seq_cam_rand                     cam_transparent_quiet
                               (cam_transparent_quiet_a)
Sweep stops one entry short    top_cam_abort (cam_sweep_before_result),     seq_cam bmc,
                               seq_cam_abort (cam_sweep_in_order_a,         sweep_whole_before_done
                               cam_sweep_whole_before_done_a)
Failing search at index 0 not  cmp_cam (cam_search_records_once)            cmp cam,
recorded                                                                    search_records_once
============================== ============================================ ==========================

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
CAM proofs cover 16 to 20 entries and 8 or 9 bits, and larger CAMs, other
widths and the controller between the sequencer and the collar are left to
the assertions of section 8 in simulation. The comparator proof covers the
fail accounting but not the syndrome, so the rule that a fail is recorded
exactly when the read data differs is left to simulation, except for CAM
searches, where the cam task proves it. The BIRA proof is bounded at 18
cycles, which holds maps of up to about five fails, and its rows are
limited to four. The scheduler progress bound is checked to 28 cycles only,
and the time an admission waits for its answer is not proved, because it
grows with the grants held by the other controller.

The seq proof is bounded at 34 cycles from reset on collars of 4 words,
below MIN_DEPTH. The first origin read of a test pass can come at cycle 18,
so the bound covers the prediction pass, the first element of a MATS+ test
pass and the first address of the second at RL 1, the first three addresses
at RL 3, and the first writes of a restore sweep after an abort early in
the test pass, but not a whole sweep. March C-, March SS, user programs,
scrambling, restarts, more than two pairs and longer collars are left to
simulation, where sva_seq.sv checks both origin properties in every
sequencer unit test. The same bound holds a whole ROM pass of 8 reads, whose last read can
come at cycle 12, and signature reads of the second pair. Signature passes
on collars of MIN_DEPTH words or more are checked by the sequencer's
assertions in simulation. An unbounded proof by PDR did not close within 8
minutes. Whether the controller keeps own high through the restore sweep and
a PAUSE, and the spacing at the test bus itself, are checked by the
top-level transparent tests only. In the same way the controller's test bus
stage, which joins the seq proof to the collar and cmp proofs of a signature
pass, is checked in simulation and not proved.
