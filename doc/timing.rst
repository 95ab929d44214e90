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
port other than the two clocks has a separate minimum and maximum delay, the
resets included. Times are in picoseconds, the unit of the ASAP7 libraries.
Synthesis fails on a single port bit that has a timing path but no delay on
a clock, and on a register that no clock reaches. After layout, the run
fails on an input or output without a minimum or a maximum delay, unread
inputs included, and on an unconstrained endpoint.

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
CAM collars), so that the CAM collars and the CAM-ML logic of the
controllers are timed. The edge build (``sno_top_edge``, ``SNO_CFG_EDGE``)
and the max build (``sno_top_max``, ``SNO_CFG_MAX``, 8 controllers of 16
collars) are synthesized so that the redundancy analysis is timed at its
largest spare counts, 4 spare rows and 2 spare columns with a fail list of
16 entries. The run fails on negative setup slack, on a figure
it cannot read, on a latch or combinational loop, on a constraint that
was not applied, and on an untimed port or register. The tools and their
settings are described in ``tools/README.rst``.

The figures of the last ``make synth`` run, on the present RTL, are given
below. With ``SYNTH_THREADS=5`` on a machine of eight cores that also ran a
simulation beside it, the five builds took 73 s, 19 s, 21 s, 25 s and 150 s,
and the second run of the default build for the cells per unit (section 2.1)
took 87 s. Every build meets the clock.

================================  ============  ===============  ===============  ================  ===============
Figure                            ``sno_top``   ``sno_top_rom``  ``sno_top_cam``  ``sno_top_edge``  ``sno_top_max``
================================  ============  ===============  ===============  ================  ===============
Cells                             362,525       86,072           85,272           114,578           794,323
Registers                         68,502        19,919           20,045           22,388            139,954
Cell area, macros included        52,930 um2    13,244 um2       13,297 um2       17,105 um2        114,600 um2
Register file macros              4 (917 um2)   0                0                0                 8 (1,835 um2)
Worst setup slack, clk            +423 ps       +504 ps          +617 ps          +377 ps           +211 ps
Worst setup slack, tck            +3,901 ps     +3,903 ps        +3,903 ps        +3,903 ps         +3,900 ps
Layout estimate, clk              +58 ps        +631 ps          +500 ps          +323 ps           +68 ps
Latch, loop or undriven warnings  none          none             none             none              none
Untimed ports or registers        none          none             none             none              none
================================  ============  ===============  ===============  ================  ===============

The worst path of the edge and max builds runs in the redundancy analysis,
from the entries of the first column of the column search
(``u_bira.u_control.first_cover_q``) through the search for a second
column to the fail list valid bits (``u_bira.u_collect.list_valid_q``),
which lose the entries the chosen columns cover. It meets the clock by
376.9 ps in the edge build and 211.0 ps in the max build. The redundancy
analysis datasheet describes the pipeline behind these paths.

The release 1.3 figures of the same target are listed below with the change
to the present RTL.

==========================  ===============  ============  ========
Figure                      Build            Release 1.3   Change
==========================  ===============  ============  ========
Cells                       ``sno_top``      388,437       -25,912
Worst setup slack, clk      ``sno_top``      +407 ps       +16 ps
Layout estimate, clk        ``sno_top``      +7 ps         +51 ps
Cells                       ``sno_top_rom``  87,838        -1,766
Worst setup slack, clk      ``sno_top_rom``  +647 ps       -143 ps
Layout estimate, clk        ``sno_top_rom``  +727 ps       -96 ps
Cells                       ``sno_top_cam``  88,537        -3,265
Worst setup slack, clk      ``sno_top_cam``  +613 ps       +4 ps
Layout estimate, clk        ``sno_top_cam``  +438 ps       +62 ps
==========================  ===============  ============  ========

