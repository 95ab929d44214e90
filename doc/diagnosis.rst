..
   ===========================================================================
   diagnosis.rst : stop, resume, restart and repeat-read datasheet
   ===========================================================================

==================
Diagnosis Controls
==================

.. sectnum::

Design
======

Each controller has three diagnosis controls: stop on the nth fail with
resume, restart from an element and sweep index, and the repeat-read filter.
They are set in the controller window (DIAG_STOP, DIAG_CTRL, RESTART_ELEM and
RESTART_ADDR) and read back through STATUS, RESUME_POINT and RESUME_ADDR. The
sequencer does the issue side of every control, and the comparator merges the
reads of a repeat group. With all four registers at zero the controller runs
exactly as without them.

Issue stops only at the boundary of a repeat-read group. The same boundary is
used for a stop on the nth fail, for a PAUSE from the hub and for an ABORT, so
a group is never split. With the filter off every read is a group of one, and
a stop then takes effect in the next cycle.

Registers
=========

The diagnosis registers of the controller window are listed below.

====== ============= ====== ==================================================
Offset Name          Access Fields
====== ============= ====== ==================================================
0x020  DIAG_STOP     RW     15:0 stop on this fail of the session, 0 off
0x024  DIAG_CTRL     RW     0 restart enable, 3:1 repeat-read count R, 8 resume
                            (write only, reads as 0)
0x028  RESTART_ELEM  RW     3:0 element of the restart point
0x02C  RESTART_ADDR  RW     13:0 sweep index of the restart point
0x058  RESUME_POINT  R      3:0 pair, 7:4 element, 11:8 repeat, 14:12 operation
0x05C  RESUME_ADDR   R      13:0 sweep index
====== ============= ====== ==================================================

The access rules are listed below.

=================================== ==========================================
Write                               Status
=================================== ==========================================
Any DIAG register while IDLE, DONE  OK, or ILLEGAL for a bad value
or STOPPED
Any DIAG register while RUNNING     BUSY
A nonzero bit outside the fields    ILLEGAL
DIAG_CTRL with R of 5 to 7          ILLEGAL
A configuration register while      BUSY
STOPPED
=================================== ==========================================

A write of DIAG_CTRL with bit 8 set resumes a STOPPED controller. The other
bits of the same write take effect first, so one write can set R or the
restart enable and resume. Bit 8 has no effect when the controller is not
STOPPED. The sweep index is the index i of the address sweep table in the
interface specification, which runs down for a down element. RESUME_ADDR and
RESTART_ADDR use the same index, so a resume address can be written back as a
restart address.

Stop and Resume
===============

DIAG_STOP = n stops issue when the fail that makes FAIL_COUNT equal to n is
seen at the comparator. FAIL_COUNT counts from START, over every collar and
verify pass of the session. The stop reaches the sequencer two cycles after
the record is written. With the filter off, issue halts after the RL + 8
test bus cycles that follow the read of that fail, so at most RL + 8
operations follow it (RL is the read latency of the collar). Operations
already issued, and the rest of the current repeat group, complete and
their fails are recorded as usual, so they can take FAIL_COUNT past n.

The controller keeps the collar owned and its grant open. STATUS shows
STOPPED (state 2) once issue has halted and every operation in flight has
been compared. From then on the FIFO, the counters and the resume point no
longer change. The resume point is the first operation not issued, given as
pair, element, repeat pass, operation index and sweep index. When the stop
falls in a pause element the resume point names the pause with operation 0,
and the pause keeps the rest of its count for the resume. RESUME_ADDR then
holds the sweep index of the last operation issued before the pause.

A resume continues from the resume point on the next cycles. A stopped and
resumed collar issues exactly the operations of an uninterrupted run, so
its records, counters and result are the same. Because the count only
rises, a stop happens once for a given n. Writing a larger n while STOPPED
sets the next stop. A value at or below FAIL_COUNT never stops again.

When the nth fail comes from an operation in flight after the last
operation of a pass, nothing is left to issue. The controller still enters
STOPPED before the pass is analysed. RESUME_POINT and RESUME_ADDR then hold
the last operation of the pass, and a resume goes on to the analysis.

A PAUSE from the hub stops issue at the same group boundary but does not show
STOPPED, and only the hub's RESUME lifts it. While both hold, issue waits for
both to clear. ABORT and ABORT_COLLAR end a stopped collar as a running one,
and the run watchdog keeps counting while a controller is stopped, so a stop
longer than WATCHDOG aborts the run.

Restart from an Address
=======================

