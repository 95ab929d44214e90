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
belongs to one pass of its pair list.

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
  Sequences and Fault Coverage*, section 1 (March notation), section 2
  (fault models), section 3 (the MATS family), section 4 (March C-),
  section 5 (March SS) and the summary table of section 6.
- [CB] *DFT March Algorithm and Checkerboard 2*, section 5.2 (how
  address decoder faults are caught), section 6.2 (why a checkerboard
  background is used), section 6.3 (checkerboard and March) and section 7
  (how algorithm and background are chosen).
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
section 9, and the intermittent cell exists for the repeat-read filter.

Transparent sessions
====================

In a transparent session every pair runs a prediction pass of reads only and
then a test pass of the transparent form, and the pair fails when the two MISR
signatures differ (specification, section "Transparent March"). A pair detects
a fault only when a read of the test pass, with its flip removed, returns
another word than the same read of the prediction pass. The prediction pass
reads the same cells in the same order, so a fault that corrupts a read in the
same way in both passes cancels. The test pass writes every cell relative to
the word a that it found, where a is the content at the start of the pair.
A fault that needs a particular value of a cell or of its aggressor is
therefore sensitized only for some contents. A class is credited to a
transparent built-in only when it is detected for every content and every
position of its cells in the address order.

The credit of each transparent built-in is given below. A bit outside the flip
mask F of an intra-word pair is never written with a new value (design review
TR-04), so stuck-at, transition, coupling and write-destructive faults are
credited on the solid pair only.

=========== ============================================ ========================
Built-in    Solid pair                                   Intra-word pair
=========== ============================================ ========================
MATS+       SAF, TF                                      None
March C-    SAF, TF, CFin, CFst with the aggressor in    AF (all four)
            another word, AF (all four)
March SS    SAF, TF, CFin, CFid and CFst with the        AF (all four), RDF, DRDF
            aggressor in another word, AF (all four),
            RDF, DRDF, WDF
=========== ============================================ ========================

The transparent MATS+ is ⇑(r,w̄); ⇓(r̄,w); ⇕(r), the form of the six-operation
MATS+, and keeps its credit. March C- and March SS lose SOF, and the state
and idempotent couplings between two cells of one word. An inversion coupling
keeps its credit inside one word. Bridges and the intermittent cell are credited
to no transparent built-in either. The reason for each class is given below.
A read "reads ā" when it returns ā once its flip is removed, while the
prediction pass read a at the same place.

=============== =========== ================================================================
Class           Credit      Reason
=============== =========== ================================================================
SAF             All three   The stuck cell holds its value s, so a = s. The w̄ of element 1
                            cannot move it, and the r̄ of element 2 reads s̄.
TF              All three   Every cell is written to ā and back to a (elements 1 and 2 of
                            MATS+, 1 to 4 of March C- and March SS), so the failing
                            transition is made for any a. The next read of the cell, in the
                            following element, reads ā where a is expected or a where ā is
                            expected.
SOF             None        The open cell returns what its IO latched on the previous read
                            of the port ([MA] section 2). Inside an element that read has
                            the same flip as the read of the open cell, so the flip cancels
                            and the word equals that of the prediction pass. The flip
                            changes only at the first address of an element, so the fault
                            is detected only when its word is the first or the last of the
                            address order, and then for any content.
CFin            March C-,   The aggressor makes one transition of each direction in the
                March SS    ascending elements 1 and 2 and again in the descending elements
                            3 and 4, whatever a holds. The victim is read first in every
                            element, so an inversion is read before the victim is written
                            again, on either side of the aggressor and also inside its
                            own word.
CFst, other     March C-,   Over elements 1 to 4 the writes of the two words meet all four
word            March SS    combinations of a and ā in aggressor and victim. For any
                            content the aggressor therefore holds its state at a write of
                            one of the words while the victim should hold the value opposite
                            to the forced one, and the victim's next read returns the forced
                            value.
CFid, other     March SS    The aggressor makes the sensitizing transition in element 1 or 2
word                        and again in element 3 or 4. At these two writes the victim
                            holds opposite values relative to a, so at one of them it does
                            not hold the forced value, and its next read returns the forced
                            value.