In release 1.3 every collar port carried the CAM fields (298 bits of
request and 137 of response), held at zero on RAM and ROM collars, and
synthesis drove each constant output bit through a buffer of its own.
RAM and ROM collars now have ports without CAM fields, and CAM collars
ports without RAM fields, each kind numbered by its own slot (section 3 of
the interface specification), so the 64 collars of the default build lost
about 27,700 cells. The ROM build has no CAM collar, and its ROM collars still
carry the write data, bit-write enables, port b and redundancy pins of the
RAM port structure, which they hold at zero.

The worst paths of the ROM build moved. Its least setup slack is still the
sequencer path to the transparent sequencer's first word described below,
which the synthesis of the ROM build now meets by 504 ps against 647 ps in
release 1.3, although that logic did not change. Release 1.3 had the CAM
fields in the same port structures as the RAM fields, so the CAM ports were
timed. The present CAM port group has its port delays in
``syn/sno_top.sdc``, and ``make synth`` fails on a port without them
(section 1).

The slacks of the table take the clocks as ideal and estimate wires by
fan-out. In the default, ROM and CAM builds the worst such path runs from
the next pair entry of a sequencer (``u_seq.next_entry_q``) through the
element lookup to the first word and read map of the first element in the
transparent sequencer (``u_transp.first_word_q`` and ``first_map_q``). The
layout estimate also counts a clock tree, port buffers and wire loads by
area. In the default build its worst path runs from the operation register
of a collar (``u_collar.op_q``) through the background expander to a macro
request port (``mem_req_o``), which has an output delay of 900 ps, and in
earlier runs from the collar select of a controller's run control
(``u_run.collar_q``) over the test bus to the update stage of a collar's
repair register (``u_repair.update_q``). The
layout of the reduced build holds both paths in each of its RAM collars and
meets them by more than 900 ps (section 3), so they stay the ones to watch
when the full build is laid out. In the max build the estimate's worst path
is the same collar path as in the default build. In the CAM build it runs
from a functional request input (``fn_req_i``) to a macro request port
(``mem_req_o``), in the ROM build it is the transparent sequencer path
above, and in the edge build it runs in the redundancy analysis from the
fail list valid bits to the IO of a new spare column
(``u_bira.col_new_io_q``).

Cells per Unit
--------------

The flat netlist has no modules, so ``make synth`` synthesizes the default
build a second time with every module kept as a group of cells, and prints
the cells of each unit from the cell report of that run. A unit is the
module that ``syn/units.txt`` lists for it, with every module below it that
is not listed itself, so helper modules such as ``sno_bg``, ``sno_addr`` and
the RAM wrapper count in the unit that instantiates them. The target fails
when a unit has no module in the report, when a line of the report cannot
be read, or when the units do not add up to the total of the report. The
slacks of this run are not checked. The sweep builds are counted too when
they are named in ``SYNTH_UNIT_BUILDS``.

The run keeps buffers at every module boundary and loses the constant
folding across modules, so its total is above that of the flat netlist, and
most of the cells of ``sno_top`` itself are such buffers. The target prints
the flat count as the last line for comparison.

The cells of each unit of the default build (4 controllers, 64 collars), as
printed by ``make synth`` on the RTL of release 1.3 (``rtl/`` as of
``1f5ddd0``) and on the present RTL, are listed below. The rows are in the
order of the printed lines.

=============================  ===========  ===========
Unit                           Release 1.3  Present
=============================  ===========  ===========
Collars                        118,604      118,230
Collar repair registers        29,355       29,601
Comparator                     23,593       23,710
Signature compare              7,674        7,661
MISR                           2,928        2,957
Fail FIFO                      30,230       30,288
Sequencer                      11,446       11,771
Transparent sequencer          2,487        2,456
Program store                  9,475        9,307
Controller registers           27,493       28,712
SIG_EXPECT table               34,035       34,050
Run control                    8,192        8,330
Controller result              2,495        2,557
BIRA                           7,600        9,067
Controller node and rest       9,888        10,053
Scheduler                      4,950        5,288
Period timer                   414          413
Hub registers                  822          816
Fuse and repair table          6,312        6,254
Access, network and rest       111,352      83,905
Total                          449,345      425,426
Flat netlist                   388,437      362,525
=============================  ===========  ===========

