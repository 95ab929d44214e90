..
   ===========================================================================
   timing.rst : synthesis, layout and timing results
   ===========================================================================

=====================================
Sinoite-MBIST Synthesis and Timing
=====================================

.. sectnum::

Design and Clocks
=================

Sinoite-MBIST has two clocks. The core clock (``clk_i``) runs the hub, the
ring, the controllers and the collars, and the JTAG clock (``tck_i``) runs
the TAP. The two are asynchronous and meet only in synchronizers, so
``syn/sno_top.sdc`` declares them as asynchronous clock groups.

The clocks and port delays of ``syn/sno_top.sdc`` are listed below. Every
port has a separate minimum and maximum delay, the resets included. Times are
in picoseconds, the unit of the ASAP7 libraries.

======================  ===========  ==============  ==============
Clock or ports          Period (ps)  Max delay (ps)  Min delay (ps)
======================  ===========  ==============  ==============
``clk``                 3,000        \-              \-
``tck``                 20,000       \-              \-
Core inputs, outputs    \-           900             150
``rst_n_i`` (on clk)    \-           900             150
JTAG inputs, outputs    \-           6,000           1,000
``trst_n_i`` (on tck)   \-           6,000           1,000
``ring_i`` (hub alone)  \-           300             150
======================  ===========  ==============  ==============

The same file constrains the hub when it is laid out alone. Its ring input
is driven from a register inside ``sno_top`` (a link stage or the output
register of the last node), so it is given the budget of that register
instead of the 900 ps of a chip port.

Every timing figure in this document is for the ASAP7 RVT cells. Setup is
signed off at the slow corner (WC: SS, 0.63 V, 100 C) and hold at both the
slow and the fast corner (BC: FF, 0.77 V, 25 C). No timing exception other
than the clock groups is used.

Synthesis of the Full Build
===========================

``make synth`` synthesizes the default build (``sno_top``, 4 controllers of
16 collars) against the slow-corner libraries. The run fails on negative
setup slack, on a figure it cannot read, on a latch or combinational loop,
and on a constraint that was not applied. The tools and their settings are
described in ``tools/README.rst``.

The figures of the last ``make synth`` run are given below. The run took
about 2 minutes on three threads.

================================  ==========
Figure                            Value
================================  ==========
Cells                             319,738
Registers                         57,298
Cell area, macros included        46,716 um2
Register file macros              4 (917 um2)
Worst setup slack, clk            +530 ps
Worst setup slack, tck            +3,902 ps
Layout estimate, clk              +16 ps
Latch, loop or undriven warnings  none
Unconstrained ports or flops      none
================================  ==========

The slacks of the table take the clocks as ideal and estimate wires by
fan-out. The worst such path runs from the next pair entry of a sequencer
(``u_seq.next_entry_q``) through the element lookup to the read map of the
first element in the transparent sequencer (``u_transp.first_map_q``). The
layout estimate also counts a clock tree, port buffers and wire loads by
area. Its worst path runs from the operation register of a collar
(``g_collar[61].u_collar.op_q``) through the background expander and the
origin-relative write data to a macro request port (``mem_req_o``), which has
an output delay of 900 ps. Over the last four runs this estimate lay between
13 ps and 262 ps, and it fell below 20 ps with the smaller program store,
which is far from this path. This path is therefore the first one to watch
in layout.

Cells per Unit
--------------

The netlist is flat, so the cells of each unit are counted in it. Every
register counts in its own unit, and every other cell counts in the units
whose registers or output ports it drives, in equal shares where it drives
more than one. The figures are rounded, so a column can differ from the
total by two cells. In release 1.0 the result register was part of run
control.

The cells of each unit in the ``make synth`` netlists of release 1.0 and of
the current RTL are listed below.

=============================  ===================  ===================  ========
Unit                           1.0, ``make synth``  Now, ``make synth``  Change
=============================  ===================  ===================  ========
Collars (64)                   95,828               135,247              +39,419
Collar repair registers        30,696               30,040               -656
Comparator                     17,239               22,680               +5,441
MISR                           0                    5,784                +5,784
Fail FIFO                      30,022               30,486               +464
Sequencer                      7,921                9,466                +1,545
Transparent sequencer          0                    4,375                +4,375
Program store                  12,941               10,222               -2,719
Controller registers           27,890               28,531               +641
Run control                    10,735               7,294                -3,441
Controller result              0                    4,717                +4,717
BIRA                           7,713                7,788                +75
Controller node and rest       5,963                6,040                +77
Scheduler                      5,096                5,212                +116
Period timer                   0                    431                  +431
Hub registers                  833                  941                  +108
Fuse and repair table          6,537                6,579                +42
Access, network and rest       3,960                3,905                -55
Total                          263,372              319,738              +56,366
=============================  ===================  ===================  ========

