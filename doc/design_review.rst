=============
Design Review
=============

.. sectnum::

Method
======

The architecture was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. They worked
concrete cases through the plan step by step and reported faults they could
show with a failing case. A second reading of the plan added cases R-01 to
R-06. Each case, its severity, the fix and the test or run that covers it
are listed below. Test names are those of dv/tests.list, proofs those of
make formal, and models those of make model.

Findings
========

The findings of the first review are listed below.

===== ======== ============================================================= ============================================================= ==============================
Id    Severity Failing case                                                  Fix                                                           Covered by
===== ======== ============================================================= ============================================================= ==============================
DR-01 high     A row fused to a spare row with a stuck bit reads the spare,  Spares are FREE, USED or BAD and the entry says whether it is   bira_unit (stuck bit in an
               the fail lands in an allocated row and is ignored, so the     applied. A fail in an applied spare is entered as an ordinary  applied spare row), formal
               memory is called repairable. A two-bit fail with one bit in   fail at its row and IO and the spare becomes BAD only when the bira.bounded, top_bira_mats
               a repaired column was dropped whole.                          analysis must replace it. Filtering is per failing bit.
DR-02 high     A chain load after an in-system run switches a collar's       The chain updates collars only at the power-up load, before    collar_unit (update stage
               redundancy pins while its client uses the memory.             repair-ready. Later repairs are written over the test bus      written only while owned),
                                                                             while the collar is owned.                                     top testbench pin monitor
DR-03 high     An abort crosses a grant in flight, so the grant is never     Each admission ends in one grant or denial, each grant in one  top_abort_cross, sched_unit_1
               answered and the quiesce and weight are held. A watchdog      result. Weight and quiesce are released only on the result or  and 2, formal sched.safety and
               abort crossing a result releases the weight twice.            a denial. Weight-sum assertion.                                sched.order, Murphi sideband
DR-04 high     A core reset shorter than one TCK leaves the TAP request      Tagged handshake. A request already high when the core leaves  access_all (rst_sweep),
               high and a FIFO pop executes after reset. After a TAP reset   reset gets NOT_READY. A request that falls during execution    top_resets
               the old result is taken for the new access.                   has its result discarded.
DR-05 high     A controller read is not done by the next Capture-DR, so a    Capture reports PENDING. Update-DR while pending is refused    access_all, access-openocd
               stale result is captured and a back-to-back Update-DR tears   and sets OVERRUN. Poll flag launches nothing.
               the access word.
DR-06 high     Restart-from-address after a stop reads cells already         Replay from the first element with compare, FIFO and BIRA      top_diag_restart, seq_diag
               rewritten, giving false fails that spend spares and reach     input suppressed until the restart point. Results are
               the OTP.                                                      DIAGNOSTIC and never replace the repair table.
DR-07 high     A must-repair check against thresholds recomputed with the    Per fail only its own row and columns are checked against      bira_unit (the DR-07 map and
               remaining spares calls a repairable map unrepairable. The     Rs0 and Cs0. The cascade and the exhaustive assignment run in  2,000 random maps against an
               cascade does not fit in one cycle.                            the final search.                                              exhaustive allocator)
DR-08 high     The 5n MATS+ misses 1-to-0 transition faults but the          The 5n MATS+ is credited with SAF only. The six-operation      fault_detection, with the
               reference document credits MATS+ with them.                   listing runs as a user program credited with SAF and TF.       credit table of fault_coverage.rst
DR-09 medium   A paired write to the next address refreshes a cell before    The paired write goes to the previous address in sweep order   seq_user, top_port_interaction
               its own read and hides faults.                                with the value the element left. Built-ins do not set the
                                                                             flag.
DR-10 medium   A stop inside a repeat-read group splits the group on resume. A stop takes effect only at the end of a group.                seq_diag, top_diag_repeat
DR-11 medium   8 × 16 collars need 128 repair entries but the table had 64.  NUM_CTRL × COLLARS_PER_CTRL entries behind a RAM wrapper.       make lint and make elab on the
                                                                                                                                            max sweep build (8 × 16)
DR-12 medium   Scramble on and off name one wordline by two row addresses    BIRA, table and OTP use the row address driven to the macro.   top_scramble_both_ways
               and spend two spares.                                                                                                        
DR-13 medium   Copy A of a record reads blank, so all later records are      A slot is blank only when both copies are blank.               fuse_unit_1 to 3
               dropped.
DR-14 medium   After a core reset the node's cached sequence number equals   The node cache has a valid bit that reset clears.              net_seed1 and 2, formal
               the master's first, so the first access is not executed.                                                                     net_node.prove, Murphi ring
DR-15 medium   The budget is lowered below the queue head during a run.      BUDGET writes are BUSY during a run.                           sched_unit_1, top_budget
DR-16 low      A chain stuck at 1 passes a one-bit marker.                   Mixed marker and a CRC behind the data.                        fuse_unit_1 to 3 (chain stuck
                                                                                                                                            at 0 and at 1)
DR-17 low      Diagnosis writes to a stopped controller are rejected BUSY.   DIAG registers of a stopped controller can be written.         top_diag_stop, seq_diag
===== ======== ============================================================= ============================================================= ==============================

Second reading
==============

The cases found by the second reading are listed below.

===== ======== ============================================================= ============================================================= ==============================
Id    Severity Failing case                                                  Fix                                                           Covered by
===== ======== ============================================================= ============================================================= ==============================
R-01  high     A must-repair row marks a spare USED, the quiesce             An ABORTED result never changes the repair table, and the     top_abort_after_repair,
               acknowledge is lost and the ABORTED result replaces the       controller writes the granted entry back into the collar's    top_abort_cross,
               entry. The rerun treats the row as covered and returns a      update stage before it releases an aborted collar.            sched_unit_1
               broken memory as repaired.
R-02  high     A port-interaction element is skipped on a single-port        On a single-port collar the element runs its main operations  top_port_interaction, seq_user
               collar, its writes never happen and the next element fails    without paired writes, and the result says interaction was
               every read of a good memory.                                  not applied.
R-03  high     A new broken wordline crosses an applied spare column. Its    A fail in an applied spare is entered as an ordinary fail, so  bira_unit (crossing-spare
               fail in the spare marks the healthy spare BAD and the memory  a crossing spare can cover it. The spare becomes BAD only when case)
               is called unrepairable.                                       the analysis must replace that line.
R-04  high     A TAP access finishes between a Capture-DR that reported      An Update-DR whose capture reported PENDING is refused and    access_all (finish_in_shift)
               PENDING and the Update-DR, so the next access replaces its    sets OVERRUN, and the result stays for the next capture.
               result before it was read.
R-05  medium   A reset synchronizer on trst_n makes the TAP miss the first   TAP state machine and IR are reset directly by trst_n with    access_all (TMS 0,1,1,0,0
               TCK edges after reset and fall out of step.                   TMS high at release. The synchronized release is used only     after trst release),
                                                                             behind them.                                                   access-openocd
R-06  medium   The controller cannot learn that a quiesce acknowledge fell   PAUSE, RESUME and ABORT_COLLAR sideband messages, with the     sched_unit_1 and 2,
               or returned, and an abort ends the whole run.                 timeout in the hub. Crossing a result they are ignored.        top_quiesce_timeout_rerun,
                                                                                                                                            Murphi sideband
===== ======== ============================================================= ============================================================= ==============================

The cycle budget of the plan was recomputed through the pipeline stages.
top_cycles_16k measures March C- at 10n + 24 and March SS at 22n + 24 from
grant to result on the 16,384-word collar at read latency 2.