CFst, CFid,     None        Both cells are written together, so they hold their values of a
same word                   or both inverted. The fault is sensitized only when
                            a_agg ⊕ a_vic differs from s ⊕ v, with s the aggressor state
                            (CFst) or the value its transition ends at (CFid) and v the
                            forced value. An intra-word pair gives no better guarantee,
                            because the absolute values still come from a.
AF no cell      March C-,   Address x reads the floating level C in both passes and writes
                March SS    nowhere. The r̄ of element 2 reads C ⊕ F where the prediction
                            pass read C.
AF other cell   March C-,   Address x reads and writes word y. In element 1, whichever of x
                March SS    and y comes second reads y after the other has written
                            a_y ⊕ F into it.
AF shared cell  March C-,   Addresses x and y both select both words and read their wired
                March SS    word V. In element 1 the first of them writes V ⊕ F into both,
                            and the second reads V ⊕ F where the prediction pass read V.
AF two cells    March C-,   Writes through x also reach y, and x reads the wired word of
                March SS    the two. From x's first write on, y holds a word derived from
                            x's read, and for every content a read of x or y in element 1
                            or 2 differs from the prediction pass.
RDF, DRDF       March SS    The prediction pass reads every cell 13 times, an odd count, so
                            the faulty cell enters the test pass inverted. Its first read
                            of the test pass then returns a (RDF) or ā (DRDF) where the
                            first read of the prediction pass returned ā (RDF) or a (DRDF).
                            No write is needed, so intra-word pairs detect them as well.
WDF             March SS    The w of elements 1 and 3 writes a onto a, and the w̄ of elements
                            2 and 4 writes ā onto ā, so a non-transition write of either
                            value is made for any content. The r after that write reads the
                            flipped cell. A bit outside F of an intra-word pair receives
                            non-transition writes of a only and is detected only when a
                            equals the fault's value.
=============== =========== ================================================================

The transparent MATS+ and March C- make only transition writes on a solid
pair, so they never sensitize a WDF, and their detections of RDF, DRDF and
decoder faults are not credited, as in section 3.

The directed tests top_transparent_fault_mats, top_transparent_fault_march_cm
and top_transparent_fault_march_ss plant one fault of each credited class and
require FAIL with one signature record per failing pair. The tests
top_transparent_sof_escape and top_transparent_wdf_escape require PASS with no
record for a stuck-open cell inside the address order and for write-destructive
cells that no pair sensitizes, and FAIL for the stuck-open cell at the first
and last word and for the bit outside F that holds the fault's value.

Each credited row makes at least one read of the test pass differ from the
prediction pass. A difference in a single read word always changes the
signature, because every MISR step is invertible. Differences in several reads
can cancel with a probability of at most 2^-M per pair, M being the MISR
width of at least 32 bits, and that is the only miss of a credited class the
table allows.

Session pair lists
==================

A session runs a list of algorithm and background pairs, and the reference
documents treat the algorithm and the background as independent choices
whose combinations raise the coverage ([CB] section 6.3). The credit of an
algorithm is therefore measured over a session whose list holds that
algorithm with the backgrounds its credited classes need. The lists are
given below, with w the width of the collar.

================ ============================================ ==============
Algorithm        Backgrounds of the pair list                 Pairs
================ ============================================ ==============
MATS+            Solid, checkerboard, inverse checkerboard    3
MATS+ six-op     Solid, checkerboard, inverse checkerboard    3
March C-         Solid, checkerboard, inverse checkerboard,   3 + clog2(w)
                 intra-word 1 to clog2(w)
March SS         Solid, checkerboard, inverse checkerboard,   3 + clog2(w)
                 intra-word 1 to clog2(w)
================ ============================================ ==============

The collars of the ring build are 13 to 136 bits wide, so their March C- and
March SS lists hold 7 to 11 pairs. The choice rests on the following.

- The algorithms and their credit are stated on an all-zero initialization
  ([MA] section 1), which is the solid background. SAF and TF are
  single-cell classes and need nothing more, so the MATS+ lists hold the two
  checkerboards only because the single-background trials of section 7 draw
  from all three array backgrounds.