The total is 15.7 % above the flat netlist in release 1.3 and 17.4 % in
the present run. Of the 23,919 cells less in all, 27,447 are in the access,
network and rest unit, which holds the buffers of the constant output bits
of the collar ports at the top level. The BIRA unit grew by 1,467 cells with
the slot pairs and counts that its final search reads from registers and
the list counts of its match stage.
Release 1.2 (``106c8cf``) was counted from the same kind of run by summing its cell report outside the
make targets, which gave 420,305 cells in all and 83,780 in the access,
network and rest unit. Nearly all of the growth since then is in that unit,
and it is the buffers of the constant ``cam`` output bits of the collar
ports at the top level. The fail record gained the cam bit, so each fail
FIFO word has 62 bits. The fail FIFOs grew by 1,737 cells and the
controller registers, which read the records out, by 1,456. Every other
unit changed by fewer than 1,400 cells.

The count of a unit also moves between runs of nearly the same RTL. A run
made before the CAM-ML unit of the sequencer was limited to controllers
with CAM collars gave 450,209 cells, and in it the collar repair registers,
whose source did not change, had 29,945.

In release 1.3 the three CAM collars of the CAM build took 53 cells (16 entries of 8 bits
at SL 1), 194 cells (48 of 9 bits at SL 3) and 348 cells (128 of 144 bits
at SL 2) in the same kind of run, counted from its cell report by hand.
About half of these cells are registers, and most of the registers hold
the response word. The CAM build is not counted by unit by default.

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
Fail FIFO, each controller         32 x 62        1,984  flops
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
``make synth`` run of the default build are listed below. Eight are the
registered first element of the next pass in the transparent sequencer
(``u_seq.u_transp.first_word_q`` and ``first_map_q``). That path starts at
the next pair entry (``u_seq.next_entry_q``) and runs through the built-in
element table, the read map of a prediction pass and the pause skip
(``rtl/sno_seq_transp.sv``). The other two are macro request ports
(``mem_req_o``), reached from the operation register of collar 62
(``u_collar.op_q``) through the background expander. All meet the clock.

=====  ==============================================  ===========
Rank   Endpoint                                        Slack (ps)
=====  ==============================================  ===========
1      ``g_ctrl[2]`` ``u_transp.first_map_q[11]``      +423.0
2      ``g_ctrl[2]`` ``u_transp.first_map_q[1]``       +429.0
3      ``g_ctrl[2]`` ``u_transp.first_map_q[9]``       +439.3
4      ``g_ctrl[2]`` ``u_transp.first_map_q[10]``      +450.3
5      ``mem_req_o[42315]``                            +473.1
6      ``mem_req_o[42619]``                            +473.1
7      ``g_ctrl[2]`` ``u_transp.first_word_q[21]``     +477.2
8      ``g_ctrl[2]`` ``u_transp.first_map_q[2]``       +481.6
9      ``g_ctrl[2]`` ``u_transp.first_word_q[22]``     +487.3
10     ``g_ctrl[1]`` ``u_transp.first_map_q[1]``       +491.6
=====  ==============================================  ===========

The worst ``tck`` paths end at the ``tdo_o`` and ``tdo_en_o`` outputs, which
are launched on the falling edge of ``tck``.

Before layout, 2,069 nets of the default build are over the slew limit and
30 over the capacitance limit of the libraries (552 and 2 in the ROM build,
565 and 2 in the CAM build, 802 and 4 in the edge build, 7,730 and 89 in
the max build). The largest is the synchronized core reset,
which is left unbuffered before placement. The layout flow buffers these
nets.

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
dual-port memory of controller 1 of the default build. The third is a ROM
collar with its expected signature, so the ROM collar and the signature
logic (a MISR of 128 bits) are laid out too, and the fourth is a CAM
collar. The CAM is narrower than the dual-port memory, so the MISR width
and the ROM constant are those of the build with three collars.