A resume written with the restart enable set restarts the collar's current
pair. The pair is replayed from its first element with compare and FIFO
input suppressed until the first operation at element RESTART_ELEM and
sweep index RESTART_ADDR, at repeat pass 0 and operation 0. That operation
and everything after it are compared as usual, and the session then goes on
with the following pairs and collars. The replay issues every write and read
of the pair, so the array holds what the March expects at the restart point.
A restart point that the pair never reaches (an element past the end, a
pause element or a sweep index past the depth) ends the suppression at the
end of the pair.

BIRA input stays off for longer. It is suppressed until the replay reaches
the later of the restart point and the resume point of the stop that
preceded the restart, the first operation that had not been issued. A fail
recorded before the stop reached BIRA in the first pass, and a fail at or
after the resume point reaches it in the replay, so BIRA sees each fail of
the collar once. A fail between the restart point and the resume point is
recorded in the FIFO and counted again but does not reach BIRA again. The
rules for the resume point hold for this bound too.

1. A resume point in a pause element is reached by the first operation of
   the following element.
2. After a stop that came after the last operation of a pass, every
   operation had been issued, so BIRA input stays off to the end of the
   replayed pair.
3. When a second restart follows a stop that came before the replay
   reached its bound, the earlier bound is kept, because BIRA has seen
   nothing past it.

The restart point should therefore be at or before the resume point of the
stop. A restart point later than the resume point turns compare off past
operations that were never compared, so the fails between the resume point
and the restart point reach neither the FIFO nor BIRA. A restart point that
names a pause element is never reached, so the replay compares nothing of
the pair and every fail of the pair at or after the resume point is lost in
the same way.

The restart enable is sampled only on a resume. It has no effect on a START,
and it stays set until it is written to zero, so every later resume with it
set restarts again.

From the first restart to the end of the session every collar result has the
diagnostic bit (RESULT bit 11) set. A diagnostic result never replaces the
repair table entry. Before a diagnostic collar is released, the controller
writes the entry that came with the grant, with applied set, into its update
stage, as for an aborted collar. When that write reads back equal, the
result has held (RESULT bit 12) set, and the hub then sets only the applied
flag of the table entry, so the collar and the table agree.

A restarted collar that runs to its end reports in ALLOC the allocation of
an uninterrupted run over the same faults when its restart point is at or
before the resume point of the stop. With a later restart point, or one in
a pause element, the fails that were skipped are missing from ALLOC. The
rule holds for faults whose reads do not depend on the timing of the run,
such as stuck-at faults. An intermittent or retention fault can read
differently in the replay.

Repeat-Read Filter
==================

With R = 2 to 4 in DIAG_CTRL bits 3:1, each read is issued R times on
consecutive cycles, and each write once. In an interaction element each of
the R reads carries its paired write. R of 0 or 1 turns the filter off. The
R reads of one operation form a group. The comparator merges them into one
result, which fails when any read mismatches. The merged record
carries the OR of the R syndromes, so its first bit, last bit and bit count
cover every bit that failed in any read. It is marked intermittent (record
word 1 bit 27) when the R syndromes are not all equal. FAIL_COUNT, the FIFO,
a stop on the nth fail and BIRA all see one merged fail per group, and BIRA
repairs an intermittent cell like a hard fail.

The filter multiplies the read count of every element, so a pass of March C-
with R = 3 costs 20n cycles instead of 10n. R may be changed while STOPPED
and applies from the resume.

Verification
============

The sequencer testbench (``+test=diag``) compares every issued operation and
its group flags with a reference that repeats each read R times, applies
random holds, inside groups too, checks the resume point at every stop, and
replays pairs after restarts at random points, with the BIRA input flag of
every operation. Half of the restarts take a restart point before the resume
point, so that operations reach the FIFO but not BIRA. The comparator testbench
drives groups of 2 to 4 reads with random failing reads, quiet groups and a
cell that fails one read in three. The top-level tests are listed below.

=============== ===========================================================
Test            Checks
=============== ===========================================================
diag_stop       Writes of DIAG_STOP, DIAG_CTRL, RESTART_ELEM and RESTART_ADDR
                while RUNNING are BUSY and leave the registers as they were;
                stop on the 3rd fail of a stuck-at map, exact resume point,
                BUSY and ILLEGAL writes while STOPPED, then records, counters
                and result equal to an uninterrupted run
diag_restart    Stop on the 5th fail, restart 40 sweep steps back, no false
                fail, FAIL_COUNT and records from the restart point, result
                DIAGNOSTIC, REPAIR entry unchanged, clean normal run after
diag_repeat     R = 3 with an intermittent cell and a stuck-at cell, one
                merged record per failing group, intermittent marking
=============== ===========================================================