- A fault between two cells shows only while the two cells hold opposite
  values ([CB] section 6.2). [CB] sections 6.3 and 7 pair March C- with the
  solid background for the cells themselves and with the checkerboard and
  inverse checkerboard for neighbor interaction, and every list carries
  that set.
- The stuck-open model returns the value latched on the previous read of
  the port. [MA] section 2 asks for a read after each transition, which the
  model meets only when the previous read expected the opposite value. On
  a solid background every read of an element expects the value of the read
  before it, so SOF needs a checkerboard.
- The mux factor is even, so a checkerboard gives every bit of one word the
  same value, except across the mirror boundary of a mirrored collar.
  Coupling between two bits of one word is therefore left to the intra-word
  patterns. [MA] section 5 credits March SS with coupling inside a word
  under word-oriented backgrounds, and March C- is credited with CFin and
  CFst wherever the aggressor lies, so both get them. Pattern k sets bit b
  to bit k − 1 of b. Two bits of a word differ in at least one of the
  clog2(w) low digits of their index, so patterns 1 to clog2(w) give every
  pair of bits unequal values at least once. Pattern 0 is the solid
  background and is not repeated.

Every pair of one session uses the same address order, drawn at random from
row-fast and column-fast. The first three pairs are rotated so that pair 0
carries the background drawn at random for the single-background trial.

Detection rule
==============

Each session runs the pair list of one algorithm on one collar with
scrambling on. The testbench pops fail records while the session runs and
after it ends. A record explains a fault when its row, mux position and bit
range cover a cell of the fault, as listed below.

================== =========================================================
Class              Cells that explain a record
================== =========================================================
Single-cell        The victim cell
CFin, CFid, CFst   The victim cell
Bridges            Either cell
Decoder faults     Any bit of word x or word y
================== =========================================================

A fault is detected by an algorithm when any pair of its session reports a
record that the fault explains. A record that no injected fault explains
fails the test. Once every credited fault of the session has been
explained, the testbench stops popping and writes RUN_ABORT, because the
pairs still to come cannot change the outcome. The result of such a session
must be ABORTED with error ABORTED, or FAIL when the abort crossed the
result. A session with a credited fault still unexplained runs its whole
list. At the end of every session FIFO_COUNT plus the records popped plus
OVERFLOW_COUNT must equal FAIL_COUNT, and a session that was not aborted
must end FAIL exactly when FAIL_COUNT is nonzero.

The single-background figure counts a trial as detected when pair 0 of the
session caught the fault, which is what a session of that one pair would
report. Records leave the FIFO in issue order, and pair 1 cannot issue
before ops × depth cycles after the start write, so a record popped earlier
belongs to pair 0. For the first record of a fault popped later, the pair
field of word 1 is read.

Up to 12 faults share a collar in one session, fewer on small collars
(rows / 8). Their cells lie in different words and at least two physical
rows apart, so no fault can change the reads of another. Records lost to
overflow before the session settled leave in doubt a credited fault that no
record explains, or one first seen after pair 0. Such a fault runs again
alone, first on pair 0 and then, if still unseen, on the whole list.
Because a fault-free collar reports no fail (checked at the start on every
collar with the longest March SS list), a nonzero FAIL_COUNT of a solitary
run that overflows again counts as a detection by count.

Fault plan
==========

Every fault of the measurement is drawn from the seed before the first
clock edge. The draw fixes the class, the cells, the collar, the batch of
faults that share a session, and the leading background and address order
of the session of each algorithm. The 400 bridges are drawn the same way
after the 4,000 faults. Each batch is given to the collar with the least
estimated work so far, where a session is estimated at 1,500 cycles plus
the cost of the algorithm per word times the depth. A controller runs the
batches of its collars in plan order, faults before bridges.

The timing of the design can therefore change only when a result arrives,
not which faults are measured. Results are tallied in plan order, so the
misses are printed in the same order on every run. The testbench prints a
digest of the plan at the start of the run, which must match between two
runs of one seed. The split of the plan at seed 1 is given below.

