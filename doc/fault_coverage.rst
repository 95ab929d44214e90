..
   ===========================================================================
   fault_coverage.rst : fault models, credit and measured detection
   ===========================================================================

==============
Fault Coverage
==============

.. sectnum::

Design
======

Fault detection is measured on the real path. Faults are injected into the
behavioural macro models (``dv/tb/tb_macro_model.svh``) at physical cell
positions, the built-in and user algorithms run through sno_top, and the
fail records are read back through APB and the ring. Whether a run should
detect a fault is never predicted. A fault counts as detected by an
algorithm only when that run reports a fail that the faulty cells explain.
Which fault classes an algorithm is expected to catch comes from the
reference documents, and only those classes count toward the figure.

The measurement runs on the ring build (``SNO_CFG_RING``): 8 controllers of
one collar each, with three repeater stages per link and no spares. Its
collars cover all three port types, read latencies 1 to 3, mux factors 4,
8 and 16, mirrored and plain halves and depths from 96 to 1,536 words. The
eight controllers run concurrently, which keeps the run within a few
minutes. With no spares there is no verify pass, so every fail of a session
belongs to the one pass of the pair under test.

Fault models
============

A cell is named by its physical row and physical column. The physical
column of bit b at mux position c is b × mux + c, or b × mux + (mux − 1 − c)
in the mirrored lower half. The word address of a cell follows from the row
permutation of the collar. Spare-row and spare-column cells can carry the
single-cell classes. Coupling faults, bridges and decoder faults name a
second (aggressor) cell in the main array. The classes are listed below.

================== =============================================================
Class              Behaviour in the model
================== =============================================================
SA0, SA1           The cell always holds and reads 0 or 1
TF up, TF down     The cell cannot make the 0 to 1 (or 1 to 0) transition
SOF                A read of the cell returns what the sense amplifier of its IO
                   latched on the previous read of that port
CFin               An aggressor transition in the given direction inverts the
                   victim
CFid               An aggressor transition in the given direction forces the
                   victim to the given value
CFst               While the aggressor holds the given state, the victim holds
                   the given value
AND, OR bridge     A read of either cell returns the AND (OR) of both stored
                   values. The cells are physical neighbors.
AF no cell         Address x selects no word. A read returns all zeros or all
                   ones, and cell x is never reached.
AF two cells       Address x selects words x and y. Reads are wired AND or OR.
AF shared cell     Addresses x and y both select words x and y
AF other cell      Address x selects word y, so cell x is never reached
RDF                A read flips the cell and returns the flipped value
DRDF               A read returns the stored value and then flips the cell
WDF                A non-transition write of the given value flips the cell
Intermittent       Every third read of the cell returns the inverse value
================== =============================================================

A coupling aggressor is a physical neighbor (same row, adjacent column, or
same column, adjacent row) in half of the placements and any other cell in
the other half. It can therefore fall in the victim's own word. A decoder
fault takes y from another word. A word that a spare row replaces is decoded
by the spare and escapes the decoder fault.

Credited classes
================

The reference documents give the fault classes that each algorithm detects.
The credit used by the measurement is given below.

=================== ============================================= ==========================
Algorithm           Credited classes                              Source
=================== ============================================= ==========================
MATS+ (built-in,    SAF                                           Design review DR-08
5n)
MATS+ six-op (user  SAF, TF                                       [MA] section 3, DR-08
program)
March C-            SAF, TF, SOF, CFin, CFst, AF (all four)       [MA] sections 4 and 6,
                                                                  [CB] section 5.2
March SS            SAF, TF, SOF, CFin, CFid, CFst, AF (all       [MA] sections 5 and 6
                    four), RDF, DRDF, WDF
=================== ============================================= ==========================

The references are the following.

- [MA] *MBIST March Algorithms: MATS, March C- and March SS Operation
  Sequences and Fault Coverage*, section 3 (the MATS family), section 4
  (March C-), section 5 (March SS) and the summary table of section 6.
- [CB] *DFT March Algorithm and Checkerboard 2*, section 5.2 (how
  address decoder faults are caught) and section 6.2 (why a checkerboard
  background is used).
- [MC] *The March C Algorithm*, part one (memory fault models), for the
  definitions of CFin, CFid, CFst, the AND and OR bridges and the four
  address decoder faults.

The six-operation MATS+ is the listing ⇕(w0); ⇑(r0,w1); ⇓(r1,w0,r0) of [MA]
section 3. The built-in 5n MATS+ has no final read and is credited with SAF
only. [MA] credits March C- with CFin and CFst, but not CFid, among the static
couplings, and March SS with all static couplings. March SS is credited with
the decoder faults because [MA] section 5 builds it on March C-, whose decoder
coverage [CB] section 5.2 explains. RDF, DRDF and WDF are the read- and
write-destructive faults that [MA] section 5 adds for March SS. Bridges and
the intermittent cell are credited to no algorithm. Bridges are reported in
section 6, and the intermittent cell exists for the repeat-read filter.

