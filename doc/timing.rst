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

=====================  ===========  ==============  ==============
Clock or ports         Period (ps)  Max delay (ps)  Min delay (ps)
=====================  ===========  ==============  ==============
``clk``                3,000        \-              \-
``tck``                20,000       \-              \-
Core inputs, outputs   \-           900             150
``rst_n_i`` (on clk)   \-           900             150
JTAG inputs, outputs   \-           6,000           1,000
``trst_n_i`` (on tck)  \-           6,000           1,000
=====================  ===========  ==============  ==============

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

The figures of the last run are given below. The run took about 3 minutes on
8 cores, so the full build is synthesized whole and not unit by unit.

================================  ==========
Figure                            Value
================================  ==========
Cells                             274,038
Registers                         55,491
Cell area                         39,690 um2
Worst setup slack, clk            +424 ps
Worst setup slack, tck            +3,902 ps
Layout estimate, clk              +225 ps
Latch, loop or undriven warnings  none
Unconstrained ports or flops      none
================================  ==========

The slacks of the table take the clocks as ideal and estimate wires by
fan-out. The layout estimate also counts a clock tree, port buffers and wire
loads by area. Its worst path runs from the collar pair register
(``g_collar[48].u_collar.pair_q``) through the request logic of the collar
to a macro request port (``mem_req_o``), which has an output delay of 900 ps.

The arrays behind the RAM wrapper (``sno_ram_1r1w``) are kept in flops. Two of
them are over the 4,096-bit limit above which the wrapper is specified to
map to a macro, and the wrapper has no macro mapping yet.

=================================  =============  =====
Array                              Words x bits   Bits
=================================  =============  =====
Repair table (``u_hub.u_table``)   64 x 79        5,056
Fuse shadow (``u_hub.u_fuse``)     64 x 76        4,864
Fail FIFO, each controller         32 x 60        1,920
=================================  =============  =====

Worst Core Clock Paths
----------------------

The ten endpoints with the least setup slack on ``clk`` are listed below.
Every one starts at the row counter of the address generator of controller 2
(``g_ctrl[2].u_ctrl.u_seq.u_addr.row_q[0]``) and ends at the retention pause
counter of its sequencer (``g_ctrl[2].u_ctrl.u_seq.pause_q``). The path runs
through 36 cells: the last-row compare of ``sno_addr``, the element advance of
``sno_seq`` and the load of the pause count from the next program word
(``rtl/sno_seq.sv``, ``pause_q <= PAUSE_W'(enter_word)``). It meets the clock.

=====  ===================  ===========
Rank   Endpoint             Slack (ps)
=====  ===================  ===========
1      ``pause_q[23]``      +424.0
2      ``pause_q[1]``       +436.7
3      ``pause_q[3]``       +507.0
4      ``pause_q[2]``       +511.2
5      ``pause_q[4]``       +511.2
6      ``pause_q[5]``       +511.2
7      ``pause_q[6]``       +511.2
8      ``pause_q[7]``       +511.2
9      ``pause_q[8]``       +511.2
10     ``pause_q[9]``       +516.7
=====  ===================  ===========

The worst ``tck`` paths end at the ``tdo_o`` and ``tdo_en_o`` outputs, which
are launched on the falling edge of ``tck``.

Before layout, 1,772 nets are over the slew limit and 19 over the capacitance
limit of the libraries. The largest is the synchronized core reset, which is
left unbuffered before placement. The layout flow buffers these nets.

Layout of a Reduced Build
=========================

The full build is past 40,000 cells, so ``make pnr`` lays out a reduced build
under the same SDC file. ``syn/sno_top_small.sv`` instantiates ``sno_top``
with the configuration below and keeps every unit. Its two collars are the
deepest single-port and the widest dual-port memory of controller 1 of the
default build.

======================  ==============================================
Parameter               Value
======================  ==============================================
``num_ctrl``            1
``collars_per_ctrl``    2
``collar[0]``           ``default_collar(1, 0)``: SP, 16,384 x 64, RL 2
``collar[1]``           ``default_collar(1, 1)``: DP, 4,096 x 128, RL 2
Other fields            as ``SNO_CFG_DEFAULT``
======================  ==============================================

The flow synthesizes the reduced build as ``make synth`` does, then runs
placement, clock tree synthesis, routing and the final reports of the stock
OpenROAD flow with the settings of ``syn/config.mk``. The routed netlist is
then proved equal to the RTL. The run fails on an unrouted net, a router DRC
violation, negative setup or hold slack at either corner, or a failed proof.

The results of the last layout run are given below.

==============================  ==========  ==========
Figure                          WC          BC
==============================  ==========  ==========
Worst setup slack               +918 ps     +1,049 ps
Worst hold slack                +57.2 ps    +23.8 ps
Cells after synthesis           34,379
Standard cells after layout     41,675
Cell area after layout          6,119 um2
Core utilization                44%
Unrouted nets                   0
Router DRC violations           0
Antenna violations              0
==============================  ==========  ==========

Equivalence
-----------

The routed netlist of the reduced build is proved equal to its RTL, and
``make pnr`` fails without that proof. The proof compares the outputs with
registers free to be merged or moved, from any start state of the RTL. Two
limits apply. The RTL holds x values (x constants and out-of-range
indexes), which the proof lets take any value. With two clocks the check for
glitches on clocks and resets and for clock crossings is off, so crossings
rest on the synchronizer wrappers and their assertions.

Open Items
==========

The following were not run at the time of writing:

- The gate-level test of the synthesized netlist, and the check that every
  control output is known after reset from an unknown start.
- The layout of the full build, and the equivalence proof of its netlist.
- A layout of a build with more than one ring node.