Most of the growth is in the collars. Each collar has an origin register as
wide as its macro (3,966 bits over the build) and a pipe that carries the
origin mark and flip code of each read to its data (550 bits). Every bit of
the width also needs the flip pattern XORed into the loaded word and the
origin XORed into the write data. The comparator holds the predicted
signature and the SIG_PRED and SIG_SEEN words (576 bits each over the four
controllers) beside the MISR. The program store keeps only the fields of a
pair word, because a word with a reserved bit set is refused, and this
removed 1,280 registers.

Memory Arrays
-------------

The RAM wrapper (``sno_ram_1r1w``) keeps an array of up to 4,096 bits in
flops. A larger array is built from the ASAP7 1R1W register file
(``fakeregfile_64x64``, 64 words of 64 bits), with macros side by side for
width and in banks of 64 words for depth. Every macro is written with all
mask bits set, and unused data bits of the last column are tied off. The
macro reads on the clock edge before the write of that edge lands, so a read
of the word being written returns the old word, and its read data holds until
the next read, as the flop array does. The synthesis memory limit is
4,096 bits, so an array that is not mapped fails the run.

The arrays of the default build are listed below.

=================================  =============  =====  ====================
Array                              Words x bits   Bits   Mapping
=================================  =============  =====  ====================
Repair table (``u_hub.u_table``)   64 x 79        5,056  2 macros side by side
Fuse shadow (``u_hub.u_fuse``)     64 x 76        4,864  2 macros side by side
Fail FIFO, each controller         32 x 60        1,920  flops
=================================  =============  =====  ====================

The macro model for simulation is ``rtl/models/fakeregfile_64x64.sv``, listed
in ``rtl/models/macros.f``. Lint reads it with every build. Synthesis, the
elaboration check, layout and the equivalence check take the macro from the
platform's Liberty and LEF views as a black box. The Liberty view has one
corner (TT, 0.7 V), which is used at both sign-off corners. The test
``ram_unit`` runs the wrapper in flops and in macros, at full and partial
depth, against a reference array.

Worst Core Clock Paths
----------------------

The ten endpoints with the least setup slack on ``clk`` are listed below.
They are the registered first element of the next pass in the transparent
sequencer (``u_seq.u_transp.first_map_q`` and ``first_word_q``). The path
starts at the next pair entry (``u_seq.next_entry_q``) and runs through the
built-in element table, the read map of a prediction pass and the pause
skip (``rtl/sno_seq_transp.sv``). It meets the clock.

=====  ==============================================  ===========
Rank   Endpoint                                        Slack (ps)
=====  ==============================================  ===========
1      ``g_ctrl[2]`` ``u_transp.first_map_q[10]``      +323.5
2      ``g_ctrl[0]`` ``u_transp.first_word_q[22]``     +328.6
3      ``g_ctrl[2]`` ``u_transp.first_map_q[11]``      +331.9
4      ``g_ctrl[0]`` ``u_transp.first_word_q[21]``     +337.8
5      ``g_ctrl[2]`` ``u_transp.first_map_q[9]``       +384.0
6      ``g_ctrl[0]`` ``u_transp.first_map_q[6]``       +389.7
7      ``g_ctrl[0]`` ``u_transp.first_map_q[8]``       +389.7
8      ``g_ctrl[0]`` ``u_transp.first_map_q[0]``       +390.7
9      ``g_ctrl[0]`` ``u_transp.first_map_q[1]``       +390.7
10     ``g_ctrl[0]`` ``u_transp.first_map_q[2]``       +390.7
=====  ==============================================  ===========

The worst ``tck`` paths end at the ``tdo_o`` and ``tdo_en_o`` outputs, which
are launched on the falling edge of ``tck``.

Before layout, 1,739 nets are over the slew limit and 17 over the capacitance
limit of the libraries. The largest is the synchronized core reset, which is
left unbuffered before placement. The layout flow buffers these nets.

Layout
======

The full build is past 40,000 cells, so ``make pnr`` lays out two parts of it
under the same SDC file and the same layout settings (``syn/config.mk``). The
reduced build keeps every unit and holds all its arrays in flops. The hub of
the default build, laid out alone, holds the four register file macros.

The two parts are listed below.