Detection rule
==============

Each session runs one pair (algorithm, background, order) on one collar
with scrambling on. The background is drawn from solid, checkerboard and
inverse checkerboard, and the order from row-fast and column-fast. The
testbench pops fail records while the session runs and after it ends. A
record explains a fault when its row, mux position and bit range cover a
cell of the fault, as listed below.

================== =========================================================
Class              Cells that explain a record
================== =========================================================
Single-cell        The victim cell
CFin, CFid, CFst   The victim cell
Bridges            Either cell
Decoder faults     Any bit of word x or word y
================== =========================================================

A record that no injected fault explains fails the test. Popping stops once
every credited fault of the session has been explained, so the FIFO may be
left with records that are not read. At the end of every session FIFO_COUNT
plus the records popped plus OVERFLOW_COUNT must equal FAIL_COUNT, and the
verdict must be FAIL exactly when FAIL_COUNT is nonzero.

Up to 12 faults share a collar in one session, fewer on small collars
(rows / 8). Their cells lie in different words and at least two physical
rows apart, so no fault can change the reads of another. When a session
overflows the FIFO and a credited fault has not been explained, that fault
runs again alone with the same pair. Because a fault-free collar reports no
fail (checked at the start on every collar), a nonzero FAIL_COUNT of a
solitary run that overflows again counts as a detection by count.

Results
=======

The detection test is the line ``fault_detection`` of the test list, which
runs 4,000 faults drawn evenly from the credited classes and 400 bridges at
seed 1 with a random start state of sno_top. Each fault runs under every
algorithm that is credited with its class, and each such run is one trial.
The measured results are given below.

=============================== ==================================================
Quantity                        Result
=============================== ==================================================
Credited trials detected        8,375 of 8,595 (97.44 %)
Target                          At least 99 %, not met
Misses                          218 SOF runs on a solid background, 2 CFst runs
                                with victim and aggressor in one word
Records explained by no fault   None
Overflow reruns                 3
Sessions                        3,529, in 2.70 million clk cycles
Run time                        80 s under the simulator on a loaded host
=============================== ==================================================

Every class other than SOF and CFst was detected in every credited trial.
All SOF misses are March C- or March SS runs on a solid background. On a
solid background every read of an element expects the same value as the
previous read in sweep order, so the sense amplifier already holds the
expected value and a stuck-open cell reads correctly. On a checkerboard the
previous read comes from a physical neighbor of opposite value, and every
SOF was caught. [MA] states the SOF credit for a fixed sense-amplifier
output and needs a read after each transition, which holds for that model
but not for the previous-read model used here. The CFst misses were a
state coupling of two bits of one word that every background tested writes
with equal values, so neither algorithm can set the aggressor state apart
from the victim value.

Bridge coverage
===============

The 400 bridges (half AND, half OR) are placed between physical neighbors.
Each one runs March C- on a solid and on a checkerboard background, with
scrambling on (SESSION bit 0 set) and off. A plain checkerboard test
(⇕(w0); ⇕(r0); ⇕(w1); ⇕(r1) on a checkerboard background) is run alongside
for comparison. The results of seed 1 are given below.

=============================== =============== ===============
Run                             Scramble on     Scramble off
=============================== =============== ===============
March C-, either background     400 (100 %)     400 (100 %)
March C-, solid                 400             400
March C-, checkerboard          400             400
Checkerboard test               400 (100 %)     292 (73 %)
=============================== =============== ===============

March C- drives every pair of words through both orders of values, so it
catches every bridge between two words whatever the background. It can lose
only a bridge inside one word, which occurs at the mirror boundary of a
mirrored collar. Such a pair needs the physical checkerboard, and with the
scramble table off it is written with equal values. The same seed without
the random start state placed one such bridge, which March C- on the
checkerboard caught with scrambling on and missed with it off. The
checkerboard test shows the loss directly. With the scramble table off the
logical checkerboard places equal values on about a quarter of the neighbor
pairs, and those bridges are never excited. These figures are a report, not
a pass criterion.

Limits
======

The measurement does not cover the following.

- Faults in spare cells. The model carries them, but the ring build has no
  spares, so they are not part of the 4,000 faults.
- The intermittent cell. The repeat-read filter that it exercises is not
  built in this release.
- Port-interaction faults of two-port and dual-port macros, and retention
  faults, which the model does not contain.
