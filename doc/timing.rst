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
16 collars) against the slow-corner libraries. It also synthesizes the ROM
sweep build (``sno_top_rom``, ``SNO_CFG_ROM``, 2 controllers of 3 collars,
three of them ROM collars), so that the ROM collar and the signature logic
at a MISR width of 144 bits are timed, and the CAM sweep build
(``sno_top_cam``, ``SNO_CFG_CAM``, 2 controllers of 3 collars, three of them
CAM collars). The run fails on negative setup slack,
on a figure it cannot read, on a latch or combinational loop, and on a
constraint that was not applied. The tools and their settings are
described in ``tools/README.rst``.

The figures of the last ``make synth`` run, on the RTL with the signature
test, are given below. The run took 91 s with ``SYNTH_THREADS=3`` for both
builds.

================================  ==============  ==============
Figure                            ``sno_top``     ``sno_top_rom``
================================  ==============  ==============
Cells                             360,130         85,375
Registers                         67,946          19,745
Cell area, macros included        52,565 um2      13,137 um2
Register file macros              4 (917 um2)     0
Worst setup slack, clk            +339 ps         +466 ps
Worst setup slack, tck            +3,901 ps       +3,903 ps
Layout estimate, clk              +207 ps         +637 ps
Latch, loop or undriven warnings  none            none
Unconstrained ports or flops      none            none
================================  ==============  ==============

The CAM sweep build was first synthesized on the RTL whose collars and
controllers do not yet hold the CAM data path, so its figures, listed below,
are a baseline for that work and not those of the finished feature.

================================  ===============
Figure                            ``sno_top_cam``
================================  ===============
Cells                             90,689
Registers                         20,272
Cell area, macros included        13,779 um2
Register file macros              0
Worst setup slack, clk            +533 ps
Worst setup slack, tck            +3,903 ps
Layout estimate, clk              +542 ps
Latch, loop or undriven warnings  none
================================  ===============

In release 1.1 the default build had 319,738 cells, 57,298 registers and
46,716 um2, with +530 ps of setup slack on ``clk`` and a layout estimate of
+16 ps.

The slacks of the table take the clocks as ideal and estimate wires by
fan-out. The worst such path runs from the next pair entry of a sequencer
(``u_seq.next_entry_q``) through the element lookup to the read map of the
first element in the transparent sequencer (``u_transp.first_map_q``). The
layout estimate also counts a clock tree, port buffers and wire loads by
area. Its worst path runs from the operation register of a collar
(``g_collar[61].u_collar.op_q``) through the background expander and the
origin-relative write data to a macro request port (``mem_req_o``), which has
an output delay of 900 ps. Over the last five runs this estimate lay between
13 ps and 262 ps, and it fell below 20 ps with the smaller program store,
which is far from this path. This path is therefore the first one to watch
in layout. In the ROM build the sequencer path above leads both by ideal clocks and
in the layout estimate, at +637 ps.

Cells per Unit
--------------

The cells of each unit are counted in a run of ``make synth`` with
``SYNTH_HIERARCHY=units``, which keeps every module as a group of cells.
Every module counts in its own unit, and helper modules such as ``sno_bg``,
``sno_addr`` and the RAM wrapper count in the unit that instantiates them.
The run keeps buffers at every module boundary and loses the constant
folding across modules, so its total is 17 % above the flat netlist of the
same RTL, and more than half of the cells of ``sno_top`` itself are such
buffers. Release 1.1 (``bf0f405``) was counted in the same way, because the
figures given for it before were taken from its flat netlist.

The cells of each unit in the ``SYNTH_HIERARCHY=units`` runs of release 1.1
and of the current RTL are listed below. The modules of each run's cell
report (``cells.rpt``) were summed into these units outside the make
targets, so no target prints this table. The flat ``make synth`` netlists
have 319,738 and 360,130 cells.

=============================  ===================  ===================  ========
Unit                           1.1                  Now                  Change
=============================  ===================  ===================  ========
Collars (64)                   117,977              118,206              +229
Collar repair registers        29,469               29,443               -26
Comparator                     26,856               23,732               -3,124
Signature compare              0                    7,746                +7,746
MISR                           2,906                2,935                +29
Fail FIFO                      30,056               28,493               -1,563
Sequencer                      11,250               11,849               +599
Transparent sequencer          2,439                3,844                +1,405
Program store                  9,715                9,003                -712
Controller registers           26,763               26,037               -726
SIG_EXPECT table               0                    34,011               +34,011
Run control                    8,101                8,367                +266
Controller result              2,481                2,556                +75
BIRA                           7,621                7,650                +29
Controller node and rest       9,224                10,110               +886
Scheduler                      5,197                5,057                -140
Period timer                   410                  411                  +1
Hub registers                  799                  806                  +7
Fuse and repair table          6,344                6,269                -75
Access, network and rest       84,100               83,780               -320
Total                          381,708              420,305              +38,597
=============================  ===================  ===================  ========