====== ====== ====== ====== =======
Collar Depth  Width  Faults Bridges
====== ====== ====== ====== =======
0      1,536  64     360    36
1      256    40     560    55
2      896    22     350    42
3      256    40     568    52
4      960    96     322    42
5      192    24     936    96
6      96     13     340    21
7      256    136    564    56
====== ====== ====== ====== =======

The plusargs of the testbench are listed below. The line fault_detection
of the test list uses the defaults, and the transparent lines set
transparent, parts and part.

============ ======= ==========================================================
Plusarg      Default Meaning
============ ======= ==========================================================
faults       4,000   Faults drawn from the credited classes
bridges      400     Neighbor bridges
per_run      12      Largest batch on one collar
apb_idle     0       Idle cycles of the APB port after every access
transparent  0       When nonzero, run the measurement of transparent sessions
                     instead (section 7.1)
parts        1       Tests that share the transparent plan
part         1       Which of them runs, 1 to parts. Each case of a collar goes
                     to the part with the fewest estimated cycles on that
                     collar so far, in plan order.
============ ======= ==========================================================

A nonzero apb_idle moves every session in time without touching the plan.
Runs of 600 faults and 60 bridges at seed 1 with apb_idle 0 and 4 gave the
same digest and the same detection and bridge figures. Only the session
count, the pair-field reads and the overflow reruns differed.

Transparent plan
----------------

The measurement of transparent sessions draws a plan of its own from the
seed, with the same 15 classes and placement rules: 4,000 faults, then 400
bridges. A signature fail does not say which cell failed, so every fault
runs alone on its collar. Each fault goes to the collar with the least
estimated work, where a session is estimated at 1,500 cycles plus the pair
count times the pair cost per word of the specification (section
"Prediction and test passes") times the depth. Every session of the plan
has a content seed and an address order of its own. Before the session
the macro is filled from its content seed, that fault-free content is kept
and the fault is then placed.