========================  ======================  ==============================
Part                      Make target             Arrays over 4,096 bits
========================  ======================  ==============================
Reduced build             ``pnr-sno_top_small``   none, every array in flops
Hub of the default build  ``pnr-sno_hub``         repair table and fuse shadow
========================  ======================  ==============================

``syn/sno_top_small.sv`` instantiates ``sno_top`` with the configuration
below. Its two collars are the deepest single-port and the widest dual-port
memory of controller 1 of the default build.

======================  ==============================================
Parameter               Value
======================  ==============================================
``num_ctrl``            1
``collars_per_ctrl``    2
``collar[0]``           ``default_collar(1, 0)``: SP, 16,384 x 64, RL 2
``collar[1]``           ``default_collar(1, 1)``: DP, 4,096 x 128, RL 2
Other fields            as ``SNO_CFG_DEFAULT``
======================  ==============================================

The configuration is ``SNO_CFG_SMALL`` of ``rtl/sno_pkg.sv``, so the
gate-level test and the tests of the reduced build use the same one.

Each part is synthesized as ``make synth`` does. Placement, clock tree
synthesis, routing and the final reports of the stock OpenROAD flow follow.
The macros are placed by the flow's macro placer with a halo of 2 um, their
LEF and Liberty views are added to the platform's, and their power pins are
joined to the grid on M4 and M5. The routed netlist is then proved equal to
the RTL. A run fails on an unrouted net, a router DRC violation, negative
setup or hold slack at either corner, or a failed proof.

The results of the last ``make pnr`` run are given below. It was made on
the present RTL, with transparent March, the period timer and the fixes of
their review. The layout estimate of ``make synth`` named the collar's
origin-relative write data to the macro port as its worst path, and the
reduced build holds that path in both of its collars. It meets the clock
with the margin listed.

==============================  ==================  ==================
Figure                          ``sno_top_small``   ``sno_hub``
==============================  ==================  ==================
Worst setup slack, WC           +912 ps             +1,124 ps
Worst hold slack, WC            +54.7 ps            +22.7 ps
Worst setup slack, BC           +1,051 ps           +1,645 ps
Worst hold slack, BC            +23.0 ps            +19.1 ps
Cells after synthesis           43,991              17,379
Standard cells after layout     52,525              22,496
Macros placed                   0                   4 (936 um2)
Area after layout, with macros  7,486 um2           4,113 um2
Core utilization                43%                 44%
Unrouted nets                   0                   0
Router DRC violations           0                   0
Antenna violations              0                   0
Equivalence                     proved              proved, 4 boxes
==============================  ==================  ==================

Equivalence
-----------

The routed netlist of each part is proved equal to its RTL, and ``make pnr``
fails without that proof. The proof compares the outputs with registers free
to be merged or moved, from any start state of the RTL. The macros are black
boxes on both sides and are compared at their pins, so the proof covers the
logic around them and not their contents. Two further limits apply. The RTL
holds x values (x constants and out-of-range indexes), which the proof lets
take any value. With two clocks the check for glitches on clocks and resets
and for clock crossings is off, so crossings rest on the synchronizer
wrappers and their assertions.

Gate-Level Simulation
=====================

``make gate`` runs the top-level test ``gate_session`` of the top-level
testbench with ``SNO_TB_PORTS_ONLY`` defined, so the testbench reads no net
inside the design, first on the RTL of the reduced build and then on its
synthesized netlist (synthesized as ``make pnr`` does). The netlist runs
with the ASAP7 cell models and without timing, and every register starts at
X. The testbench holds both resets for 20 core cycles and, eight core cycles
after their release, fails on any unknown bit of an output port. The
session then reads IDCODE, ``HUB_ID`` and ``CONFIG``, starts MATS+ over JTAG
and March C- over APB on both collars, each with an injected stuck-at cell,
and checks the results, BIRA allocations, table entries, REPAIR_HELD, fail
records and counters against the reference model. The same test runs in
``make test`` on the RTL as ``top_gate_session_ports``.

The results of the last ``make gate`` run, on the present RTL, are given
below. The wall times were taken on a shared machine.

====================================  ============  ============
Check                                 RTL           Netlist
====================================  ============  ============
Every output known after reset        pass          pass
JTAG MATS+ and APB March C- session   pass          pass
Wall time of the run                  86 s          174 s
====================================  ============  ============

Open Items
==========

The following were not run at the time of writing:

- The layout of the full build, and the equivalence proof of its netlist.
- A layout of a build with more than one ring node.
- A gate-level simulation with timing.