Most of the growth is in the SIG_EXPECT table, which holds 16 entries of
144 bits per controller in flops (9,216 registers over the build), with its
read multiplexer. Part of the comparator moved into the signature compare
(``sno_cmp_sig``), which also holds the predicted signature and the SIG_PRED
and SIG_SEEN words. The default build has no ROM collar, so the ROM logic of
the collar and the comparator's constant table are removed in synthesis,
and the collars grew by 229 cells only.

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
Fail FIFO, each controller         32 x 61        1,952  flops
SIG_EXPECT table, each controller  16 x 144       2,304  flops, 5 words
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

The ten endpoints with the least setup slack on ``clk`` in the last
``make synth`` run of the default build are listed below. They are the
registered first element of the next pass in the transparent sequencer
(``u_seq.u_transp.first_map_q`` and ``first_word_q``). The path starts at the
next pair entry (``u_seq.next_entry_q``) and runs through the built-in
element table, the read map of a prediction pass and the pause skip
(``rtl/sno_seq_transp.sv``). It meets the clock.

=====  ==============================================  ===========
Rank   Endpoint                                        Slack (ps)
=====  ==============================================  ===========
1      ``g_ctrl[1]`` ``u_transp.first_map_q[1]``       +338.8
2      ``g_ctrl[1]`` ``u_transp.first_map_q[2]``       +350.0
3      ``g_ctrl[1]`` ``u_transp.first_map_q[5]``       +376.8
4      ``g_ctrl[1]`` ``u_transp.first_word_q[22]``     +378.2
5      ``g_ctrl[1]`` ``u_transp.first_map_q[4]``       +384.2
6      ``g_ctrl[1]`` ``u_transp.first_word_q[21]``     +385.3
7      ``g_ctrl[3]`` ``u_transp.first_map_q[0]``       +388.5
8      ``g_ctrl[1]`` ``u_transp.first_map_q[0]``       +392.8
9      ``g_ctrl[1]`` ``u_transp.first_map_q[8]``       +402.7
10     ``g_ctrl[1]`` ``u_transp.first_map_q[6]``       +402.7
=====  ==============================================  ===========

The worst ``tck`` paths end at the ``tdo_o`` and ``tdo_en_o`` outputs, which
are launched on the falling edge of ``tck``.

Before layout, 2,079 nets of the default build are over the slew limit and
18 over the capacitance limit of the libraries (586 and 3 in the ROM
build). The largest is the synchronized core reset, which is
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
below. Its first two collars are the deepest single-port and the widest
dual-port memory of controller 1 of the default build, and the third is a
ROM collar with its expected signature, so the ROM collar and the
signature logic (a MISR of 128 bits) are laid out too.

======================  ==============================================
Parameter               Value
======================  ==============================================
``num_ctrl``            1
``collars_per_ctrl``    3
``collar[0]``           ``default_collar(1, 0)``: SP, 16,384 x 64, RL 2
``collar[1]``           ``default_collar(1, 1)``: DP, 4,096 x 128, RL 2
``collar[2]``           ROM, 1,024 x 32, RL 2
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
the RTL with the signature test, with ``JOBS=3`` and ``SYNTH_THREADS=3``,
and the whole target took 127 s for both parts, proofs included. The layout estimate of ``make synth`` named the
collar's origin-relative write data to the macro port as its worst path, and
the reduced build holds that path in both of its RAM collars. It meets the
clock with the margin listed.

==============================  ==================  ==================
Figure                          ``sno_top_small``   ``sno_hub``
==============================  ==================  ==================
Worst setup slack, WC           +874.9 ps           +1,150.5 ps
Worst hold slack, WC            +56.3 ps            +27.2 ps
Worst setup slack, BC           +1,036.4 ps         +1,659.2 ps
Worst hold slack, BC            +24.3 ps            +15.6 ps
Cells after synthesis           49,130              17,456
Standard cells after layout     58,447              22,406
Macros placed                   0                   4 (936 um2)
Area after layout, with macros  8,269 um2           4,099 um2
Core utilization                43%                 43%
Unrouted nets                   0                   0
Router DRC violations           0                   0
Antenna violations              0                   0
Equivalence                     proved              proved, 4 boxes
==============================  ==================  ==================

In release 1.1 the reduced build had two
collars and 43,991 cells after synthesis, and the hub 17,379.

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
and March C- over APB on all three collars, and checks the results, BIRA
allocations, table entries, REPAIR_HELD, fail records, counters and the
signature of the ROM collar against the reference model. Before each session
a stuck-at cell is injected in each RAM collar and a cell of the ROM image
is flipped, because a stuck-at fault could match the value the ROM holds. The same test runs in
``make test`` on the RTL as ``top_gate_session_ports``.

The results of the last ``make gate`` run, on the RTL with the signature
test, are given below. The whole target took 62 s with the synthesis of
the netlist.

====================================  ============  ============
Check                                 RTL           Netlist
====================================  ============  ============
Every output known after reset        pass          pass
JTAG MATS+ and APB March C- session   pass          pass
ROM collar fails its signature        pass          pass
Wall time of the run                  7 s           46 s
====================================  ============  ============

Open Items
==========

The following were not run at the time of writing:

- The layout of the full build, and the equivalence proof of its netlist.
- A layout of a build with more than one ring node.
- A gate-level simulation with timing.