======================  ==============================================
Parameter               Value
======================  ==============================================
``num_ctrl``            1
``collars_per_ctrl``    4
``collar[0]``           ``default_collar(1, 0)``: SP, 16,384 x 64, RL 2
``collar[1]``           ``default_collar(1, 1)``: DP, 4,096 x 128, RL 2
``collar[2]``           ROM, 1,024 x 32, RL 2
``collar[3]``           ``cam_entry(64, 32, 2, 2)``: CAM, 64 x 32, SL 2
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
setup or hold slack at either corner, a port without a minimum or maximum
delay, an unconstrained endpoint, or a failed proof.

In release 1.3 the reduced build had 11,126 port bits, because every collar
port carried the ``cam`` fields. Pins on every second track of the die edge
at 40 % utilization left 6,096 places, so ``syn/config.mk`` places them on
every track (``PLACE_PINS_ARGS``), which gives about 12,200. The present
ports are fewer, and the setting was kept.

The results of the last ``make pnr`` run are given below. It was made on
the present RTL on 5 cores (``NUM_CORES=5``), proofs included, on a machine
that also ran synthesis and a simulation. The reduced build holds
both paths that the layout estimate of ``make synth`` names for the default
build in each of its RAM collars, the test bus to the repair register and
the operation register to the macro port, and meets the clock with the
margin listed. After layout the constraint check finds no input without a
delay, no output without a delay and no unconstrained endpoint in either
part.

==============================  ==================  ==================
Figure                          ``sno_top_small``   ``sno_hub``
==============================  ==================  ==================
Worst setup slack, WC           +941.4 ps           +1,058.4 ps
Worst hold slack, WC            +61.3 ps            +41.0 ps
Worst setup slack, BC           +1,064.2 ps         +1,611.2 ps
Worst hold slack, BC            +24.5 ps            +16.4 ps
Cells after synthesis           52,459              17,362
Standard cells after layout     62,826              21,624
Macros placed                   0                   4 (936 um2)
Area after layout, with macros  8,830 um2           4,066 um2
Core utilization                43%                 43%
Unrouted nets                   0                   0
Router DRC violations           0                   0
Antenna violations              0                   0
Ports without delays            0                   0
Unconstrained endpoints         0                   0
Equivalence                     proved              proved, 4 boxes
==============================  ==================  ==================

In release 1.3 the reduced build had 54,001 cells after synthesis, 64,239
after layout and 8,861 um2, with +932.1 ps of setup slack at WC and
+24.3 ps of hold slack at BC. Of those 54,001 cells, 4,270 were buffers
that drove constant output bits from one tie cell, such as the ``cam``
fields of the RAM and ROM collars and the data bits above the width of each
collar. The hub of release 1.3 had 17,456 cells after synthesis, +1,143.4 ps
of setup slack at WC and +16.1 ps of hold slack at BC.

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
and March C- over APB on all four collars, and checks the results, BIRA
allocations, table entries, REPAIR_HELD, fail records, counters and the
signature of the ROM collar against the reference model. The CAM collar
runs CAM-ML (1,412 operations) in both sessions, and every write and search
at its macro port is checked against the CAM model.

Before each session a fault is added to every collar. Each RAM collar gets
a stuck-at cell and the ROM image gets a flipped cell, because a stuck-at
fault could match the value the ROM holds. The CAM gets a cell stuck at 0
(entry 24, bit 26) before MATS+ and a cell stuck at 1 (entry 45, bit 17)
before March C-, so its RESULT is FAIL in both sessions.
The same test runs in ``make test`` on the RTL as
``top_gate_session_ports``.

The results of the last ``make gate`` run, on the present RTL, are given
below.

====================================  ============  ============
Check                                 RTL           Netlist
====================================  ============  ============
Every output known after reset        pass          pass
JTAG MATS+ and APB March C- session   pass          pass
ROM collar fails its signature        pass          pass
CAM collar fails CAM-ML               pass          pass
Wall time of the run                  12 s          57 s
====================================  ============  ============

Open Items
==========

The following were not run at the time of writing:

- The layout of the full build, and the equivalence proof of its netlist.
- A layout of a build with more than one ring node.
- A gate-level simulation with timing.
