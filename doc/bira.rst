..
   ===========================================================================
   bira.rst : redundancy analysis datasheet
   ===========================================================================

==========================
Redundancy Analysis (BIRA)
==========================

.. sectnum::

Design
======

sno_bira analyses the fails of the collar under test while the test runs and
finds an allocation of spare rows and spare columns that covers them. A spare
row replaces one row address, and a spare column replaces one IO across every
row. Rows are named by the row address driven to the macro. The unit is built
from two parts: an intake pipeline that takes one fail per cycle and keeps a
short fail list in flops, and a final search that runs after the last fail.

The unit starts from the repair table entry that came with the grant, with
applied set, because the controller writes that entry into the collar's
update stage before the first operation. During a restart replay the
controller keeps fails away from the unit until the replay passes the point
up to which it has already seen them (see the diagnosis datasheet). Rs0 and
Cs0 are the spare rows and spare columns that are FREE in that entry, counted
over the spares of the build (``CFG.spare_rows``, ``CFG.spare_cols``). Both
stay fixed for the whole collar.

Ports
=====

The ports of sno_bira are listed below. Widths come from sno_pkg.

================ ====== ============== =========================================
Port             Dir    Type           Description
================ ====== ============== =========================================
clk_i            in     logic          Controller clock
rst_n_i          in     logic          Asynchronous reset, active low
start_i          in     logic          Pulse at collar start, takes entry_i
entry_i          in     sno_repair_t   Table entry of the collar
width_i          in     WIDTH_W        IO count of the collar
fail_valid_i     in     logic          One fail this cycle
fail_row_i       in     ROW_W          Row address of the fail
first_bit_i      in     BIT_W          Lowest failing IO
last_bit_i       in     BIT_W          Highest failing IO
bit_count_i      in     BIT_W          Number of failing IOs
finish_i         in     logic          Pulse after the last fail
done_o           out    logic          Pulse, result valid
status_o         out    sno_bira_e     Outcome, held until the next start
repair_o         out    sno_repair_t   Entry to write back, held
new_alloc_o      out    logic          New spares were allocated
================ ====== ============== =========================================

Fails are taken only between start_i and finish_i. A fail may arrive in every
cycle. A start_i during an analysis drops it and begins a new one. A fail
with a bit_count_i of 3 or more gives only its lowest and highest IO. The IOs
between them are not needed, because such a row can only be repaired by a
spare row (a build has at most 2 spare columns).

Fail intake
===========

Spare states
------------

Every spare of the entry is FREE, USED or BAD, and the entry's applied flag
tells whether its USED spares are active in the collar. The controller
always starts the unit with applied set, and the unit also handles an entry
without it. A failing bit is treated as follows.

=============================================== ===============================
Failing bit                                     Treatment
=============================================== ===============================
In a USED row or column, entry not applied      Covered, ignored
In a row or column allocated in this collar     Covered, ignored
In a USED row or column, entry applied          Ordinary fail at its row and IO
Anywhere else                                   Ordinary fail
=============================================== ===============================

The check is made per failing bit, so a two-bit fail with one bit in a
covered column still enters its other bit. A fail in an applied spare is a
fail of the spare itself. It can then be covered by a crossing spare of the
other kind, and the applied spare is marked BAD only when a new spare is
allocated to the same row or IO. Intermittent fails are entered like hard
fails.

Must-repair rule
----------------

Only the arriving fail's own row and IOs are checked, against Rs0 and Cs0.

* A row with more than Cs0 distinct failing IOs, counting the fail list and
  the arriving fail, must be repaired by a spare row. A fail with 3 or more
  failing bits always makes its row must-repair.
* Otherwise, an IO with more than Rs0 distinct failing rows must be repaired
  by a spare column. Both bits of one fail can make their IOs must-repair in
  the same cycle.

A must-repair line takes the lowest FREE spare of its kind, and every list
entry on that line is removed. When no FREE spare is left the collar is
UNREPAIRABLE. The thresholds are never lowered as spares are spent, since
the rule must hold for every allocation that can still follow.

Fail list
---------

Each remaining failing bit is one list entry (row, IO). A bit already in the
list is not entered again. The list has F = ``CFG.fail_list`` entries, at
most 2·R·C for the build.

A repairable map never needs more than 2·Rs0·Cs0 entries, because every list
row holds at most Cs0 entries and every list IO at most Rs0. A list that
would grow past 2·Rs0·Cs0 therefore makes the collar UNREPAIRABLE. A list
that would grow past F while staying within 2·Rs0·Cs0 sets OVERFLOWED, and
the new bits are dropped. This can only happen in a build with F below
2·R·C. Must-repair lines are still found after an overflow, so a later proof
of UNREPAIRABLE takes precedence.

