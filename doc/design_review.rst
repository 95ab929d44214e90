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
are listed below. A case marked "not covered" has no test yet, and the
known-issues list carries it.

Findings
========

The findings of the first review are listed below.

===== ======== ============================================================= ============================================================= ============================
Id    Severity Failing case                                                  Fix                                                           Covered by
===== ======== ============================================================= ============================================================= ============================
DR-01 high     A row fused to a spare row with a stuck bit reads the spare,  Spares are FREE, USED or BAD and the entry says whether it is   Not covered: BIRA and the
               the fail lands in an allocated row and is ignored, so the     applied. A fail in an applied spare is entered as an ordinary  verify pass are not built
               memory is called repairable. A two-bit fail with one bit in   fail at its row and IO and the spare becomes BAD only when the
               a repaired column was dropped whole.                          analysis must replace it. Filtering is per failing bit.
DR-02 high     A chain load after an in-system run switches a collar's       The chain updates collars only at the power-up load, before    collar unit test (repair
               redundancy pins while its client uses the memory.             repair-ready. Later repairs are written over the test bus      register write only while
                                                                             while the collar is owned.                                     owned)
DR-03 high     An abort crosses a grant in flight, so the grant is never     Each admission ends in one grant or denial, each grant in one  sched unit test, top test
               answered and the quiesce and weight are held. A watchdog      result. Weight and quiesce are released only on the result or  abort_cross, Murphi sideband
               abort crossing a result releases the weight twice.            a denial. Weight-sum assertion.                                model
DR-04 high     A core reset shorter than one TCK leaves the TAP request      Tagged handshake. A request already high when the core leaves  access unit test, top test
               high and a FIFO pop executes after reset. After a TAP reset   reset gets NOT_READY. A request that falls during execution    resets
               the old result is taken for the new access.                   has its result discarded.
DR-05 high     A controller read is not done by the next Capture-DR, so a    Capture reports PENDING. Update-DR while pending is refused    access unit test
               stale result is captured and a back-to-back Update-DR tears   and sets OVERRUN. Poll flag launches nothing.
               the access word.
DR-06 high     Restart-from-address after a stop reads cells already         Replay from the first element with compare, FIFO and BIRA      Not covered: diagnosis modes
               rewritten, giving false fails that spend spares and reach     input suppressed until the restart point. Results are          are not built
               the OTP.                                                      DIAGNOSTIC and never replace the repair table.
DR-07 high     A must-repair check against thresholds recomputed with the    Per fail only its own row and columns are checked against      Not covered: BIRA is not
               remaining spares calls a repairable map unrepairable. The     Rs0 and Cs0. The cascade and the exhaustive assignment run in  built
               cascade does not fit in one cycle.                            the final search.
DR-08 high     The 5n MATS+ misses 1-to-0 transition faults but the          The 5n MATS+ is credited with SAF only. The six-operation      Not covered: the fault
               reference document credits MATS+ with them.                   listing runs as a user program credited with SAF and TF.       detection measurement is not
                                                                                                                                            built
DR-09 medium   A paired write to the next address refreshes a cell before    The paired write goes to the previous address in sweep order   seq unit test (interaction
               its own read and hides faults.                                with the value the element left. Built-ins do not set the      element)
                                                                             flag.
DR-10 medium   A stop inside a repeat-read group splits the group on resume. A stop takes effect only at the end of a group.                Not covered: repeat-read is
                                                                                                                                            not built
DR-11 medium   8 × 16 collars need 128 repair entries but the table had 64.  NUM_CTRL × COLLARS_PER_CTRL entries behind a RAM wrapper.       make elab and lint on the
                                                                                                                                            default build
DR-12 medium   Scramble on and off name one wordline by two row addresses    BIRA, table and OTP use the row address driven to the macro.   Not covered: BIRA is not
               and spend two spares.                                                                                                        built
DR-13 medium   Copy A of a record reads blank, so all later records are      A slot is blank only when both copies are blank.               Not covered: the fuse unit is
               dropped.                                                                                                                     not built
DR-14 medium   After a core reset the node's cached sequence number equals   The node cache has a valid bit that reset clears.              net unit test, Murphi ring
               the master's first, so the first access is not executed.                                                                     model
DR-15 medium   The budget is lowered below the queue head during a run.      BUDGET writes are BUSY during a run.                           sched unit test
DR-16 low      A chain stuck at 1 passes a one-bit marker.                   Mixed marker and a CRC behind the data.                        Not covered: the chain load
                                                                                                                                            is not built
DR-17 low      Diagnosis writes to a stopped controller are rejected BUSY.   DIAG registers of a stopped controller can be written.         Not covered: diagnosis modes
                                                                                                                                            are not built
===== ======== ============================================================= ============================================================= ============================

Second reading
==============

The cases found by the second reading are listed below.

===== ======== ============================================================= ============================================================= ============================
Id    Severity Failing case                                                  Fix                                                           Covered by
===== ======== ============================================================= ============================================================= ============================
R-01  high     A must-repair row marks a spare USED, the quiesce             An ABORTED result never changes the repair table, and the     Not covered: BIRA is not
               acknowledge is lost and the ABORTED result replaces the       controller writes the granted entry back into the collar's    built. The write-back on
               entry. The rerun treats the row as covered and returns a      update stage before it releases an aborted collar.            abort is in the run control.
               broken memory as repaired.
R-02  high     A port-interaction element is skipped on a single-port        On a single-port collar the element runs its main operations  seq unit test (interaction on
               collar, its writes never happen and the next element fails    without paired writes, and the result says interaction was    SP)
               every read of a good memory.                                  not applied.
R-03  high     A new broken wordline crosses an applied spare column. Its    A fail in an applied spare is entered as an ordinary fail, so  Not covered: BIRA is not
               fail in the spare marks the healthy spare BAD and the memory  a crossing spare can cover it. The spare becomes BAD only when built
               is called unrepairable.                                       the analysis must replace that line.
R-04  high     A TAP access finishes between a Capture-DR that reported      An Update-DR whose capture reported PENDING is refused and    access unit test
               PENDING and the Update-DR, so the next access replaces its    sets OVERRUN, and the result stays for the next capture.
               result before it was read.
R-05  medium   A reset synchronizer on trst_n makes the TAP miss the first   TAP state machine and IR are reset directly by trst_n with    access unit test
               TCK edges after reset and fall out of step.                   TMS high at release. The synchronized release is used only
                                                                             behind them.
R-06  medium   The controller cannot learn that a quiesce acknowledge fell   PAUSE, RESUME and ABORT_COLLAR sideband messages, with the     sched unit test, top test
               or returned, and an abort ends the whole run.                 timeout in the hub. Crossing a result they are ignored.        quiesce_timeout_rerun,
                                                                                                                                            Murphi sideband model
===== ======== ============================================================= ============================================================= ============================