A fault runs a transparent session of every built-in that section 4
credits with it. A fault that no built-in is credited with (SOF, and CFst
or CFid with the aggressor in the victim's word) runs March SS for
information only. Every session runs, with scrambling on, the solid pair
followed by the intra-word pairs 1 to clog2(w), all in one address order,
and it is never aborted. Each bridge runs March C- on the same list once
with scrambling on and once with it off.

A fault is detected by a built-in when the RESULT of its session is FAIL
and a signature record names a pair on which section 4 credits the fault.
Stuck-at and transition faults, CFin, CFst, CFid and WDF count on the
solid pair only, the decoder faults, RDF and DRDF on any pair. A credited
fault without such a record is a miss, and that includes MISR aliasing.

The testbench logs the read data of the macro during the session and
splits it into the prediction and test passes of each pair. The error
stream of a pair is the prediction stream XOR the test stream with the
flip of each read removed. A pair with a zero error stream was not
sensitized. A pair with a nonzero error stream that compacts to zero
aliased in the MISR. Every session is checked as listed below, and any
failed check fails the test.

- Exactly two passes of reads reach the macro for each pair.
- A pair makes a signature record exactly when its compacted error stream
  is nonzero. The record has zero in word 0 and in every field of word 1
  but valid, signature, collar, pair and background, with the pairs in
  increasing order and nothing lost to overflow.
- The RESULT has transparent set, BIRA status NONE, error NONE, no
  pair_na, and verdict FAIL exactly when a record was made.
- SIG_INFO gives the MISR width of the build and the first failing pair.
  SIG_PRED equals the signature of its prediction stream, and SIG_PRED XOR
  SIG_SEEN its compacted error stream.
- Every word outside the words of the fault holds its fault-free content
  again after the session.

Before its first fault each controller runs March SS on its fault-free
collar from random content, which must pass and leave every word as it was.

The split of the transparent plan at seed 1 (digest 59429a89) is given
below. Collar 6, the smallest, takes the most faults because the work is
balanced.

====== ====== ====== ======= ====== =======
Collar Depth  Width  Latency Faults Bridges
====== ====== ====== ======= ====== =======
0      1,536  64     1       86     9
1      256    40     2       441    43
2      896    22     3       131    13
3      256    40     1       500    52
4      960    96     2       102    11
5      192    24     3       607    56
6      96     13     1       1,746  175
7      256    136    1       387    41
====== ====== ====== ======= ====== =======

Results
=======

The detection test is the line ``fault_detection`` of the test list
(``make test``), which runs 4,000 faults drawn evenly from the credited
classes and 400 bridges at seed 1 with a random start state of sno_top.
Each fault runs under every algorithm that is credited with its class, and
each such pairing is one credited fault. Every miss is printed with its
class, cells, algorithm, pair list and address order, followed by the
totals. The measured results are given below.

=================================== ==============================================
Quantity                            Result
=================================== ==============================================
Plan digest, seed 1                 0cb4cbea
Credited faults detected in         8,595 of 8,595 (100.00 %)
sessions
Target                              At least 99 %, met
Misses                              None
Single-background trials detected   8,419 of 8,595 (97.95 %), for information
Single-background misses            176 SOF on a solid background (79 March C-,
                                    97 March SS)
Records explained by no fault       None
Sessions, bridge runs included      3,693, of which 3,577 aborted once settled
Overflow reruns                     50, no detection by count
Simulated time                      5.03 million clk cycles
Run time                            77 s alone under the simulator, 183 to 191 s in
                                    .ci/run beside other tests
=================================== ==============================================

Every class was detected in every credited session. All misses of the
single-background trials are stuck-open faults on a solid background, and
the checkerboard pair of the same session caught every one of them. The run
time is set by register traffic on the one APB port, which is busy for
about 89 % of the simulated cycles.

Results of transparent sessions
-------------------------------

The transparent measurement is run by the lines fault_detection_transp_1
to fault_detection_transp_8 of the test list (``make test``). Each draws
the plan of section 7.1 at seed 1 with a random start state of sno_top and
runs one eighth of it. The cases of each collar are dealt to the eight
parts by their estimated cycles, so that the parts take about the same
time and run side by side. Each
fault counts once for every built-in credited with it. Every miss is
printed with its class, cells, built-in, address order and whether it was
not sensitized or aliased, and each test fails below 99 %. The results of
the eight tests together are given below.

=================================== ==============================================
Quantity                            Result
=================================== ==============================================
Plan digest, seed 1                 59429a89
Credited faults detected            7,394 of 7,394 (100.00 %)
MATS+                               1,034 of 1,034 (SAF, TF)
March C-                            2,619 of 2,619
March SS                            3,741 of 3,741
Target                              At least 99 %, met
Misses                              None, so none aliased
Pairs whose record disagreed with   None
the read streams
Faults credited to no built-in      4 of 259 detected by March SS, for information
                                    (2 of 257 SOF, 2 of 2 CFst in one word)
Sessions                            8,517 with 34,180 signature records
Simulated time                      6.35 to 6.63 million clk cycles for each of the
                                    eight tests, 52.2 million in all
Run time                            172 to 244 s for each of the eight tests under
                                    the simulator, in .ci/run on six cores beside
                                    other tests
=================================== ==============================================

Every credited class was detected by every built-in credited with it, on a
pair on which it is credited, each class between 245 and 302 times per
built-in. Two of the 257 stuck-open faults changed a signature. The two
same-word CFst faults that the plan drew were detected, although no
built-in is credited with them. The bridge results of the same runs are
given below.

=============================== =============== ===============
Run                             Scramble on     Scramble off
=============================== =============== ===============
March C-, solid and intra-word  400 (100 %)     400 (100 %)
March C-, solid pair            400             400
=============================== =============== ===============

The plan holds no bridge inside one word, so the loss at the mirror
boundary that section 9 describes is not measured in transparent sessions.
A run of the whole plan in one test took 1,106 s on a loaded host, close to
the limit of 1,500 s per test, which is why it is split over eight tests.

Bridge coverage
===============

The 400 bridges (half AND, half OR) are placed between physical neighbors.
Each one runs March C- on a solid and on a checkerboard background, with
scrambling on (SESSION bit 0 set) and off, each background in a session of
its own. A plain checkerboard test (⇕(w0); ⇕(r0); ⇕(w1); ⇕(r1) on a
checkerboard background) is run alongside for comparison. Every bridge that
neither March C- session detects is printed. The results of seed 1 are
given below.

=============================== =============== ===============
Run                             Scramble on     Scramble off
=============================== =============== ===============
March C-, either background     400 (100 %)     398 (99.50 %)
March C-, solid                 398             398
March C-, checkerboard          400             398
Checkerboard test               400 (100 %)     283 (70.75 %)
=============================== =============== ===============

March C- drives every pair of words through both orders of values, so it
catches every bridge between two words whatever the background. It can lose
only a bridge inside one word, which occurs at the mirror boundary of a
mirrored collar. Two of the 400 bridges lie there, both on collar 5 between
physical columns 47 and 48. The solid background writes both cells with
one value, so only the physical checkerboard with scrambling on excites
them, and with the scramble table off the logical checkerboard writes them
with equal values too. The checkerboard test shows the loss directly. With
the scramble table off the logical checkerboard places equal values on
about 30 % of the neighbor pairs, and those bridges are never excited.
These figures are a report, not a pass criterion.

Signature test
==============

ROM faults
----------

ROM fault detection is measured on the sweep build SNO_CFG_ROM by the
testbench dv/fault/tb_rom_fault.sv (file list dv/fault/rom_fault.f). The
ROM collars read their images from dv/tests/cases. Every session is a
normal session with the ROM collars of one controller in MASK, and each
collar carries at most one fault. A fault sits on a physical row, bit line
or decoder line and reaches the words through the collar's row
permutation, mux and mirror. A bit line is a physical column as section 2
gives it. The classes are listed below.

============== ================================================================
Class          Behaviour in the model
============== ================================================================
Wrong cell     The cell holds the inverse of its image bit
AND, OR bridge Bit lines k and k + 1 both read the AND (OR) of their two cells
               in the selected row
AF no word     Decoder line x selects nothing, and the read gives all zeros or
               all ones
AF two words   x selects x and y, read as a wired AND or OR
AF shared      x and y both select x and y
AF other word  x selects y
Open bit line  The IO of the open bit line gives the bit that its sense
               amplifier latched on the previous read
============== ================================================================

A decoder line is the word line of a physical row or the select line of a
mux position, each in half of the placements. Line y differs from x in one
address bit, and the wired level is drawn for each fault.

The testbench model takes the image and the fault and gives the 2n reads of
the pass in the order of the interface specification (section 17.2), and
their signature. The macro model answers the reads that the design issues
with the same fault and requires exactly those 2n reads on consecutive
cycles, with no write. A fault is detected when it changes at least one
read of the model and the RESULT of its collar is FAIL. A fault whose
changed reads leave the signature equal to rom_signature has aliased and
counts as a miss. A fault that changes no read is counted apart and is not
detected, so the figure is taken over every drawn fault. Each session is
also checked as listed below, and any failed check fails the test.

- Each ROM collar of MASK ends FAIL exactly when the model signature
  differs from rom_signature, and every other RESULT field is zero.
- Each FAIL makes exactly one record, with valid, signature and the collar
  index set and every other field zero, in collar order. FAIL_COUNT and
  FIFO_COUNT equal the number of failing collars, with no overflow.
- SIG_LAST and SIG_LAST_INFO give the model signature of the last collar,
  and SIG_INFO, SIG_SEEN and SIG_PRED the first failing collar with its
  model signature and rom_signature. Signature bits at and above M read
  zero.
- Each controller runs its ROM collars without a fault before the first
  fault and after the last, and every collar must pass.

The plan is drawn from the seed before the first clock edge. The 16,384-word
ROM of controller 1 takes 20 faults, because its pass is 32,768 reads long,
and the 64-word and 1,536-word ROMs of controller 0 share the other 980.
Each collar deals the eight classes in turn, and the two controllers run at
the same time.

The test rom_fault_model checks the model alone. The model's signature of
each image must equal the constant of the build, every address and bit of
each ROM collar must reach a cell of its own, and the faults of each class
may change only the reads and bits that their lines reach.

Table content check
-------------------

The content check runs on the 2P collar of 256 words of 16 bits
(controller 1, collar 2) in the same testbench. The table is random content
from the seed, loaded into the macro model, and SIG_EXPECT of the collar
holds its model signature. Every session is transparent with one SIGNATURE
pair. Each of 1,000 sessions first inverts one to all bits of one word,
both drawn at random, and the word is restored after the session. Such a
session must end FAIL with one signature record, SIG_LAST must equal the
model signature of the corrupted table, and the macro must see exactly the
2n reads of the pass and no write. A session on the intact table before the
first corruption and after the last must pass.

The corrupted word is read twice, d < 2n reads apart, so its error e enters
the MISR as e(x^d + 1). The polynomial of section 16.5 of the interface
specification is primitive of degree M, at least the width, and 2^M − 1 is
above 2n, so it never divides that product and the check cannot alias
(doc/design_review.rst). The test confirms this for the drawn corruptions.

Signature results
-----------------

The figures are measured by the lines rom_fault_detection and
rom_content_check of the test list (``make test``), at seed 1 with a random
start state of sno_top. The results are given below.

=================================== ==============================================
Quantity                            Result
=================================== ==============================================
ROM plan digest, seed 1             f684ae34
ROM faults detected                 1,000 of 1,000 (100.00 %)
Each of the eight classes           125 of 125
Target                              At least 99 % of the 1,000 drawn faults, met
Misses                              None, so none aliased
Faults that changed no read         None
Fault-free ROM sessions             4, every ROM collar passed
ROM sessions                        514, 2.03 million clk cycles
Corrupted tables detected           1,000 of 1,000, each with one signature record
Intact table sessions               2 of 2 passed
Corruptions aliased in the model    None
Content sessions                    1,002, 1.27 million clk cycles
Run time                            46 s (rom_fault_detection) and 32 s
                                    (rom_content_check) under the simulator, run
                                    side by side
=================================== ==============================================

The plusargs of the testbench are listed below.

============== ============== ==================================================
Plusarg        Default        Meaning
============== ============== ==================================================
faults         1,000          ROM faults drawn
deep           20             Of them, faults on ROM collars over 4,096 words
content        off            Run the content check instead
corruptions    1,000          Corrupted sessions of the content check
content_collar first 2P       Global index of the collar of the content check
model_only     off            Check the model alone and end (rom_fault_model)
image_dir      dv/tests/cases Folder of the ROM images
============== ============== ==================================================

CAM match-line test
===================

CAM faults
----------

CAM fault detection is measured on the sweep build SNO_CFG_CAM by the
testbench dv/fault/tb_cam_fault.sv (file list dv/fault/cam_fault.f). Its
three CAM collars are 16 × 8 at SL 1 (controller 0), and 48 × 9 at SL 3
and 128 × 144 at SL 2 (controller 1). Each CAM collar has a core model
(class ``cam_model`` of dv/tb/tb_cam_pkg.sv) that holds a word and a valid
bit per entry. A search drives a true and a complement line for each key
bit, laid out interleaved (true 0, complement 0, true 1 and so on). A cell
discharges its match line when it stores 1 and its complement line is high,
or stores 0 and its true line is high. A match line is high when its entry
is valid and no cell discharges it. The encoder gives the lowest high match
line, hit and multi-hit. The classes are listed below.

================== ================================================================
Class              Behaviour in the model
================== ================================================================
Cell SA0, SA1      One stored bit of an entry reads 0 (1) whatever is written
Compare never      One cell never discharges its match line
Compare always     One cell always discharges its match line
Match line SA0/1   The match line of an entry is stuck at 0 (1)
Match AND, OR      Match lines e and e + 1 both give the AND (OR) of the two
Valid SA0, SA1     The valid bit of an entry is stuck at 0 (1)
Decoder none       A write to entry e changes no entry
Decoder wrong      A write to entry e goes to entry y instead
Decoder second     A write to entry e also goes to entry y
Search SA0, SA1    One search line is stuck at 0 (1)
Search AND, OR     Adjacent search lines k and k + 1 both carry the AND (OR) of
                   the two
Encoder SA0, SA1   One bit of the encoded entry is stuck at 0 (1)
Multi-hit SA0, SA1 The multi-hit output is stuck at 0 (1)
================== ================================================================

Entry y is drawn at random among the other entries. The search-line, encoder
and multi-hit faults are shared by every entry, and the others are entry
faults. An entry fault is credited only when a fail record of its collar
names one of its entries, which means that the lowest or highest wrong bit
of the record is the match line of that entry (either entry of a bridge,
entry e or y of a decoder fault). A shared fault is credited when the
collar ends FAIL. The figure is taken over every drawn fault.

Every session is a normal session with the CAM collars of one controller
in MASK, and each collar carries at most one fault. The content of every
CAM collar is random before each session, as after power-up. The macro
model requires the 20n + 4w + 4 operations of CAM-ML in the order of the
interface specification on consecutive cycles, with the key, entry, word
and valid bit of each. Each session is also checked as listed below, and
any failed check fails the test.

- Each CAM collar of MASK ends FAIL exactly when the model has a failing
  search, and every other RESULT field is zero.
- FAIL_COUNT equals the failing searches of the model, FIFO_COUNT holds up
  to 32 of them and OVERFLOW_COUNT the rest. Every record in the FIFO
  equals the model's record of that search in all fields, in collar and
  issue order.
- After CAM-ML every entry reads invalid, except the entries that the fault
  itself names.
- Each controller runs its CAM collars without a fault before the first
  fault and after the last, and every collar must pass.

The 48-entry collar runs ahead of the 128-entry collar in the same session.
When the model gives the 48-entry collar 32 or more failing searches, its
records fill the FIFO, so the 128-entry collar takes the next shared fault of
its plan for that session, or none. The plan is drawn from the seed before
the first clock edge. Each CAM collar takes a third of the faults and deals
the 21 classes in turn, and the two controllers run at the same time.

Model check
-----------

The test cam_model_check runs CAM-ML on the core model alone. On a good CAM
of 16 × 8, 17 × 8, 48 × 9 and 128 × 144 with random content it must issue
20n + 4w + 4 operations, fail no search and leave every entry invalid. Every
fault of each class must fail a search and be credited by the rule above.
Each adjacent search-line bridge is also run on 16 × 8, 17 × 8 and 48 × 9.
With the solid words alone, every AND bridge of complement line b and true
line b + 1 must escape and every other bridge must be caught, and the full
CAM-ML must catch them all.

The same check runs the bridges with the true lines placed before the
complement lines. There the full CAM-ML catches every bridge except, at an
odd width, the AND bridge of true line w − 1 and complement line 0, because
both alternating words hold the same value in their first and last bits.
That layout is not the macro's and is not part of the measurement.

CAM results
-----------

The figure is measured by the line cam_fault_detection of the test list
(``make test``), at seed 1 with a random start state of sno_top. The results
are given below.

=================================== ==============================================
Quantity                            Result
=================================== ==============================================
CAM plan digest, seed 1             92ddb9a3
CAM faults detected                 1,000 of 1,000 (100.00 %)
Each of the 21 classes              All of its 47 or 48 faults
Each CAM collar                     333, 333 and 334 of 333, 333 and 334
Target                              At least 99 % of the 1,000 drawn faults, met
Misses                              None
Fault-free CAM sessions             4, every CAM collar passed
CAM sessions                        792, 2.33 million clk cycles
Run time                            27 s, 38 CPU-s with the build, under the
                                    simulator
=================================== ==============================================

The plusarg ``faults`` (default 1,000) sets the number of CAM faults drawn.

Limits
======

The measurement does not cover the following.

- Faults in spare cells. The model carries them, but the ring build has no
  spares, so they are not part of the 4,000 faults.
- The intermittent cell. The repeat-read filter that it exercises is not
  built in this release.
- Port-interaction faults of two-port and dual-port macros, and retention
  faults, which the model does not contain.