Pipeline
--------

A fail is compared with the list and the spares in the match stage, which
also counts the list entries on the fail's row and on each of its IOs. The
must-repair checks, the allocation and the list write are made in the update
stage. The fail in the update stage changes the list and the spares at the
end of the cycle, so the match stage also compares the next fail with it. In
the update stage these results replace the match bits of the list slots and
spares that were written in the previous cycle, and the counts gain the
entries written then and lose the entries removed then. A removed row or IO
is covered by its new spare, so its own counts are no longer used; it takes
at most one entry from a count of the other kind, because the list holds
each bit once. Back-to-back fails on the same row or IO therefore never
allocate a spare twice or enter a bit twice.

An append of both bits of a fail never meets a removal, and an append of one
bit meets at most the removal of the other bit's IO. The update stage finds
the list size and the lowest free slot for each of these cases from the list
and the slot matches, and the must-repair results only select among them.

The final search reads which list entries share a row or an IO from
registers, which are compared from the list one cycle after it changes. The
cascade therefore waits one cycle when the list was written in the cycle
before. The counts of spares left are also kept in registers.

Final search
============

The search starts once finish_i has been taken and the pipeline is empty. Its
steps are listed below, one per cycle.

1. Cascade. The must-repair rule is applied to the whole list with the
   spares now left: a row with more entries than the columns left, or an IO
   with more entries than the rows left. One row and one column are
   allocated per cycle until a cycle finds neither. A must-repair line
   without a FREE spare ends the search with UNREPAIRABLE.
2. Column choice. Every set of at most the columns left, drawn from the
   IOs of the list, is tried. A set fits when the distinct rows of the
   entries it leaves open are no more than the rows left. Each cycle tries
   all single columns together with one fixed first column, so one cycle
   suffices with up to 1 column left, and one cycle per list entry is added
   with 2 columns left. No column is preferred to one, and one to two.
   Which of several fitting sets of one size is taken is free. The unit
   takes one column at the IO of the lowest list entry that fits, and two
   columns at the lowest first entry that has a fitting second, with the
   lowest such second. A new entry fills the lowest free list slot. When no
   set fits, the outcome is UNREPAIRABLE.
3. Rows. The rows of the open entries are allocated, the lowest entry's row
   first, one row per cycle.

Outcome
=======

The outcomes are listed below. status_o and repair_o.status carry the same
value.

=================== ===========================================================
status_o            repair_o
=================== ===========================================================
REPAIRABLE          Entry with the new spares USED, replaced applied spares
                    BAD, applied cleared when a spare was added
UNREPAIRABLE        Entry as taken at start, status set
OVERFLOWED          Entry as taken at start, status set
=================== ===========================================================

REPAIRABLE is returned only when the allocation covers every fail entered.
new_alloc_o is set with REPAIRABLE when at least one spare was added, and the
controller then runs a verify pass. A collar without fails is REPAIRABLE
with no new spare.

Timing
======

The fail inputs must come from flops of the controller, because the match
stage compares them with the list in the cycle they arrive. The worst setup
slack of each synthesized build at the ASAP7 slow corner, with a clock of
3.0 ns, is given below.

=============================== ============ =========== ============
Build                           Spares, F    Slack       Measured by
=============================== ============ =========== ============
``sno_top`` (default)           2/1, F = 4   +423.0 ps   make synth
``sno_top_edge`` (SNO_CFG_EDGE) 4/2, F = 16  +376.9 ps   make synth
``sno_top_max`` (SNO_CFG_MAX)   4/2, F = 16  +211.0 ps   make synth
=============================== ============ =========== ============

The worst path of the default build lies outside this unit. In the edge and
max builds it runs from the entries of the first column of the column
search through the search for a second column to the list valid bits.
A fail list longer than 8 entries takes its slot pairs from a compare of
the list one cycle late to meet the clock, and a shorter one from the
compares of the update stage, which are current in every cycle.

done_o rises a number of cycles after the edge that takes finish_i, which
is given below for the worst case over the spare counts.

===================== ========= ===============================================
Spares (rows/columns) Cycles    Made up of
===================== ========= ===============================================
2/1, F = 4            7         1 start, 3 cascade, 1 search, 1 row, 1 result
4/2, F = 16           29        1 start, 1 wait, 5 cascade, 17 search, 4 rows,
                                1 result
===================== ========= ===============================================

The wait cycle is taken only in lists longer than 8 entries, when the list
was written in the cycle before the cascade. The 4/2 figure is an upper
bound from the step counts, one cycle over the 28 that the list without the
wait would give (doc/known_issues.rst). The most seen in the unit
testbench (make test, bira_unit and bira_unit_maps17) is 7 cycles at 2/1
and 21 at 4/2.

