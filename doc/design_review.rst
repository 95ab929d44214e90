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
R-06. The repair readback and recovery, the bit-write-enable test, the BIRA
bound of a restart replay and the sideband message window were reviewed the
same way when they were added, which gave cases R-07 to R-14. Each case, its
severity, the fix and the test or run that covers it are listed below. Test
names are those of dv/tests.list, proofs those of make formal, and models
those of make model.

Findings
========

The findings of the first review are listed below.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
DR-01 high     A row fused to a spare row with a stuck bit reads the  Spares are FREE, USED or BAD and the entry says        bira_unit (stuck bit in an
               spare, the fail lands in an allocated row and is       whether it is applied. A fail in an applied spare is   applied spare row), formal
               ignored, so the memory is called repairable. A two-bit entered as an ordinary fail at its row and IO and the  bira.bounded, top_bira_mats
               fail with one bit in a repaired column was dropped     spare becomes BAD only when the analysis must replace
               whole.                                                 it. Filtering is per failing bit.
DR-02 high     A chain load after an in-system run switches a         The chain updates a collar only with its own table     collar_unit (update stage
               collar's redundancy pins while its client uses the     entry. Later repairs are written over the test bus     written only while owned),
               memory.                                                while the collar is owned and granted.                 formal collar,
                                                                                                                             top_readback_reload
DR-03 high     An abort crosses a grant in flight, so the grant is    Each admission ends in one grant or denial, each grant top_abort_cross, sched_unit_1
               never answered and the quiesce and weight are held. A  in one result. Weight and quiesce are released only on and 2, formal sched.safety and
               watchdog abort crossing a result releases the weight   the result or a denial. Weight-sum assertion.          sched.order, Murphi sideband
               twice.
DR-04 high     A core reset shorter than one TCK leaves the TAP       Tagged handshake. A core reset of any length between   access_all (rst_sweep),
               request high and a FIFO pop executes after reset.      a TAP launch and its answer ends the access            top_resets,
               After a TAP reset the old result is taken for the new  NOT_READY, and a launch in reset or on the first four  top_tap_core_reset
               access.                                                tck edges after it is never executed. A request that
                                                                      falls during execution has its result discarded.
DR-05 high     A controller read is not done by the next Capture-DR,  Capture reports PENDING. Update-DR while pending is    access_all, access-openocd
               so a stale result is captured and a back-to-back       refused and sets OVERRUN. Poll flag launches nothing.
               Update-DR tears the access word.
DR-06 high     Restart-from-address after a stop reads cells already  Replay from the first element with compare and FIFO    top_diag_restart,
               rewritten, giving false fails that spend spares and    input suppressed until the restart point and BIRA      top_diag_restart_bira,
               reach the OTP.                                         input until the resume point of the stop. Results are  seq_diag
                                                                      DIAGNOSTIC and never replace the repair table.
DR-07 high     A must-repair check against thresholds recomputed with Per fail only its own row and columns are checked      bira_unit (the DR-07 map and
               the remaining spares calls a repairable map            against Rs0 and Cs0. The cascade and the exhaustive    2,000 random maps against an
               unrepairable. The cascade does not fit in one cycle.   assignment run in the final search.                    exhaustive allocator)
DR-08 high     The 5n MATS+ misses 1-to-0 transition faults but the   The 5n MATS+ is credited with SAF only. The six-       fault_detection, with the
               reference document credits MATS+ with them.            operation listing runs as a user program credited with credit table of
                                                                      SAF and TF.                                            fault_coverage.rst
DR-09 medium   A paired write to the next address refreshes a cell    The paired write goes to the previous address in sweep seq_user, top_port_interaction
               before its own read and hides faults.                  order with the value the element left. Built-ins do
                                                                      not set the flag.
DR-10 medium   A stop inside a repeat-read group splits the group on  A stop takes effect only at the end of a group.        seq_diag, top_diag_repeat
               resume.
DR-11 medium   8 × 16 collars need 128 repair entries but the table   NUM_CTRL × COLLARS_PER_CTRL entries behind a RAM       make lint and make elab on the
               had 64.                                                wrapper.                                               max sweep build, top_sweep_max
DR-12 medium   Scramble on and off name one wordline by two row       BIRA, table and OTP use the row address driven to the  top_scramble_both_ways
               addresses and spend two spares.                        macro.
DR-13 medium   Copy A of a record reads blank, so all later records   A slot is blank only when both copies are blank.       fuse_unit_1 to 3
               are dropped.
DR-14 medium   After a core reset the node's cached sequence number   The node cache has a valid bit that reset clears.      net_seed1 and 2, formal
               equals the master's first, so the first access is not                                                         net_node.prove, Murphi ring
               executed.
DR-15 medium   The budget is lowered below the queue head during a    BUDGET writes are BUSY during a run.                   sched_unit_1, top_budget
               run.
DR-16 low      A chain stuck at 1 passes a one-bit marker.            Mixed marker and a CRC behind the data.                fuse_unit_1 to 3,
                                                                                                                             top_readback_chain_faults
DR-17 low      Diagnosis writes to a stopped controller are rejected  DIAG registers of a stopped controller can be written. top_diag_stop, seq_diag
               BUSY.
===== ======== ====================================================== ====================================================== ==============================

Second reading
==============

The cases found by the second reading are listed below.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
R-01  high     A must-repair row marks a spare USED, the quiesce      An ABORTED result never changes the repair table       top_abort_after_repair,
               acknowledge is lost and the ABORTED result replaces    except its applied flag, and the controller writes the top_abort_cross, sched_unit_1
               the entry. The rerun treats the row as covered and     granted entry back into the collar's update stage
               returns a broken memory as repaired.                   before it releases an aborted collar.
R-02  high     A port-interaction element is skipped on a single-port On a single-port collar the element runs its main      top_port_interaction, seq_user
               collar, its writes never happen and the next element   operations without paired writes, and the result says
               fails every read of a good memory.                     interaction was not applied.
R-03  high     A new broken wordline crosses an applied spare column. A fail in an applied spare is entered as an ordinary   bira_unit (crossing-spare
               Its fail in the spare marks the healthy spare BAD and  fail, so a crossing spare can cover it. The spare      case)
               the memory is called unrepairable.                     becomes BAD only when the analysis must replace that
                                                                      line.
R-04  high     A TAP access finishes between a Capture-DR that        An Update-DR whose capture reported PENDING is refused access_all (finish_in_shift)
               reported PENDING and the Update-DR, so the next access and sets OVERRUN, and the result stays for the next
               replaces its result before it was read.                capture.
R-05  medium   A reset synchronizer on trst_n makes the TAP miss the  TAP state machine and IR are reset directly by trst_n  access_all (TMS 0,1,1,0,0
               first TCK edges after reset and fall out of step.      with TMS high at release. The synchronized release is  after trst release), access-
                                                                      used only behind them.                                 openocd
R-06  medium   The controller cannot learn that a quiesce acknowledge PAUSE, RESUME and ABORT_COLLAR sideband messages, with sched_unit_1 and 2,
               fell or returned, and an abort ends the whole run.     the timeout in the hub. Crossing a result they are     top_quiesce_timeout_rerun,
                                                                      ignored.                                               top_sideband_cross, Murphi
                                                                                                                             sideband
===== ======== ====================================================== ====================================================== ==============================

Review of the recovery and masked-write additions
=================================================

The cases found in the review of the later additions are listed below.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
R-07  high     A collar's update stage has a stuck address bit. A     The owned collar returns its update stage on the test  top_held_readback, formal
               test run writes the entry, the RESULT says held,       bus. The controller reads back every repair write, and collar
               REPAIR_HELD is set and repair_ready_o rises over a row held is set only when the last write of the grant read
               that is not replaced.                                  back equal. A PASS or FAIL result with held clear
                                                                      clears the REPAIR_HELD bit.
R-08  medium   A restart point later than the resume point of the     Specified: ALLOC is exact for a restart point at or    top_diag_restart_bira (restart
               stop turns compare off past fails never compared, so   before the resume point. A later restart point, or one before the stop), seq_diag
               ALLOC differs from an uninterrupted run.               in a pause element, skips the fails between.
R-09  medium   After ABORT_COLLAR a returning acknowledge sends       ABORT and ABORT_COLLAR are final for the grant. Later  top_abort_final
               RESUME and issue restarts on a collar that is ending.  PAUSE, RESUME and ABORT_COLLAR are ignored and the
               ABORT and ABORT_COLLAR on one grant leave the error    first reason is the error.
               undefined.
R-10  medium   A PAUSE taken after the last operation of a pass has   A PAUSE in the analysis holds back a following verify  top_sideband_cross
               no defined effect.                                     pass only, otherwise the result is sent. An
                                                                      ABORT_COLLAR there aborts the collar.
R-11  medium   An abort between GRANT and the collar grant writes the A collar loads a repair write only while it has        top_abort_before_own, formal
               repair entry while the collar still drains functional  granted ownership. An aborted collar that was never    collar
               reads, so the pins change under a read in flight.      written is released without a write and with held
                                                                      clear.
R-12  low      A reload that recovers a failed load shifts entries    A reload shifts every entry with applied set and sets  fuse_unit_1 to 3,
               with applied clear, so REPAIR shows applied clear over each table applied flag as its update lands.           top_reload_keeps_held
               active spares.
R-13  low      A reload over a chain that is still broken clears the  A failed load or reload check leaves REPAIR_HELD as it fuse_unit_1 to 3,
               held bits of collars that test runs had restored,      was.                                                   top_reload_keeps_held
               although no update stage changed.
R-14  low      The reset value of FUSE_STATUS and of the update       FUSE_STATUS reads 0x10 from reset until the load       fuse_unit_1 to 3
               stages are not given.                                  starts. Update stages reset to all spares FREE with
                                                                      applied clear.
===== ======== ====================================================== ====================================================== ==============================

The cycle budget of the plan was recomputed through the pipeline stages.
top_cycles_16k measures March C- at 10n + 24 and March SS at 22n + 24 from
grant to result on the 16,384-word collar at read latency 2, with the repair
write of every grant included.

Transparent March and in-field runs
===================================

The plan for transparent March and in-field runs was reviewed the same way
before design work, against the pipeline timing of the built design. Writing
the specification from the fixed plan gave case TR-06. The cases, their fixes
and the tests that cover them are listed below.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
TR-01 high     An origin register loaded from the collar's read-data  The origin register loads from the macro's read data   collar_unit, formal collar,
               register holds a read's data one cycle too late, so    on the same edge as the read-data register, so the     top_transparent_single_port,
               the write issued RL + 1 cycles after it stores the     RL + 1 spacing is exact.                               top_transparent_two_port,
               previous address's word and scrambles the memory.                                                             top_transparent_dual_port
TR-02 high     Transparent 5n MATS+ ends on a write that is never     Rule T6: the last March element only reads. The        top_transparent_falling_transition,
               read. A falling transition fault passes and the        transparent MATS+ is the listing with the trailing     seq_transp,
               client's word is left corrupted.                       read, 12n at RL 2.                                     top_transp_programs
TR-03 medium   The next period starts before the handler has read a   A period is skipped and counted while INT_STATUS       top_period_fail_hold,
               failing in-field run, and START clears its results.    TRANSP_FAIL, RUN_ERROR or WATCHDOG is set.             top_period_skips
TR-04 medium   An intra-word mask that is zero within an 8-bit collar A mask zero within the width makes the pair not        top_transp_narrow,
               makes the pair pass without testing anything.          applicable (pair_na). Stuck-at and transition faults   top_transparent_single_port,
                                                                      are credited to solid pairs only.                      seq_transp; the credit rule is
                                                                                                                             not yet measured (known issues)
TR-05 medium   An abort crossing a GRANT in an in-field run clears    A RESULT says whether the update stage was read back,  top_held_infield_abort,
               REPAIR_HELD and drops repair_ready_o in mission mode   and only such a RESULT changes REPAIR_HELD.            top_held_abort_before_grant
               although no repair register was touched.
TR-06 medium   A collar without a fused repair holds its entry with   The read-back compares with the table entry as it is,  top_transparent_unrepaired_held,
               applied clear after the power-up load. A read-back     applied flag included, and a transparent result never  top_transp_repair_grant
               against the entry with applied set gives held clear,   changes the table.
               so a transparent run drops repair_ready_o.
===== ======== ====================================================== ====================================================== ==============================

Transparent RTL and testbench
=============================

The transparent RTL (sequencer, collar, MISR and comparator, period timer,
held results in the hub) and its top-level tests were reviewed after they
were built, against the specification. Each case was then made to happen on
purpose in a directed test. The cases, their fixes and the tests that cover
them are listed below.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
TC-01 low      The collar builds an origin XOR and an all-bits enable The paired write takes its own pattern and mask only.  formal collar (pair_write_data,
               for the paired write of an interaction element, which  The collar and the sequencer assert that a paired      pair_write_enables), formal seq
               rule T3 never lets a transparent form issue, beside    operation never carries desc.origin.                   (pair_never_origin),
               the worst path of the layout estimate.                                                                        collar_unit, seq_transp
TC-02 medium   The testbench accepts either readback value when       Only readback set is accepted, as rule 7 of section    top_transp_gnt_run,
               own_gnt first rises in the cycle after an ABORT or     12.1 gives.                                            top_transp_gnt_watchdog,
               ABORT_COLLAR, so a controller that got it wrong would                                                         top_transp_gnt_quiesce
               pass.
TC-03 medium   The testbench accepts the restore sweep of either      One sweep is expected, that of the pause element when  top_transp_pause_cut_up,
               element when the first operation not issued follows a  one of its cycles is still due in cycle m + 5 and that top_transp_pause_cut_down
               pause element.                                         of the March element after it otherwise.
TC-04 high     A test pass cut off by an abort while only the rest of The sequencer drops the pass-last mark of a test pass  top_transp_cutoff_complete,
               the interrupted address is left still compares its     cut off by an abort, and asserts that no test pass     top_transp_cutoff_fault,
               signatures when that rest completes it. A cell read    ends with the mark while a sweep is pending.           top_transp_cutoff_pairs
               wrongly before the abort gives FAIL_COUNT 1 and a
               signature record, which the specification forbids.
TC-05 medium   A PAUSE inside a pause element. The specification      The specification states that the pause keeps the rest top_transp_cutoff_pause,
               named the pause element as the resume point, which     of its count and which cycles a PAUSE and its RESUME   seq_hold
               reads as a restart of the whole pause, while the       take out of it, as the release 1.0 sequencer does.
               sequencer of release 1.0 counts the rest of it. A      Behaviour is unchanged.
               pause of 300 held for 80 cycles gave the next element
               48 cycles earlier than the restart reading.
TC-06 medium   A PAUSE sent in the cycle after GRANT is lost, in      The controller takes PAUSE, RESUME and ABORT_COLLAR    top_pause_start_resume,
               every kind of session, because the controller took the from the GRANT on, while it still waits for own_gnt,   top_pause_start_abort,
               three collar messages only once it owned the collar.   and asserts that a PAUSE for the granted collar holds  top_pause_start_transp_resume,
               The first operation and about 20 more reach the macro  issue until its RESUME or RESULT.                      top_pause_start_transp_abort
               while the client's acknowledge is low.
TC-07 medium   No credit table for transparent sessions. In two seeds The classes each transparent built-in must detect from top_transparent_fault_mats,
               no stuck-open fault and one of two write-destructive   any content are stated per pair kind with their reason top_transparent_fault_march_cm,
               faults changed a signature, and no rule said whether   (doc/fault_coverage.rst). Stuck-open faults and        top_transparent_fault_march_ss,
               they must.                                             couplings inside one word are not credited, and        top_transparent_sof_escape,
                                                                      write-destructive faults only to March SS.             top_transparent_wdf_escape,
                                                                                                                             fault_detection_transp_1 to 8
===== ======== ====================================================== ====================================================== ==============================

The hub sends RESUME only while a collar's acknowledge is high and its
controller was last told to pause, and a quiesce timeout sends ABORT_COLLAR
instead, so RESUME never follows ABORT_COLLAR for one grant. The watchdog
ABORT meeting ABORT_COLLAR within one cycle, in both orders, is covered by
top_transp_cutoff_crossed, and an acknowledge that returns after
ABORT_COLLAR by top_transp_cutoff_late_ack.

ROM and register-file signature test
====================================

The plan for the ROM and register-file signature test was reviewed the same
way before design work. The cases and their fixes, which section 17 of the
interface specification carries, are listed below. The tests named in the
last column are those that the feature adds to the test list, and a row is
covered once its tests have run.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
SR-01 high     With one expected-signature register per controller, a SIG_EXPECT holds one entry per collar with a valid     top_sig_tables,
               transparent session runs SIGNATURE on two collars that bit. A SIGNATURE pair on a collar whose entry is not   top_sig_not_valid,
               hold different tables. The intact second collar fails, valid is not applicable (pair_na). SIG_LAST keeps the  top_sig_last, ctrl_sig_regs
               raises TRANSP_FAIL and error_o, and every later period last compared signature with its collar and pair.
               is skipped, which also stops transparent March on that
               mask.
SR-02 high     SIGNATURE in a session that is not transparent. After  SIGNATURE runs in transparent sessions only, which run top_sig_normal_refused,
               March C- allocates a spare, the verify pass reruns     no verify pass and never replace the table. Any other  top_rom_mixed, top_rom_fuse,
               SIGNATURE over the content March C- left and fails, so session naming it ends with ILLEGAL_PROGRAM before a   ctrl_rom_sessions
               the collar ends UNREPAIRABLE with an entry that can be collar is admitted. A ROM collar's result has BIRA
               programmed. With SIGNATURE alone over a stuck-at cell, status NONE and never changes its entry.
               BIRA sees no input and calls the collar REPAIRABLE, so
               a recorded fail has no repair.
SR-03 medium   A SIGNATURE pair with intra-word pattern 4 on an 8-bit A SIGNATURE pair word with a nonzero background,       top_sig_pair_word,
               register file is not applicable under the transparent  intra-word or order field is ILLEGAL. The transparent  seq_sig_words
               zero-mask rule but runs under the signature rule. A    background and zero-mask rules do not apply to
               checkerboard field refuses the session under one rule  SIGNATURE.
               and not the other, so model and RTL can differ.
SR-04 low      The script that computes the ROM constants was placed  The script stands outside tools/.                      None, a repository rule
               in tools/, which is kept for the files that name the
               flow's tools.
SR-05 low      A ROM collar was placed in the default build, which    The default build keeps its 64 SRAM collars. ROM       The top-level tests of the
               the requirements define as 64 SRAM collars, with a     collars are placed in the sweep build SNO_CFG_ROM,     default build, unchanged.
               constant computed from a test image.                   which make synth also runs, and in the reduced layout  make lint and make elab on
                                                                      build.                                                 SNO_CFG_ROM, the top_rom tests,
                                                                                                                             top_rom_small_model and
                                                                                                                             top_rom_small_client. make
                                                                                                                             synth on SNO_CFG_ROM, make pnr
                                                                                                                             and make gate on the reduced
                                                                                                                             build with its ROM collar
===== ======== ====================================================== ====================================================== ==============================

The 2n + 32 cycle bound from grant to result was recomputed from the
handshake and drain of the pipeline at read latency 2. The argument that a
corrupted word cannot alias was checked too. The word is read twice, d < 2n
reads apart, so its error enters the MISR as e(x^d + 1), which a primitive
polynomial of degree M at least the width, with 2^M − 1 > 2n, never divides.
Both were found sound.

CAM match-line test
===================

The plan for the CAM match-line test was reviewed the same way before
design work. The cases and their fixes, which section 18 of the interface
specification carries, are listed below. The tests named in the last column
are those that the feature adds to the test list, and a row is covered once
its tests have run.

===== ======== ====================================================== ====================================================== ==============================
Id    Severity Failing case                                           Fix                                                    Covered by
===== ======== ====================================================== ====================================================== ==============================
CR-01 high     A 128 × 144 CAM at SL 2 with the match lines checked   The collar drives the raw match lines, address, hit    top_cam_rsp_sl, cmp_cam,
               in the collar. One stage decodes the pattern into 128  and multi-hit (at most 137 bits) on tbus_rsp.rdata as  collar_cam
               expected lines, XORs them with the match lines,        read data of latency SL. The controller builds the
               priority-encodes the lowest wrong line and counts the  expected word and compares it in its comparator as a
               wrong lines, which leaves little margin at 3.0 ns. A   read at alignment SL.
               second stage would make the alignment SL + 2, outside
               the comparator's range.
CR-02 medium   Each key bit drives a true and a complement search     CAM-ML first runs M1 to M3 with 0101… and 1010…,       top_cam_sl_bridge,
               line, interleaved. An AND bridge between the           which catches every AND and OR bridge of adjacent      cam_model_check,
               complement line of bit b and the true line of bit      search lines in the interleaved layout. CAM-ML costs   cam_fault_detection
               b + 1 changes a match line only in an entry storing 1  20n + 4w + 4 operations and the target is
               in bit b and 0 in bit b + 1. With solid words only, no 20n + 4w + 32 cycles.
               search of M1 to M6 sees it, so half of the adjacent
               search-line bridges escape.
CR-03 medium   A core reset in M4 of a 48-entry CAM leaves test words The specification states the reset case: content       top_cam_core_reset
               valid. No sweep runs, and the client's first search    undefined, no sweep, and the client clears its CAM
               hits a test entry, although the plan said the client   after a reset, as for a RAM. The empty-CAM promise
               starts from an empty CAM.                              holds for completed and aborted runs.
CR-04 low      CAM entries had to hold the identity value of the mux  CAM entries have their own ranges. Mux, scramble and   The cfg_14 to cfg_17 cases and
               field, which is 1 and outside the RAM range 4 to 16,   mirror must hold the values named none, and CAM-ML     the CAM cases of rules 4, 6, 7
               and a depth that is a multiple of mux. Every CAM       addresses the entry index directly.                    and 13 in make lint,
               entry was rejected, and through the address                                                                   top_cam_mixed on the 48-entry
               generator the row-fast order would visit entries 0, 4,                                                        CAM
               8 and fail every LOW and HIGH check.
CR-05 low      The error table said CAM-ML runs when a normal session The table names March pairs only. A session refused at top_cam_sig_refused
               names SIGNATURE, but the signature rules refuse that   START admits no collar, CAM collars included.
               session at START with no collar admitted.
===== ======== ====================================================== ====================================================== ==============================

The cost of CAM-ML, its grant-to-result time through the stages (about 6
cycles of handshake and 12 of drain at SL 2), the invalidate sweep against
the 2 ms bound and every expected pattern at the first and last entry were
recomputed in the review, and every fault class was checked with a
bit-level model at 16 × 8 and 17 × 8.
