=====================================
Sinoite-MBIST Interface Specification
=====================================

.. sectnum::

Design
======

This document specifies release 1.0 of Sinoite-MBIST, which tests and
repairs the SRAMs of a chip. One hub takes register
accesses from a JTAG TAP or an APB4 slave, runs the scheduler and holds the
repair table. It reaches up to 8 controllers over a packet ring and a
point-to-point sideband per controller. Each controller runs March
algorithms on the collars of its cluster, one collar at a time, at one
memory operation per cycle. A collar sits between a memory macro and its
functional client and multiplexes test and functional traffic. Section 16
adds transparent March, which tests a memory without destroying its
content, and in-field runs started by a period timer. Section 17 adds the
signature test of ROMs and of tables held in RAMs and register files.

The block diagram of the reference top (sno_top) is shown below.

::

     tck/tms/tdi ──┐                                  ┌── otp word port
     apb4 ─────────┤   sno_hub                        │
                   │   access ─ arbiter ─ hub regs ── fuse ── repair table
                   │      │                  │                    │
                   │   net master          sched ── quiesce req/ack per collar
                   └──────┼──────────────────┼─────────────────────┘
            ring_hop[0]   │     sideband     │          repair chain
          ┌───────────────┘    per ctrl      │               │
          ▼                                  ▼               ▼
     ┌──────────┐  ring_hop[1]  ┌──────────┐     ┌────────────────────────┐
     │ sno_ctrl │──────────────►│ sno_ctrl │ ... │ sno_collar x16 per ctrl │
     │  node    │               │  node    │     │ fn port ─┐              │
     │  seq/addr│── test bus ──►│          │     │          ├─► macro port │
     │  cmp     │◄─ read data ──│          │     │ test bus ┘              │
     └──────────┘               └──────────┘     └────────────────────────┘
          └──────────── ring_hop[NUM_CTRL] back to the master ──────────┘

Every port, register field and rule that verification needs is given in
this document. Field encodings and register offsets are also available to
RTL and testbench as constants of the package sno_pkg, whose names are used
below.

Configuration
=============

Every module takes one parameter ``CFG`` of type ``sno_cfg_t``. Its fields
are listed below.

=================== ============ ===========================================
Field               Range        Meaning
=================== ============ ===========================================
num_ctrl            1 to 8       Controllers on the ring
collars_per_ctrl    1 to 16      Collars per controller
ring_stages         0 to 3       Repeater register stages on every link
spare_rows          0 to 4       Spare rows per memory
spare_cols          0 to 2       Spare columns (IOs) per memory
fail_list           0 to 2·R·C   BIRA fail-list entries F
collar[i]           see below    One entry per collar, global index i
=================== ============ ===========================================

Collar i belongs to controller ``i / collars_per_ctrl`` with local index
``i % collars_per_ctrl``. The fields of a collar entry are listed below.

============= =============== ================================================
Field         Range           Meaning
============= =============== ================================================
port_type     SP, 2P, DP,     Single-port, 1R1W two-port, true dual-port,
              ROM, CAM        read-only (section 17.1), content-addressable
                              (section 18.1)
depth         64 to 16,384    Words, a multiple of mux
width         8 to 144        Data bits
latency       1 to 3          Read latency RL in clk cycles
mux           4, 8, 16        Column mux factor
row_perm      12 × 4 bits     Logical row bit i is physical row bit row_perm[i]
mirror        0, 1            Lower half of the IOs is mirrored
weight        0 to 255        Power weight
rom_signature 144 bits        Expected signature of a ROM collar, zero for
                              every other collar (section 17.1)
============= =============== ================================================

The memory has ``rows = depth / mux`` physical rows, which need not be a
power of two. Let z be the number of trailing zero bits of rows. The
permutation may only exchange bits below z, so that every row in range maps
to a row in range. A configuration that breaks a rule of either table stops
elaboration with an error (``sno_pkg::cfg_check``).

The default build (``SNO_CFG_DEFAULT``) has 4 controllers of 16 collars.
The reduced build for layout and gate-level simulation (``SNO_CFG_SMALL``,
syn/sno_top_small.sv) has 1 controller of 4 collars, and the CAM build
(``SNO_CFG_CAM``, rtl/builds/sno_top_cam.f) has 2 controllers of 3 collars.
All three have 2 spare rows, 1 spare column, F = 4 and one repeater stage
per link.

In the collar tables below, row_perm is written as the sno_pkg functions
build it: identity, swap(a,b) with row bits a and b exchanged, or
reverse(n) with row bits n−1 to 0 reversed. The RL of a CAM collar is its
search latency SL, and its mux, row_perm and mirror hold MUX_NONE,
perm_none() and MIRROR_NONE, shown as none.

The collars of the default build are listed below.

========== =========== ========= ====== ===== == ==== =========== ====== ======
Controller Local index Port type Depth  Width RL Mux  row_perm    Mirror Weight
========== =========== ========= ====== ===== == ==== =========== ====== ======
0          0           2P        1,536  64    1  4    swap(0,1)   1      6
0          1           2P        1,920  80    2  8    reverse(4)  0      6
0          2           SP        512    32    1  4    identity    0      3
0          3           SP        256    16    1  8    swap(0,2)   1      2
0          4           2P        960    96    2  16   swap(0,1)   1      5
0          5           DP        1,024  32    1  8    swap(0,2)   0      4
0          6           SP        128    8     1  4    identity    0      1
0          7           2P        768    72    3  4    swap(1,2)   1      5
0          8           SP        64     144   1  4    identity    0      2
0          9           DP        512    64    2  16   swap(0,1)   1      4
0          10          2P        640    40    1  8    swap(0,1)   0      3
0          11          SP        2,048  24    2  16   reverse(4)  1      3
0          12          SP        320    12    1  4    identity    0      1
0          13          2P        384    136   2  8    swap(0,3)   1      6
0          14          DP        256    48    3  4    reverse(6)  0      3
0          15          SP        96     20    1  8    swap(0,1)   1      1
1          0           SP        16,384 64    2  16   swap(0,1)   1      16
1          1           DP        4,096  128   2  8    reverse(5)  1      12
1          2           DP        2,048  72    3  16   swap(2,3)   0      8
1          3           SP        1,024  144   2  4    reverse(8)  1      8
1          4           DP        512    96    1  8    identity    0      5
1          5           SP        8,192  32    3  16   swap(0,2)   1      10
1          6           2P        256    64    1  4    swap(0,1)   0      3
1          7           DP        1,536  40    2  8    swap(0,5)   1      6
1          8           SP        128    112   1  16   identity    0      2
1          9           DP        192    24    3  4    reverse(4)  1      2
1          10          2P        3,072  16    2  8    swap(1,6)   0      6
1          11          SP        64     8     1  16   identity    1      1
1          12          DP        1,024  64    1  4    reverse(7)  0      6
1          13          SP        448    56    2  8    swap(0,2)   1      3
1          14          2P        2,560  88    3  16   reverse(5)  0      8
1          15          SP        160    36    1  4    identity    0      1
2          0           SP        1,024  8     1  4    swap(0,1)   0      2
2          1           SP        512    10    1  8    identity    1      1
2          2           SP        256    18    2  4    swap(0,2)   0      1
2          3           2P        4,096  144   3  16   swap(0,4)   1      14
2          4           SP        2,048  12    1  8    reverse(8)  0      2
2          5           SP        64     16    1  4    identity    1      1
2          6           DP        128    20    2  8    swap(0,3)   0      2
2          7           SP        1,536  14    2  16   swap(1,2)   1      2
2          8           SP        768    9     1  4    reverse(6)  0      1
2          9           2P        384    30    1  8    swap(0,2)   1      2
2          10          SP        896    22    3  16   identity    0      2
2          11          SP        192    11    1  4    swap(0,1)   1      1
2          12          DP        320    26    2  4    reverse(4)  0      2
2          13          SP        4,096  8     2  8    reverse(9)  1      3
2          14          SP        96     13    1  8    identity    0      1
2          15          2P        1,280  17    2  16   swap(0,1)   1      2
3          0           2P        512    144   2  4    swap(0,1)   1      8
3          1           2P        512    144   2  4    swap(0,1)   1      8
3          2           2P        256    136   1  8    reverse(5)  0      6
3          3           2P        256    136   1  8    reverse(5)  0      6
3          4           DP        1,024  72    3  16   swap(0,2)   1      7
3          5           DP        1,024  72    3  16   swap(0,2)   1      7
3          6           2P        128    128   1  4    identity    0      4
3          7           2P        128    128   1  4    identity    0      4
3          8           SP        2,048  64    2  8    reverse(8)  1      6
3          9           SP        640    104   1  16   swap(0,1)   0      5
3          10          DP        256    80    2  4    reverse(6)  1      4
3          11          2P        96     144   3  8    identity    0      3
3          12          SP        1,152  48    1  4    swap(2,4)   1      4
3          13          2P        576    120   2  16   swap(0,1)   0      6
3          14          DP        64     96    1  4    identity    1      2
3          15          SP        3,584  40    3  8    swap(0,3)   0      5
========== =========== ========= ====== ===== == ==== =========== ====== ======

The collars of the reduced build are listed below.

========== =========== ========= ====== ===== == ==== =========== ====== ======
Controller Local index Port type Depth  Width RL Mux  row_perm    Mirror Weight
========== =========== ========= ====== ===== == ==== =========== ====== ======
0          0           SP        16,384 64    2  16   swap(0,1)   1      16
0          1           DP        4,096  128   2  8    reverse(5)  1      12
0          2           ROM       1,024  32    2  8    swap(0,2)   1      1
0          3           CAM       64     32    2  none none        none   2
========== =========== ========= ====== ===== == ==== =========== ====== ======

The collars of the CAM build are listed below.

========== =========== ========= ====== ===== == ==== =========== ====== ======
Controller Local index Port type Depth  Width RL Mux  row_perm    Mirror Weight
========== =========== ========= ====== ===== == ==== =========== ====== ======
0          0           CAM       16     8     1  none none        none   1
0          1           SP        1,536  72    2  4    reverse(7)  0      4
0          2           ROM       64     8     1  4    swap(0,1)   1      1
1          0           CAM       48     9     3  none none        none   1
1          1           CAM       128    144   2  none none        none   4
1          2           DP        1,024  32    3  8    swap(0,1)   1      3
========== =========== ========= ====== ===== == ==== =========== ====== ======

Ports
=====

sno_top
-------

sno_top takes the type parameters ``apb_req_t``, ``apb_rsp_t``,
``fn_req_t``, ``fn_rsp_t``, ``mem_req_t``, ``mem_rsp_t``, ``otp_req_t`` and
``otp_rsp_t``, which default to the sno_pkg structs of the same name, and
the CAM port types ``cam_fn_req_t`` and ``cam_req_t`` (default
``sno_cam_req_t``), ``cam_fn_rsp_t`` (``sno_cam_fn_rsp_t``) and
``cam_rsp_t`` (``sno_cam_rsp_t``).

Each collar has the functional and macro ports of its own kind only. RAM
and ROM collars take memory slots and CAM collars take CAM slots. Within
each kind the slots are numbered from 0 in global collar order, and
``sno_pkg::port_slot(CFG, i)`` gives the slot of collar i. N is
``num_ctrl × collars_per_ctrl``, N_MEM is ``sno_pkg::mem_count(CFG)`` and
N_CAM is ``sno_pkg::cam_count(CFG)``. Vector ports are packed arrays. The
quiesce ports have N bits indexed by the global collar index, the memory
ports N_MEM elements indexed by memory slot and the CAM ports N_CAM
elements indexed by CAM slot. The ports are listed below.

================= ===== ============ ==========================================
Port              Dir   Type         Function
================= ===== ============ ==========================================
clk_i             in    1            Core clock
rst_n_i           in    1            Core reset, active low, asynchronous
tck_i             in    1            JTAG clock
trst_n_i          in    1            JTAG reset, active low, asynchronous
tms_i             in    1            JTAG mode select
tdi_i             in    1            JTAG data in
tdo_o             out   1            JTAG data out, changes on falling tck
tdo_en_o          out   1            High in Shift-IR and Shift-DR
apb_req_i         in    apb_req_t    APB4 request (psel, penable, pwrite,
                                     paddr, pwdata, pstrb, pprot)
apb_rsp_o         out   apb_rsp_t    APB4 response (pready, prdata, pslverr)
otp_req_o         out   otp_req_t    OTP word request
otp_rsp_i         in    otp_rsp_t    OTP word response
por_run_i         in    1            Power-on run strap, sampled at reset exit
irq_o             out   1            Interrupt, level, INT_STATUS & INT_ENABLE
busy_o            out   1            A run is active
error_o           out   1            An error bit of INT_STATUS is set
repair_ready_o    out   1            Every collar holds its repair table
                                     entry (AND of the REPAIR_HELD bits)
quiesce_req_o     out   N            Quiesce request per collar
quiesce_ack_i     in    N            Quiesce acknowledge per collar
fn_req_i          in    fn_req_t     Functional request per memory slot
fn_rsp_o          out   fn_rsp_t     Functional grant and read data per
                                     memory slot
mem_req_o         out   mem_req_t    Macro port per memory slot
mem_rsp_i         in    mem_rsp_t    Macro read data per memory slot
cam_fn_req_i      in    cam_fn_req_t CAM functional request per CAM slot
cam_fn_rsp_o      out   cam_fn_rsp_t CAM functional grants and search outputs
                                     per CAM slot
cam_req_o         out   cam_req_t    CAM write and search port per CAM slot
cam_rsp_i         in    cam_rsp_t    CAM search outputs per CAM slot
================= ===== ============ ==========================================

A port array cannot have zero elements, so the four CAM ports exist only
when the macro ``SNO_CAM_PORTS`` is defined. It must be defined for every
build whose configuration has a CAM collar and for no other. Otherwise
elaboration stops with an error that names the macro. A build without CAM
collars therefore has no CAM port bit at sno_top or in any collar.

The nets of sno_top listed below may be observed by a testbench, and the
ring nets, the chain nets and single bits of an update stage may be forced.
They carry no other function.

=========================== ==================================================
Net                         Meaning
=========================== ==================================================
ring_hop[i], i < num_ctrl   Flit entering node i, after its link
ring_hop[num_ctrl]          Flit entering the master
sb_down[c], sb_down_ready   Sideband hub to controller c
sb_up[c], sb_up_ready       Sideband controller c to hub
tbus_req[c], tbus_rsp[c]    Test bus of controller c
chain[0]                    Repair chain from the hub into collar 0
chain[i+1], i < N           Repair chain out of collar i, chain[N] returns to
                            the hub. A CAM collar passes it by in sno_top
g_collar[s].u_collar        Update stage of the collar at memory slot s,
.g_ram.u_repair.update_q    CHAIN_W bits, layout of ``sno_repair_t`` without
                            the status field. A ROM collar has none
=========================== ==================================================

sno_hub
-------

sno_hub has the JTAG, APB, OTP, strap, interrupt and status ports of
sno_top with the same names, and the ports listed below.

=================== ===== =================== ==================================
Port                Dir   Type                Function
=================== ===== =================== ==================================
ring_o              out   flit_t              Master output to link 0
ring_i              in    flit_t              Master input from the last link
sb_down_o           out   sb_down_t[num_ctrl] Sideband messages to controllers
sb_down_ready_i     in    num_ctrl            Controller accepts
sb_up_i             in    sb_up_t[num_ctrl]   Sideband messages from controllers
sb_up_ready_o       out   num_ctrl            Hub accepts
quiesce_req_o       out   N                   Quiesce request per collar
quiesce_ack_i       in    N                   Quiesce acknowledge per collar
chain_o             out   1                   Repair chain serial out
chain_i             in    1                   Repair chain serial return
chain_shift_o       out   1                   Chain shift enable
chain_update_o      out   1                   Chain update strobe
chain_capture_o     out   1                   Chain capture strobe
=================== ===== =================== ==================================

sno_ctrl
--------

sno_ctrl takes ``CFG`` and its controller index ``IDX``. Its ports are
listed below.

=================== ===== =============== ======================================
Port                Dir   Type            Function
=================== ===== =============== ======================================
clk_i, rst_n_i      in    1               Core clock and reset
ring_i              in    flit_t          Ring input
ring_o              out   flit_t          Ring output
sb_down_i           in    sb_down_t       Sideband from the hub
sb_down_ready_o     out   1               Accepts sb_down_i
sb_up_o             out   sb_up_t         Sideband to the hub
sb_up_ready_i       in    1               Hub accepts sb_up_o
tbus_req_o          out   tbus_req_t      Test bus request, broadcast
tbus_rsp_i          in    tbus_rsp_t      OR of the responses of its collars
=================== ===== =============== ======================================

sno_collar
----------

sno_collar serves RAM and ROM collars. It takes ``CFG``, its global index
``GIDX`` and the port types of sno_top. Its ports are listed below.

=================== ===== =============== ======================================
Port                Dir   Type            Function
=================== ===== =============== ======================================
clk_i, rst_n_i      in    1               Core clock and reset
fn_req_i            in    fn_req_t        Functional request
fn_rsp_o            out   fn_rsp_t        Functional grant and read data
mem_req_o           out   mem_req_t       Macro port
mem_rsp_i           in    mem_rsp_t       Macro read data
tbus_req_i          in    tbus_req_t      Test bus from its controller
tbus_rsp_o          out   tbus_rsp_t      Zero unless this collar answers
chain_i             in    1               Repair chain in
chain_o             out   1               Repair chain out
chain_shift_i       in    1               Shift the chain stage
chain_update_i      in    1               Copy the chain stage to the update stage
chain_capture_i     in    1               Copy the update stage to the chain stage
=================== ===== =============== ======================================

A ROM collar keeps these ports and their types. Of ``mem_req_o`` it drives
``a.en`` and ``a.addr`` only, and ties ``a.we``, ``a.wdata``, ``a.bwe``, the
whole of port b and the redundancy pins to zero, so the read port of a ROM
macro is connected to port a and the other fields are left unconnected. It
ignores ``mem_rsp_i.rdata_b`` and drives ``fn_rsp_o.gnt_b`` and
``fn_rsp_o.rdata_b`` to zero. It holds no repair register, so chain_o is
chain_i through a wire and the chain strobes are ignored. The macro port
fields of a read are listed below.

================= ================= ==================================
Field             Functional read   Test read
================= ================= ==================================
a.en              fn_rsp_o.gnt_a    1 in S3 of a read taken on own_gnt
a.addr            fn_req_i.a.addr   Address of that read
a.we, wdata, bwe  0                 0
b, red            0                 0
================= ================= ==================================

A functional write to a ROM collar, on port a or b, is refused. It is not
granted, never reaches the macro and raises no error, as a request for a
port that the type lacks is treated on a 1R1W collar. A test write, a paired
write or a ``repair_we`` sent to a ROM collar while it is named is a fault
of the controller. The collar drops it, and in simulation its assertions
report it.

Unit boundaries
---------------

The units inside hub and controller meet on the interfaces listed below.
Each uses the sno_pkg struct named.

======================= ======================================================
Interface               Rule
======================= ======================================================
access to hub           core_req (valid, ready, ``sno_acc_req_t``) and core_rsp
                        (valid, ``sno_acc_rsp_t``). One request at a time.
                        Every request gets exactly one response.
hub to net master       req (valid, ready, ``sno_net_req_t``) and rsp (valid,
                        ``sno_acc_rsp_t``). One request at a time.
net node to registers   reg_req (valid, ``sno_reg_req_t``) and reg_rsp (valid,
                        ``sno_acc_rsp_t``) within REG_RSP_MAX (32) cycles.
sequencer to controller ``sno_seq_op_t`` one per cycle in stage S1
======================= ======================================================

Macro port
----------

A macro port (``sno_mem_req_t``) has ports a and b and the redundancy pins.
A port issues one operation in a cycle when ``en`` is high, a write when
``we`` is also high, to word ``addr``. Write data bit j is stored only
where ``bwe[j]`` is high. A functional write passes its ``bwe`` to the
macro unchanged, and a test write drives ``bwe`` with the mask pattern of
its operation (section 10.5). Read data for an operation in cycle t is on
``rdata_a`` or ``rdata_b`` in cycle t + RL and is undefined in other cycles.
Bits at and above the collar's width are zero on the way out and ignored on
the way in. The use of the ports by type is listed below.

========= =========================== ==========================================
Type      Port a                      Port b
========= =========================== ==========================================
SP        read and write              unused, held at zero
2P        read port (we always low)   write port (we high whenever en)
DP        read and write              read and write
========= =========================== ==========================================

A ROM collar uses its macro port as section 17.1 gives.

The redundancy pins (``sno_red_t``) carry, for each spare row s,
``row_en[s]`` and the row address ``row_addr[s]`` it replaces, and for each
spare column s, ``col_en[s]`` and the IO ``col_io[s]`` it replaces. A row
address is the row part of the macro address, ``addr >> log2(mux)``. The
pins are driven from the collar's update stage and change only as section
9.4 allows.

Clocks and resets
=================

clk clocks everything except the TAP, which runs on tck. APB is synchronous
to clk. The reset of each domain is asserted asynchronously and released
through a two-flop reset synchronizer in its own domain, except that the
TAP state machine and instruction register are reset directly by trst_n.
A tester must hold TMS high while it releases trst_n, as IEEE 1149.1
requires, so the first tck edges after release are never lost.

The effect of a reset of one domain alone is listed below.

================= ==============================================================
Reset             Effect
================= ==============================================================
rst_n low         All core state is reset: locks FREE, ring idle, node caches
                  invalid, controllers IDLE, FIFOs and counters empty, repair
                  table cleared, quiesce requests low. Every collar's shift
                  and update stage resets to all spares FREE with applied
                  clear, so no redundancy pin is enabled. Each collar keeps
                  passing functional requests to its macro (section 9.3)
                  while the core is in reset. PREADY stays low until the
                  core has left reset. The TAP keeps its state. A core reset
                  of any length, also one shorter than a clk or tck period,
                  ends a TAP access in flight NOT_READY with read data zero.
                  If the core had executed the access, the reset clears its
                  effect with the rest of the core state, and otherwise it
                  is never executed.
trst_n low        TAP state machine in Test-Logic-Reset, IR holds IDCODE,
                  OVERRUN clear, no access pending, tag 0. The core keeps its
                  state. An access the core is executing when its request
                  falls runs to completion and its result is discarded. Locks
                  owned by JTAG stay owned.
================= ==============================================================

The core enters reset when rst_n_i falls and leaves it at the second clk
rising edge after rst_n_i rises. No port accepts a transfer while the logic
behind it is in reset. APB accesses are served from the first clk cycle
after the core has left reset. A TAP access launched while the core is in
reset, or at one of the first four tck rising edges after it has left
reset, ends NOT_READY with read data zero and is never executed. From the
fifth tck rising edge on, TAP accesses are served.

Register access
===============

The register space is 64 KiB of 32-bit registers at byte addresses. The hub
page is 0x0000 to 0x0FFF and controller n has the window
``0x1000 × (n + 1)`` to ``0x1000 × (n + 1) + 0x0FFF``. An access outside
these is answered DECODE. Addresses are word aligned and bits 1:0 are
ignored.

Status codes
------------

Every access ends with one status (``sno_status_e``). The codes are listed
below.

========== ===== ===============================================================
Status     Code  Meaning
========== ===== ===============================================================
OK         0     Done
PENDING    1     TAP only: an access is in flight
NOT_READY  2     The core is in reset or has just left it, or a core reset met
                 the access
DECODE     3     No register at this address
LOCK       4     Write, destructive read or run command by a non-owner
BUSY       5     Configuration write to a running controller, budget write
                 during a run
ILLEGAL    6     Reserved encoding, write to a read-only register, value out
                 of range
LINK       7     No good response from the ring after the retry limit
IDLE       8     TAP only: no access has been made since trst_n
========== ===== ===============================================================

A rejected access changes nothing and returns read data zero.

APB4 slave
----------

The slave follows AMBA APB4. PREADY is held low in the access phase until
the access completes, which takes at least one wait state. PSLVERR is high
with PREADY when the status is not OK. PSTRB must be all ones for a write,
and a write with any other PSTRB is rejected as ILLEGAL. PPROT is ignored.
The source of an APB access is APB.

TAP
---

The TAP follows IEEE 1149.1 with a 4-bit instruction register. Its
instructions are listed below. Every other code selects BYPASS.

=========== ====== ======= =====================================================
Instruction Code   DR bits Data register
=========== ====== ======= =====================================================
IDCODE      0x1    32      IDCODE_VALUE (0x1534E001), loaded by Test-Logic-Reset
ACCESS      0x8    50      Access word
BYPASS      0xF    1       Bypass
=========== ====== ======= =====================================================

The ACCESS register is shifted least significant bit first. Its fields as
shifted in at Update-DR are listed below.

======== ========= ==============================================================
Bits     Field     Meaning
======== ========= ==============================================================
31:0     wdata     Write data
47:32    addr      Byte address
48       write     1 for a write
49       poll      1 launches nothing
======== ========= ==============================================================

Its fields as loaded at Capture-DR are listed below.

======== ========= ==============================================================
Bits     Field     Meaning
======== ========= ==============================================================
31:0     rdata     Read data of the reported access
35:32    status    Status of the reported access, PENDING or IDLE
36       overrun   Sticky, an Update-DR was refused
37       tag       Tag of the reported access
49:38    zero      Zero
======== ========= ==============================================================

The rules of the ACCESS register are the following.

1. Update-DR with poll 0 launches an access when none is pending and the
   Capture-DR of the same scan did not report PENDING. The launch is the
   tck rising edge that leaves Update-DR, and the access gets the next tag
   (the tag toggles on every launch). The request reaches the core on the
   first tck rising edge after the launch, so tck must run at least one
   cycle after the launch. While tck is stopped the access stays PENDING.
2. Update-DR with poll 0 is refused and sets OVERRUN when an access is
   pending, or when the Capture-DR of the same scan reported PENDING. The
   second case holds even when the access has finished by Update-DR, so a
   result is never replaced before it has been captured.
3. Capture-DR reports PENDING while an access is in flight, and otherwise
   the status, tag and read data of the last finished access. The result
   stays until the next launch replaces it.
4. Capture-DR loads OVERRUN and then clears it, so it is reported exactly
   once.
5. In place of rule 3, Capture-DR reports NOT_READY from the third tck
   rising edge after the core enters reset at the latest, through the reset
   and the first four tck rising edges after the core has left reset.

Access arbitration and locks
----------------------------

The hub executes one access at a time. When TAP and APB both wait, they
alternate, and an access that is waiting is never passed over twice. Two
accesses to one register from TAP and APB are therefore executed in the
order the arbiter picks, and each sees the state the other left.

Each controller has a lock whose owner is FREE, JTAG or APB. The rules are
listed below.

======================================== =======================================
Access to controller n or its run        Rule
======================================== =======================================
Read of a register other than FIFO_POP   Allowed from any source
Write, or read of FIFO_POP               Allowed only from the owner, else LOCK
RUN_START or RUN_ABORT with bit n set    Allowed only when the source owns n,
                                         else LOCK and nothing starts or stops
======================================== =======================================

Locks are changed through LOCK_CTRL only. An acquire of a FREE lock takes
it. An acquire of a lock the source already holds is OK. An acquire of a
lock held by the other source is LOCK, and then no bit of that write takes
effect. A release by a non-owner is LOCK. A JTAG write with the force bit
set first frees every lock in its acquire mask that APB holds, sets the
controller's bit in LOCK_EVENT and raises INT_LOCK_FORCED, and then
acquires. The force bit from APB is ILLEGAL. A controller that the build
lacks is never owned, and LOCK_CTRL bits for it are ignored, so a RUN_START
or RUN_ABORT that names it is LOCK.

Register map
============

Every register is 32 bits. Bits not listed read zero and must be written
zero. On the hub page, a write to PERIOD or PERIOD_MASK with a nonzero bit
outside its fields, or with a PERIOD_MASK bit of a controller that the
build lacks, is ILLEGAL. FUSE_CTRL has its own rule (section 6.1), and the
other hub registers ignore such bits. R is read-only, RW read-write, W
write-only (reads zero), W1C write-one-to-clear.

Hub page
--------

The hub page is listed below.

====== ================= ====== =========== =====================================
Offset Name              Access Reset       Fields
====== ================= ====== =========== =====================================
0x000  ID                R      0x534E4F01  Identification
0x004  CONFIG            R      build       3:0 num_ctrl, 8:4 collars_per_ctrl,
                                            11:9 spare_rows, 13:12 spare_cols,
                                            15:14 ring_stages
0x010  LOCK_STATUS       R      0           Owner of controller n in bits
                                            2n+1:2n (0 FREE, 1 JTAG, 2 APB)
0x014  LOCK_CTRL         W      0           7:0 acquire mask, 15:8 release mask,
                                            31 force
0x018  LOCK_EVENT        W1C    0           7:0 APB lock of n forced by JTAG
0x020  RUN_START         W      0           7:0 controller mask, 8 in-field
0x024  RUN_ABORT         W      0           7:0 controller mask
0x028  RUN_STATUS        R      0           7:0 running, 15:8 done, 23:16 error
0x030  BUDGET            RW     0xFFFF      15:0 power budget
0x034  QUIESCE_TIMEOUT   RW     1024        15:0 cycles
0x038  WATCHDOG          RW     0           31:0 cycles per run, 0 off
0x03C  WEIGHT_SUM        R      0           15:0 weight of granted collars
0x040  INT_STATUS        W1C    0           Interrupt sources, table below
0x044  INT_ENABLE        RW     0           Same bits
0x050  NET_RETRY         R      0           Resent requests
0x054  NET_LINK          R      0           Accesses ended with LINK
0x058  NET_DROP          R      0           Flits or packets dropped by the
                                            master
0x060  FUSE_CTRL         W      0           0 program, 1 readback, 2 reload
0x064  FUSE_STATUS       R      0x10        3:0 error code, 4 busy, 5 loaded
0x068  FUSE_WARN         R      0           Bad fuse copies seen
0x06C  FUSE_CHAIN        R      0           6:0 first mismatching collar,
                                            8 mismatch, 9 broken
0x070  REPAIR_HELD[j]    R      0           Bit i%32 of word j = i/32: collar i
                                            holds its table entry, j = 0 to 3
                                            at 0x070 + 4·j
0x080  PERIOD_MASK       RW     0           7:0 controllers of a periodic run
0x084  PERIOD            RW     0           23:0 period in units of 1,024 clk
                                            cycles, 0 off
0x088  PERIOD_STARTED    R      0           Periods that started a run,
                                            saturating
0x08C  PERIOD_SKIPPED    R      0           Periods skipped, saturating
0x400  REPAIR[i]         R      0           Repair table entry i, four words at
                                            0x400 + 16·i, layout of section
                                            12.1
====== ================= ====== =========== =====================================

A write to RUN_START with a controller already running in the mask, before
the power-up load has ended (FUSE_STATUS loaded clear) or while a readback
or reload runs is BUSY and starts nothing. It does not wait for
repair_ready_o, so a run can start after a failed load. A write to BUDGET
while any controller runs is BUSY. RUN_STATUS running bit n is set by
RUN_START and cleared when controller n sends DONE, which also sets done bit
n and, when its session error is not NONE, error bit n. RUN_START clears the
done and error bits of the controllers it starts.

FUSE_CTRL takes one command per write. A value with more than one bit set,
or with any bit above bit 2 set, is ILLEGAL, and a write of 0 does nothing.
The BUSY rules of each command are listed below.

========= ==== ================================================================
Command   Bit  BUSY when
========= ==== ================================================================
program   0    FUSE_STATUS busy is set or loaded is clear
readback  1    FUSE_STATUS busy is set or loaded is clear, or any
               controller runs (the power-on run counts from the cycle in
               which loaded rises)
reload    2    As readback
========= ==== ================================================================

A readback captures every update stage, shifts it out and compares each
collar with its repair table entry. A reload shifts the repair table into
the collars as the power-up load does and then runs a readback. Neither
reads the OTP. FUSE_CHAIN and REPAIR_HELD hold the result of the last
readback or chain check, as listed below.

=============================== ========================= ====================
Outcome                         FUSE_CHAIN                REPAIR_HELD
=============================== ========================= ====================
Every collar matches            0                         Every bit set
Collars k1 < k2 ... mismatch    k1, bit 8                 Bits k1, k2, ...
                                                          clear, others set
Marker not returned (broken)    bit 9, other bits 0       Every bit clear
Load or reload check fails      bit 9, other bits 0       Unchanged
=============================== ========================= ====================

A failed check updates no stage, so the held bits stay as they were. After
a core reset they are all clear.

A mismatch, a broken chain and a failed check set the FUSE_STATUS error
CHAIN and INT_CHAIN. A reload whose check and readback both pass clears a
CHAIN error of FUSE_STATUS to NONE. A readback changes no update stage and
no redundancy pin. A RESULT with readback and held set sets the REPAIR_HELD bit of its
collar, and a RESULT with readback set and held clear clears it, because
the collar's update stage did not read back equal. A RESULT with readback
clear leaves the bit as it is, because no update stage was read. repair_ready_o
is high exactly while every REPAIR_HELD bit of the N collars is set, and
bits of collars at or above N read 0. The stream,
timing and recovery steps are given in the fuse controller datasheet
(doc/fuse.rst).

The interrupt sources are listed below.

==== ============ ============================================================
Bit  Name         Set when
==== ============ ============================================================
0    LINK         An access ends with LINK
1    LOCK_FORCED  JTAG forces an APB lock free
2    WATCHDOG     The run watchdog expires
3    FUSE         A fuse record is damaged in both copies or the copies differ
4    RUN_DONE     Every controller of a run has sent DONE
5    RUN_ERROR    A controller ends its session with an error
6    CHAIN        The repair chain check or a readback fails
7    TRANSP_FAIL  A transparent RESULT has verdict FAIL
8    PERIOD_SKIP  A period of the timer was skipped
==== ============ ============================================================

A run is the set of controllers that start in one cycle, by a RUN_START
write, the power-on run or a period of the timer. A RUN_START write and a
period that start controllers in the same cycle form one run. A controller
started again leaves its earlier run.

error_o is high while any of bits 0, 2, 3, 5, 6 or 7 is set, whatever the
enables.

Controller window
-----------------

The window of each controller is listed below. Registers marked C are
configuration. A write to a C register while the controller is RUNNING is
BUSY.

====== ================= ====== ======= =========================================
Offset Name              Access Reset   Fields
====== ================= ====== ======= =========================================
0x000  STATUS            R      0       1:0 state (0 IDLE, 1 RUNNING, 2 STOPPED,
                                        3 DONE), 7:4 collar under test, 11:8
                                        session error, 13:12 program state
                                        (0 EMPTY, 1 COMMITTED, 2 REJECTED),
                                        16:14 reject reason, 19:17 first
                                        transparent rule broken, 20 program
                                        has a transparent form, 23:21
                                        session refusal
0x004  MASK              RW C   all     15:0 collars to test, reset to every
                                        collar of the controller
0x008  SESSION           RW C   1       0 scramble enable, 1 transparent
0x00C  PAIR_COUNT        RW C   1       4:0 pairs, 1 to 16
0x010  PROG_LEN          RW C   0       4:0 elements, 0 to 16
0x014  PROG_COMMIT       W  C   0       Write any value to run the commit checks
0x020  DIAG_STOP         RW     0       15:0 stop after this many fails, 0 off
0x024  DIAG_CTRL         RW     0       0 restart enable, 3:1 repeat-read count
                                        R (0 or 1 off, 2 to 4), 8 resume (W)
0x028  RESTART_ELEM      RW     0       3:0 element of the restart point
0x02C  RESTART_ADDR      RW     0       13:0 sweep index of the restart point
0x040  FIFO_COUNT        R      0       5:0 records in the FIFO
0x044  FIFO_POP          R      0       Pops a record, returns word 0
0x048  FIFO_HIGH         R      0       Word 1 of the last popped record
0x04C  FAIL_COUNT        R      0       Fails since START
0x050  OVERFLOW_COUNT    R      0       Fails not stored since START
0x054  POP_COUNT         R      0       Records popped since START
0x058  RESUME_POINT      R      0       3:0 pair, 7:4 element, 11:8 repeat,
                                        14:12 operation
0x05C  RESUME_ADDR       R      0       13:0 sweep index
0x060  NODE_DROP         R      0       Malformed packets dropped
0x064  NODE_STALE        R      0       Stale flits dropped during a response
0x068  NODE_REPLAY       R      0       Requests answered from the cache
0x06C  SIG_INFO          R      0       0 valid, 7:4 collar, 11:8 pair, 14:12
                                        background, 23:16 MISR width M
0x070  SIG_PRED[w]       R      0       Predicted signature bits 32w+31:32w,
                                        0x070 + 4·w, w = 0 to 4
0x090  SIG_SEEN[w]       R      0       Seen signature bits 32w+31:32w,
                                        0x090 + 4·w, w = 0 to 4
0x0AC  SIG_LAST_INFO     R      0       0 valid, 1 mismatch, 7:4 collar, 11:8
                                        pair (section 17.4)
0x0B0  SIG_LAST[w]       R      0       Signature bits 32w+31:32w of the last
                                        signature pass compared, 0x0B0 + 4·w,
                                        w = 0 to 4
0x100  PAIR[p]           RW C   see     Pair entry p, 0x100 + 4·p
0x180  PROG[e]           RW C   0       Element word e, 0x180 + 4·e
0x200  RESULT[k]         R      0       Result of collar k, 0x200 + 4·k
0x300  ALLOC[k]          R      0       Allocation of collar k, four words at
                                        0x300 + 16·k, layout of section 12.1
0x400  SIG_EXPECT[k]     RW C   see     Expected signature of collar k, six
                                        words at 0x400 + 32·k (section 17.4)
====== ================= ====== ======= =========================================

PAIR[0] resets to MATS+ on a solid background, row-fast, port A. The other
pairs reset to zero, which is a user program on a solid background. A write
to a read-only register is ILLEGAL. A MASK write with a bit set at or above
collars_per_ctrl is ILLEGAL. RESULT[k] and ALLOC[k] for k at or above
collars_per_ctrl read zero. DIAG registers may be written while the
controller is STOPPED. The diagnosis
modes (stop on the nth fail with resume, restart from an address and the
repeat-read filter) and their register rules are given in the diagnosis
datasheet (doc/diagnosis.rst).

Pair entries
------------

The fields of a pair entry are listed below. A write with a reserved value
or a nonzero reserved bit is ILLEGAL.

====== ========= =============================================================
Bits   Field     Values
====== ========= =============================================================
2:0    alg       0 user program, 1 MATS+, 2 March C-, 3 March SS, 4 BWE,
                 5 SIGNATURE (section 17.3), 6 and 7 reserved
6:4    bg        0 solid, 1 checkerboard, 2 inverse checkerboard, 3 row stripe,
                 4 column stripe, 5 intra-word, 6 and 7 reserved
11:8   intra_k   Intra-word pattern 0 to 8, 9 to 15 reserved
12     order     0 row-fast, 1 column-fast
13     main_b    Main port B (dual-port collars). On a 2P collar it has no
                 effect, and fail records show port a.
====== ========= =============================================================

Element words
-------------

Bits 31:30 give the kind (1 March element, 2 pause, 0 and 3 reserved). The
fields of a March element are listed below.

====== ============= ========================================================
Bits   Field         Values
====== ============= ========================================================
29:28  dir           0 up, 1 down, 2 either, 3 reserved
27     interact      Port-interaction flag
26:23  repeat_m1     Passes of the operation list at each address, minus one
22:20  ops_m1        Operations, minus one
19:16  reserved      Zero
15:0   ops           Operation i in bits 2i+1:2i: 0 r0, 1 r1, 2 w0, 3 w1
====== ============= ========================================================

A pause has bits 29:24 zero and the pause length minus one in bits 23:0. A
word with a reserved kind, direction or nonzero reserved bit is ILLEGAL
when written.

PROG_COMMIT checks the program as listed below, in this order, and records
the first failing rule as the reject reason.

====== ============ =========================================================
Reason Name         Rule
====== ============ =========================================================
1      LENGTH       PROG_LEN is 1 to 16
2      FIRST        Element 0 is a March element whose operation 0 is a write
3      READ_VALUE   Every read expects the value the preceding operations
                    leave in the cell, through every pass of every element
4      WORD         Every word below PROG_LEN is a March element or a pause
                    (a word still at its reset value is not)
====== ============ =========================================================

A program that passes is COMMITTED. A write to PROG, PROG_LEN or a
rejected commit makes it EMPTY or REJECTED again.

A committed program is also checked against the rules of the transparent
form (section 16.2). STATUS bit 20 is set when it has one. Otherwise STATUS
bits 19:17 give the first rule it breaks, 1 to 6 for T1 to T6. Both fields
are zero while the program is EMPTY or REJECTED.

Results
-------

The RESULT register of a collar is listed below. A START clears all
results.

====== ============ =========================================================
Bits   Field        Values
====== ============ =========================================================
2:0    verdict      0 NONE, 1 PASS, 2 FAIL, 3 ABORTED, 4 DENIED
4:3    bira         0 NONE, 1 REPAIRABLE, 2 UNREPAIRABLE, 3 OVERFLOWED
8:5    error        Error code of section 14
9      pair_na      A pair was not applicable and was skipped
10     interact_na  Port interaction was not applied on this collar
11     diagnostic   The session used restart-from-address
12     held         The collar's update stage read back equal to the entry
                    this result leaves in it (section 12.1)
13     transparent  The result is from a transparent session
14     readback     The controller read the collar's update stage back
                    during this grant, so held is a measurement
====== ============ =========================================================

An ABORTED or DENIED result has bira NONE. ALLOC[k] of an ABORTED result
holds the repair table entry that came with its grant. ALLOC[k] of a DENIED
result holds the entry of the last grant the controller took since core
reset, or zero when it has taken none.

Test network
============

Links and flits
---------------

The ring runs from the master through node 0 to node num_ctrl−1 and back
to the master. A link carries a flit (``sno_flit_t``) of 16 data bits with
valid, start-of-packet (sop) and end-of-packet (eop), through ring_stages
register stages. A node forwards every flit that is not part of a packet
for itself with one register stage.

Packets
-------

A packet is a header flit, len payload flits and a CRC flit. sop marks the
header and eop the CRC flit, and every flit of a packet is valid in
consecutive cycles. The header fields are listed below.

====== ========= ==============================================================
Bits   Field     Values
====== ========= ==============================================================
15:13  type      1 READ, 2 WRITE, 3 RESP, others unknown
12:10  node      Destination node of a request, source node of a response
9:6    seq       Sequence number
5:3    len       Payload flits: READ 1, WRITE 3, RESP 3
2      retry     Set on every resend of a request, zero on the first send
                 and on responses
1:0    reserved  Zero
====== ========= ==============================================================

The payloads are listed below.

========= ========================================================================
Type      Payload flits in order
========= ========================================================================
READ      offset (11:0 byte offset in the window, 15:12 zero)
WRITE     offset, data 15:0, data 31:16
RESP      status (3:0 ``sno_status_e``: OK, DECODE, BUSY, ILLEGAL or NOT_READY,
          15:4 zero), data 15:0, data 31:16
========= ========================================================================

The CRC is CRC-16 CCITT (polynomial 0x1021, initial value 0xFFFF, no final
XOR, most significant bit first) over the data of the header and payload
flits. ``sno_pkg::crc16_flit`` gives one flit's update. The CRC flit
carries the result.

Master
------

The master sends one request at a time and numbers the requests to each
node with a 4-bit sequence number that advances by one at the end of every
access to that node, whatever its outcome. After a LINK error the node may
hold the failed request in its cache, so that number is never reused. The
master resends the packet with the same sequence number and payload and the
retry bit set when no matching response has arrived RING_TIMEOUT (256)
cycles after the last flit was sent, or when the matching response had a
bad CRC. After RING_RETRY_LIMIT (3) resends without a good response, the
access ends with LINK, NET_LINK counts it and INT_LINK is set. NET_RETRY
counts every resend.

The master counts consecutive LINK errors per node and clears the count
when an access to that node completes with a response. When the count
reaches RING_DOWN_LIMIT (4), the node is marked down, and every later access
to it ends with LINK at once without a packet being sent, until a core
reset. The limit is below the sequence modulus, so a resend can never wrap
onto a sequence number still held in a node's cache.

The master drops and counts in NET_DROP every packet it receives that is a
request (which came back around the ring), a malformed packet, and a
response whose node or sequence number does not match the outstanding
request. A response with a bad CRC for the outstanding request is dropped,
counted and answered by an immediate resend.

Node
----

A node executes a request for itself only when all of these hold: sop on
the header, type READ or WRITE, len matching the type, reserved bits zero,
eop exactly on the flit after the payload, no sop inside the packet, and a
good CRC. Every other packet for itself is dropped and counted in
NODE_DROP. A request whose node field is num_ctrl or more is dropped and
counted by the first node that sees it. A valid flit with no packet open
that lacks sop is dropped and counted.

The node keeps the sequence number of the last request it executed and the
response it sent, with a valid bit that reset clears. A good request is
handled as listed below.

========= ================================ =====================================
Retry bit Cache                            Outcome
========= ================================ =====================================
0         any                              Executed, response cached
1         valid, same sequence number      Cached response sent, not executed
                                           (NODE_REPLAY counts it)
1         valid, other sequence number     Executed, response cached
1         invalid                          Not executed, NOT_READY sent
========= ================================ =====================================

A resend that finds the cache invalid may follow a first send that executed
before a reset, so executing it could pop a FIFO twice. The master ends such
an access with NOT_READY.

A node sends its response only while its ring input is idle, and forwards
nothing else during the response. A flit arriving during the response is
dropped and counted in NODE_STALE.

Because each packet carries a CRC-16 over its data, every error burst of up
to 16 bits within one packet's data is detected. Corruption of valid, sop or
eop breaks the framing rules above and is dropped.

Hub to controller sideband
==========================

Each direction is a registered valid/ready channel. A message moves when
valid and ready are both high on a rising clk edge. The hub-to-controller
messages (``sno_sb_down_t``) are listed below.

============= ===================================================================
Kind          Meaning
============= ===================================================================
START         Begin a session over MASK with the pair list, with the
              in-field flag of the RUN_START or period that sent it
ABORT         End the session
GRANT         Collar may be tested, with its repair table entry
DENY          Collar refused, with reason BUDGET or QUIESCE_TIMEOUT (or
              ABORTED when an ABORT overtook the admission request)
PAUSE         The collar's quiesce acknowledge fell, stop issue
RESUME        The acknowledge returned within QUIESCE_TIMEOUT, continue
ABORT_COLLAR  The acknowledge did not return, end the collar with the reason
============= ===================================================================

The controller-to-hub messages (``sno_sb_up_t``) are listed below.

========= =========================================================================
Kind      Meaning
========= =========================================================================
ADMIT     Request admission of a collar
RESULT    Collar result (``sno_result_t``)
DONE      Session finished, with the session error in result.error
========= =========================================================================

The rules are the following.

The Murphi models of the ring and of this channel, their rules and what
they leave out are described in the protocol model document.

1. Each ADMIT ends in exactly one GRANT or one DENY, and each GRANT in
   exactly one RESULT. A controller has at most one admission or grant open.
2. The hub releases a collar's weight and quiesce request only on its
   RESULT or on its own DENY, never on ABORT or ABORT_COLLAR.
3. ABORT carries a reason, ABORTED for RUN_ABORT and WATCHDOG for the run
   watchdog, which becomes the error of every ABORTED result it causes. A
   DENY that an ABORT overtook carries ABORTED whatever the ABORT's reason,
   so after a watchdog abort the session error of a controller whose first
   error is such a denial is ABORTED. RUN_STATUS error and INT_WATCHDOG
   show the watchdog in either case.
   After ABORT the controller stops issue at the end of the current
   repeat-read group, lets the operations in flight finish, runs the
   restore or invalidate sweep where section 16.7 or 18.7 requires one,
   releases the collar and sends RESULT with verdict ABORTED. A GRANT
   that arrives after ABORT is answered at once with such a RESULT without
   touching the collar, so no sweep runs. A controller that is idle or has
   sent DONE ignores ABORT, so an ABORT that crosses DONE never causes a
   second DONE.
4. PAUSE, RESUME and ABORT_COLLAR name a collar. The controller takes a
   message in the cycle after the hub sends it, and acts on these three
   only while that collar is granted to it and its RESULT is not yet
   decided. The RESULT is decided when the controller has analysed the
   last pass of the collar or has drained it after an abort, before any
   write-back, and at most three cycles before the RESULT appears on the
   channel. A message sent in those cycles is ignored and the RESULT
   stands. Up to that point the messages act, also between the last operation of a pass and a
   verify pass that follows it. The hub sends them only for a granted collar
   whose RESULT it has not received, so a message that crosses the RESULT
   is harmless.
5. PAUSE stops issue as a stop-on-nth-fail does. RESUME continues from the
   resume point. For a message sent in cycle m, the last operation before a
   PAUSE is on the test bus in cycle m + 3 at the latest, and the first
   operation after a RESUME is on the test bus in cycle m + 4. The last
   operation before an ABORT or ABORT_COLLAR is on the test bus in cycle
   m + 4 at the latest, except that a repeat-read group completes and a
   transparent test pass goes on as section 16.7 says. ABORT_COLLAR ends the collar with verdict ABORTED and the
   given reason, and the controller goes on with its next collar. A PAUSE
   taken after the last operation of a pass, while the controller analyses
   the pass, holds back the verify pass if one follows. When none follows,
   the RESULT is sent as usual and the PAUSE has no further effect.
6. ABORT and ABORT_COLLAR are final for the grant. Once either is taken,
   PAUSE, RESUME and ABORT_COLLAR for that collar have no effect, so issue
   never starts again. The reason of the first one taken becomes the error
   of the RESULT. An ABORT taken after ABORT_COLLAR still ends the session,
   and a second ABORT keeps the reason of the first.
7. The weight sum equals the total weight of the granted collars at every
   cycle and never exceeds BUDGET.

Test bus and collar
===================

Ownership
---------

A controller tests one collar at a time. It drives ``tbus_req.own`` high
with ``tbus_req.collar`` naming the local index. That collar stops granting
functional requests in the same cycle, waits until its functional reads in
flight have returned, and then raises ``tbus_rsp.own_gnt``. Operations are
sent only after the controller has seen own_gnt. The collar applies an
operation to the macro only while it has granted. When own falls, the
collar drops own_gnt and functional grants resume in the next cycle. Every
collar that is not named drives ``tbus_rsp`` all zero.

Operation timing
----------------

An operation on the test bus in cycle t (stage S2) is registered by the
collar and reaches the macro port in cycle t + 1 (S3). Its read data comes
back at t + 1 + RL, is registered by the collar and is on ``tbus_rsp.rdata``
with rvalid in cycle t + 2 + RL (S4+RL). The controller registers it in
S5+RL and records the fail in S7+RL.

A test write enables exactly the bits of its mask pattern M (section
10.5), so a write with mask ALL enables every bit below the collar's width.
The operation's main port is given in section 10.6. The descriptor bits
``desc.transp`` and ``desc.origin`` are used by transparent sessions only
and are zero otherwise (section 16.6).

Functional path
---------------

A functional request is granted in the cycle it is made, when the collar is
not owned or being drained and the port exists for the collar's type. The
request passes to the macro through one multiplexer level, and read data
passes straight from the macro to fn_rsp, RL cycles after the granted
request. Bit-write enables pass through. Ungranted requests never reach the
macro. A ROM collar grants reads only (section 17.1).

When a functional and a test request meet on one collar in one cycle, the
owner decides: while own is high for the collar the functional request is
not granted, and otherwise the test request is not applied.

Repair register
---------------

Each collar that is not a ROM has a shift stage and an update stage, each
CHAIN_W bits wide (the spare entries and the applied flag of
``sno_repair_t``). A ROM collar has neither (section 17.7). The update
stage drives the redundancy pins: a spare is enabled when its state is
USED. The update stage is written in two ways only. chain_update_i copies
the shift stage, and a test bus ``repair_we`` pulse loads
``tbus_req.repair`` only while the collar is named by own and has raised
own_gnt. A repair_we before own_gnt is ignored, so the redundancy pins never
change under a functional read in flight. While the collar is named and has
granted, it drives its update stage on ``tbus_rsp.repair``, which is zero
otherwise, so a write in cycle t reads back in cycle t + 1. chain_capture_i copies the update stage into the
shift stage and leaves the update stage as it is. The chain shifts one bit
per cycle from chain_i through the shift stage, least significant bit
first, to chain_o, while chain_shift_i is high. The hub never raises two of
chain_shift, chain_update and chain_capture in one cycle, and raises none
of them while a controller runs.

March execution
===============

Session
-------

A session on a controller tests the collars of MASK in ascending local
index. For each collar it runs every pair entry 0 to PAIR_COUNT−1 in order.
A ROM collar runs its signature pass instead (section 17.3).
A pair whose main port is B is not applicable on a single-port collar. It
is skipped, and pair_na is set in the collar's result.

Algorithms
----------

The built-in algorithms are listed below, in the March notation of the
reference document on March algorithms (section one). ⇑ is up, ⇓ down and
⇕ either, which runs up.

=========== ==================================================================== =====
Algorithm   Elements                                                             Cost
=========== ==================================================================== =====
MATS+       ⇕(w0); ⇑(r0,w1); ⇓(r1,w0)                                            5n
March C-    ⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)                 10n
March SS    ⇕(w0); ⇑(r0,r0,w0,r0,w1); ⇑(r1,r1,w1,r1,w0); ⇓(r0,r0,w0,r0,w1);      22n
            ⇓(r1,r1,w1,r1,w0); ⇕(r0)
BWE         ⇕(w0); ⇑(w1/E, r1/E, w0/O, r1/E, w1/O, w0/E, r1/O, w0)               9n
=========== ==================================================================== =====

BWE is the bit-write-enable test. The suffix /E marks an operation with
write mask EVEN and /O one with write mask ODD, and an operation without a
suffix uses ALL (section 10.5). Every bit is written once with its enable
low while the cell holds the opposite value, and every bit is read at both
values, so a bit-write enable stuck at 0 or at 1 is detected. BWE has no
port interaction and uses the ports of the other algorithms. Its fail
records name element 0 for the initializing write and element 1 for the
second element, with operations 0 to 7 in the order listed.

The reference document lists MATS+ with a trailing read and March SS with
six operations per element, which would cost 6n and 26n. The built-ins use
the sequences above, whose costs match 5n and 22n.

A user program runs PROG[0] to PROG[PROG_LEN−1]. A pair with a user
program on a session whose program is not COMMITTED stops the session
before any collar is admitted. The session error is ILLEGAL_PROGRAM and
DONE follows at once.

Operation order
---------------

For each element, the addresses are visited in sweep order. At each
address the operation list is run repeat_m1+1 times, each operation in
turn. A pause element issues nothing for its length and then continues.
A hold keeps the rest of its count for the resume. When a pause element
still counts in cycle m + 4 of a PAUSE sent in cycle m, the cycles m + 4 to
m' + 3 of the RESUME sent in cycle m' are not counted, so the pause ends
m' − m cycles later than without the hold.
A stop on the nth fail keeps the rest of the count in the same way.
A pause after the last March element of a program is not run, because no
read could observe it.
The operations of one collar follow each other on consecutive cycles with
no idle cycle at an element, direction or pair change. Pauses are the only
gaps.

Address sweep
-------------

Let rows be the collar's physical rows and mux its mux factor. The sweep
index i runs from 0 to depth−1 for up and from depth−1 to 0 for down. The
physical row r and mux position c of index i are listed below.

============ =================== ==============================
Order        Row r               Position c
============ =================== ==============================
row-fast     i mod rows          i div rows
column-fast  i div mux           i mod mux
============ =================== ==============================

With scrambling on, the logical row ``l`` has bit j equal to bit
``row_perm[j]`` of r, and the macro address is ``l × mux + c``. With
scrambling off, ``l = r`` and mirroring is off.

Backgrounds
-----------

The physical column of bit b at position c is ``b × mux + c``, or
``b × mux + (mux − 1 − c)`` when the collar is mirrored, scrambling is on
and ``b < width / 2``. With p the parity of the physical column and q the
parity of r, bit b of the background is listed below.

===================== ===========================
Background            Bit b
===================== ===========================
solid                 0
checkerboard          q XOR p
inverse checkerboard  NOT (q XOR p)
row stripe            q
column stripe         p
intra-word k          0 for k = 0, else bit k−1 of b
===================== ===========================

Every operation carries a write mask (``sno_wmask_e``), whose mask
pattern M is listed below for a collar of width W.

=========== ===== ===============================================
Write mask  Code  Bit b of M, b < W
=========== ===== ===============================================
ALL         0     1
EVEN        1     1 when b is even
ODD         2     1 when b is odd
=========== ===== ===============================================

Bits of M at and above W are zero. A write drives the bit-write enables
with M and its data with the background, inverted in every bit for w1. A
read expects the background XOR M for r1 and the background for r0. With
ALL, w0 writes the background and w1 its inverse, and r0 expects the
background and r1 its inverse. The operations of MATS+, March C-, March SS
and user programs use ALL, and the pair write of an interaction element
also uses ALL. Bits at and above the width are zero.

Ports and port interaction
--------------------------

The port that carries each operation is listed below.

========= ======================= ================================================
Type      Main operations         Paired write of an interaction element
========= ======================= ================================================
SP        port a                  none, interact_na set in the result
2P        reads a, writes b       port b
DP        a, or b when main_b     the other port
========= ======================= ================================================

In an element with the interaction flag, each read on the main port is
paired in the same cycle with a write on the other port to the previous
address in sweep order, when that address is a physical neighbor (same
row, adjacent position, or same position, adjacent row). The write stores
the value the element left in that cell, so the March state is unchanged.
The first address of an element, or one whose predecessor is not a
neighbor, gets no paired write. On a single-port collar the element runs
its main operations without paired writes.

Comparator and fail records
===========================

A fail is a read whose data differs from the expected data in any bit
below the collar's width. Each fail makes one record (``sno_fail_rec_t``).
The record goes into a 32-entry FIFO. When the FIFO is full, OVERFLOW_COUNT
counts the fail instead. FAIL_COUNT counts every fail. At every cycle
FIFO_COUNT + POP_COUNT + OVERFLOW_COUNT = FAIL_COUNT. START clears the
FIFO and the three counters.

A FIFO_POP read returns word 0 of the oldest record and removes it, and
FIFO_HIGH then returns word 1. A FIFO_POP read of an empty FIFO returns
zero, removes nothing and sets FIFO_HIGH to zero. The two words are listed
below.

====== ====== ================ =============================================
Word   Bits   Field            Meaning
====== ====== ================ =============================================
0      11:0   row              Physical row (logical row with scramble off)
0      15:12  col              Mux position
0      23:16  first_bit        Lowest failing bit
0      31:24  last_bit         Highest failing bit
1      7:0    bit_count        Failing bits
1      11:8   collar           Local collar index
1      15:12  element          Element index
1      18:16  op               Operation index in the element
1      22:19  pair             Pair index
1      25:23  bg               Background code
1      26     port             1 when the read was on port b
1      27     intermittent     Repeat reads disagreed
1      28     signature        Signature fail of a transparent pair or of a
                               signature pass (sections 16.5 and 17.5)
1      29     cam              Failing search of a CAM collar (section 18.6)
1      31     valid            1 when the pop removed a record
====== ====== ================ =============================================

Repair and fuses
================

Repair table entry
------------------

The hub's repair table has one entry per collar. REPAIR[i] and ALLOC[k]
use the four-word layout listed below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      13:0     Spare row 0: 11:0 row, 13:12 state (0 FREE, 1 USED, 2 BAD)
0      29:16    Spare row 1
1      13:0     Spare row 2
1      29:16    Spare row 3
2      9:0      Spare column 0: 7:0 IO, 9:8 state
2      25:16    Spare column 1
3      0        applied
3      2:1      status (``sno_bira_e``)
====== ======== ==============================================================

Entries reset to all spares FREE. At power-up the fuse controller reads
the repair records from the OTP, fills the table, loads the collars over
the repair chain and reads the chain back, and FUSE_STATUS loaded rises
when it has finished. repair_ready_o rises with it only when the readback
found every collar holding its entry. The record format, the rules for the
two copies of a record, the chain stream, readback, reload and programming
are given in the fuse controller datasheet (doc/fuse.rst).
A non-diagnostic collar result replaces
the entry of its collar. BIRA names a row by the row address driven to the
macro, so the entry is the same whether scrambling is on or off. The rules
below govern how an entry changes.

1. After own_gnt and before the first operation of a grant, the controller
   writes the entry that came with the grant, with applied set, into the
   collar's update stage (test bus ``repair_we``). Before an aborted or
   diagnostic collar that was written is released, the controller writes
   that entry into its update stage again. The controller never writes
   before own_gnt. A collar aborted before own_gnt is released without a
   write, and a GRANT that is answered at once after ABORT touches no
   collar. Both results have held clear.
2. After every repair write (at grant, after a new BIRA allocation and the
   write-back before release) the controller compares ``tbus_rsp.repair``
   in the next cycle with the word it wrote, and keeps the collar owned
   until it has done so. held is set in the result only when the last write
   of the grant read back equal, that is when the collar's update stage holds
   the entry that the result leaves in it (the result's entry for PASS and
   FAIL, the granted entry with applied set for ABORTED and DIAGNOSTIC). A
   stuck bit of the update stage therefore gives a result with held clear.
3. An ABORTED result with held clear never changes the repair table. An
   ABORTED or DIAGNOSTIC result with held set changes only the applied
   flag of its table entry, which is set, because the collar holds the
   granted entry with applied set.
4. A fail in an applied spare is entered as an ordinary fail at its row and
   IO, so a crossing spare can cover it. The spare is marked BAD only when
   the analysis must replace that line.
5. A result from a session that used restart-from-address is DIAGNOSTIC
   and never replaces the table entry.
6. A transparent session writes no update stage, and its results never
   change the table entry, not even its applied flag. Their held bit comes
   from the read-back at grant (section 16.8).
7. readback is set in a result when the controller compared
   ``tbus_rsp.repair`` with an entry during the grant, after a repair
   write or, in a transparent session, at grant. A DENIED result, a GRANT
   answered at once after ABORT and a collar aborted before own_gnt have
   readback clear. A collar is aborted before own_gnt when an ABORT or
   ABORT_COLLAR sent in cycle m is followed by the first cycle of own_gnt
   after cycle m + 1.

Redundancy analysis and verify pass
-----------------------------------

The controller's BIRA analyses the fails of the collar under test while the
test runs. Its algorithm, limits and timing are given in the redundancy
analysis datasheet (doc/bira.rst). It starts from the repair entry that came
with the grant, with applied set, and names rows by the row address
driven to the macro. The controller maps the physical row of each fail
record back through the row permutation when scrambling is on.

At the end of the pair list the controller acts on the BIRA outcome as
listed below.

===================================== ============================================
Outcome                               Action
===================================== ============================================
REPAIRABLE, no new spare              Result sent. A collar without fails ends so.
REPAIRABLE, new spares                The allocation is written into the collar's
                                      update stage with applied set, and the pair
                                      list runs again as a verify pass, with BIRA
                                      starting from that entry
UNREPAIRABLE or OVERFLOWED            Result sent with the entry as BIRA started
                                      it
===================================== ============================================

At most spare_rows + spare_cols verify passes run. A collar that would need
another pass after that is UNREPAIRABLE. The verdict of a result is FAIL
when any pass of the collar saw a fail, and PASS otherwise, so a repaired
memory reports FAIL with BIRA status REPAIRABLE. The result's repair entry
is the final entry with applied set and its status field equal to the BIRA
status, and the hub writes it into the repair table unless the verdict is
ABORTED or the result is diagnostic. A verify pass issues exactly the
operations of the first pass again, so the operation count of a collar is
the pair list's count times the number of passes.

Scheduler
=========

RUN_START sends START to each controller in the mask. Admission requests
are queued in arrival order and served oldest first. The head is handled as
follows.

1. A collar whose weight exceeds BUDGET is denied at once with BUDGET.
2. Otherwise the head waits until WEIGHT_SUM + weight ≤ BUDGET. The hub then
   raises the collar's quiesce request and waits for its acknowledge.
3. When the acknowledge arrives within QUIESCE_TIMEOUT cycles, the weight is
   added and GRANT is sent with the collar's repair table entry.
4. Otherwise the quiesce request is withdrawn and DENY is sent with
   QUIESCE_TIMEOUT.

While a collar is granted, a fall of its acknowledge sends PAUSE and starts
the timeout. A return within QUIESCE_TIMEOUT sends RESUME. Otherwise
ABORT_COLLAR is sent with QUIESCE_TIMEOUT. RESULT releases the weight and
lowers the quiesce request in the cycle after it is accepted.

RUN_ABORT sends ABORT to each running controller in the mask. Every
admission of an aborted controller that has not been granted yet (queued,
waiting for the acknowledge, or granted but not sent) is denied with
ABORTED, which withdraws its quiesce request. An ADMIT that arrives after
the abort is also denied ABORTED, so GRANT never follows ABORT on one
channel. A quiesce request is raised again only after the acknowledge of
the previous request for that collar has fallen. While a collar is granted,
PAUSE is sent when its acknowledge is low and the controller was last told
to run, and RESUME when it is high and the controller was last told to
pause, so changes while the channel is busy are merged.

One watchdog serves every run. Each start of a controller, by RUN_START,
the power-on run or a period of the timer, restarts its count from zero.
It counts clk cycles while any controller runs and compares the count with
the present value of WATCHDOG, where 0 turns it off. When the count is at
or above WATCHDOG, the hub sends ABORT with reason WATCHDOG to every running
controller that has not already been sent ABORT and sets INT_WATCHDOG. The
watchdog then stops until the next start.

Errors
======

The error codes (``sno_err_e``) and where each is reported are listed
below.

==== ================= ========================================================
Code Name              Reported in
==== ================= ========================================================
0    NONE
1    ILLEGAL_PROGRAM   STATUS session error, RUN_STATUS error, INT_RUN_ERROR,
                       also for a transparent session refused (section 16.3)
                       and a session naming SIGNATURE that is not
                       transparent (section 17.3)
2    BUDGET            RESULT error with verdict DENIED
3    QUIESCE_TIMEOUT   RESULT error with verdict DENIED or ABORTED
4    WATCHDOG          RESULT error, RUN_STATUS error, INT_WATCHDOG
5    ABORTED           RESULT error with verdict ABORTED
6    LINK              Access status, NET_LINK, INT_LINK
7    FUSE              FUSE_STATUS, INT_FUSE
8    PROGRAM_VERIFY    FUSE_STATUS
9    OTP_FULL          FUSE_STATUS
10   CHAIN             FUSE_STATUS, INT_CHAIN
11   NOT_APPLICABLE    Reserved
12   NOT_TRANSPARENT   STATUS session error, RUN_STATUS error, INT_RUN_ERROR:
                       an in-field start of a session that is not transparent
==== ================= ========================================================

A session error is the first error of any collar result in the session,
or ILLEGAL_PROGRAM.

Ordering
========

Wherever two requests meet on one address or resource, the outcome is
listed below.

=============================================== ===================================
Meeting                                         Outcome
=============================================== ===================================
TAP and APB on one register                     Executed one after the other in
                                                arbiter order, alternating when
                                                both wait
Update-DR while an access is pending, or after  Refused, OVERRUN
a Capture-DR that reported PENDING
Two fails on one row in back-to-back cycles     Two records in issue order, both
                                                counted
Fail while the FIFO is full and a pop arrives   The pop is served first in the
in the same cycle                               cycle, the fail is stored
A FIFO_POP request resent on the ring           Executed once, the resend gets the
                                                cached response
ABORT crossing a GRANT                          The GRANT is answered by an
                                                ABORTED RESULT
ABORT crossing a RESULT                         The RESULT stands, no second result
PAUSE, RESUME or ABORT_COLLAR crossing a RESULT Ignored by the controller
Functional and test request on one collar       The owner decides, see section 9.3
RUN_START and a lock change for one controller  Arbiter order decides, the lock
                                                check uses the state at execution
ABORT, ABORT_COLLAR or watchdog in a test pass  The interrupted address completes,
                                                the restore sweep runs, then the
                                                ABORTED RESULT (section 16.7)
ABORT in a prediction pass or between pairs     As in a session that is not
                                                transparent, no sweep
PAUSE between an origin read and its write      Issue stops, the origin register
                                                holds, RESUME issues the write
PAUSE, RESUME or ABORT during the restore sweep Ignored
Functional request to a collar in a             Not granted until own falls after
transparent run                                 the RESULT is decided
Signature fail while the FIFO is full           Counted in OVERFLOW_COUNT and
                                                FAIL_COUNT
RUN_START write in the cycle of a period expiry The write is executed first, the
                                                expiry then sees its controllers
                                                running
PERIOD write while the timer counts             The count restarts from zero with
                                                the new period
SIG_EXPECT write and START on one controller    A write executed before the cycle
                                                in which START is taken is used by
                                                the session, later ones are BUSY
                                                until DONE (section 17.4)
PAUSE in a signature pass                       Issue stops and the MISR holds,
                                                RESUME continues (section 17.6)
ABORT, ABORT_COLLAR or watchdog in a signature  No compare and no record unless
pass                                            the last read was issued, then
                                                ABORTED without a sweep
                                                (section 17.6)
ROM signature record that reaches DIAG_STOP     STOPPED after the compare, a
                                                resume sends the RESULT (section
                                                17.6)
=============================================== ===================================

Transparent March
=================

A transparent session tests the collars of MASK without destroying the data
their functional clients left in them. Each pair runs in a transparent form
made from its algorithm, first as a prediction pass that only reads and then
as a test pass that reads and writes relative to the content found. A MISR
compacts both passes, and the pair fails when the two signatures differ.
SESSION bit 1 selects it. With the bit clear a session behaves exactly as the
rest of this document says.

Transparent form
----------------

Let p0 be the value (0 or 1) that the last write of element 0 leaves in a
cell. The transparent form drops element 0 and keeps every later element,
pauses included, with its direction, repeat count and operations. Element
indices keep their numbers, so the first element of the form is element 1.
An operation with value v (r0 and w0 have value 0, r1 and w1 value 1) has
the flip f = v XOR p0. Let a be the word an address holds when the collar
is granted. A read with flip f expects ``a XOR (f ? F : 0)``, and a write
with flip f stores ``a XOR (f ? F : 0)``.

F is the flip mask of the pair, ``sno_pkg::flip_mask``. For bit b below the
collar's width it is listed below, and bits at and above the width are zero.

====================== ==========================================
Background             Bit b of F
====================== ==========================================
solid                  1
intra-word k, 1 to 8   bit k−1 of b
====================== ==========================================

A pair whose F is zero on a collar (an intra-word k with 2^(k−1) at or above
the width) is not applicable on that collar. It is skipped and sets pair_na,
as a pair with main port B does on a single-port collar.

The algorithms of a transparent session are listed below. MATS+ runs as the
reference document's listing with the trailing read, because the 5n form
ends on a write that nothing reads.

=========== ==================================================== =============
Algorithm   Elements before the transform                        Form
=========== ==================================================== =============
MATS+       ⇕(w0); ⇑(r0,w1); ⇓(r1,w0); ⇕(r0)                     ⇑(r,w̄); ⇓(r̄,w); ⇕(r)
March C-    as section 10.2                                      five elements
March SS    as section 10.2                                      five elements
user        PROG[0] to PROG[PROG_LEN−1], when it has a form      PROG[1] on
BWE         none                                                 refused
=========== ==================================================== =============

Here r and w have flip 0 and r̄ and w̄ flip 1.

Transparent rules
-----------------

A committed program has a transparent form when all of the rules below
hold. STATUS gives the result (section 6.2).

==== =====================================================================
Rule Condition
==== =====================================================================
T1   Element 0 is a March element whose operations are all writes
T2   Every later March element starts with a read
T3   No element sets the interaction flag
T4   The value left by the last write of the program equals p0
T5   At least one read follows element 0
T6   The last March element only reads
==== =====================================================================

The rules are checked in this order and the first that fails is reported.
T4 is met when no write follows element 0. Pauses are ignored by T2, T5 and
T6. The built-in MATS+ listing above, March C- and March SS meet every rule.

Session checks
--------------

START of a transparent session checks the pair entries 0 to PAIR_COUNT−1 and
the diagnosis registers before any collar is admitted. A session that fails a
check admits no collar and sends DONE at once with session error
ILLEGAL_PROGRAM. STATUS bits 23:21 give the first cause, in the order listed
below, and START clears them.

===== ============ ==========================================================
Code  Cause        Condition
===== ============ ==========================================================
1     ALGORITHM    A pair names BWE, or a user program that is not
                   COMMITTED or has no transparent form
2     BACKGROUND   A pair's background is not solid or intra-word 1 to 8
3     DIAGNOSIS    DIAG_STOP is not zero, the restart enable is set, or the
                   repeat-read count R is 2 or more
===== ============ ==========================================================

Prediction and test passes
--------------------------

For each applicable pair, the controller runs a prediction pass and then a
test pass while the collar stays owned. Pairs follow each other in order,
and each pass follows the one before it with no idle cycle.

The prediction pass issues every read of the transparent form in the order
the test pass will issue it: for each March element, each sweep index, each
repeat and each read of the operation list. It issues no write and no idle
cycle and skips pauses, so the content is not changed. Its reads carry
flip 0 on the test bus.

The test pass issues the transparent form as a session that is not
transparent issues a program (section 10.3), with one addition, the spacing
rule. At each address of a March element, the first read of the first
repeat is the origin read. When the first write of the operation list is
operation k, it is issued no earlier than RL + 1 cycles after the origin
read, so ``max(0, RL + 1 − k)`` idle cycles are inserted ahead of it in the
first repeat. RL is the collar's read latency. No other idle cycle is added:
element, direction, pass and pair changes cost none, and pauses issue as in
section 10.3.

The cost of a built-in pair on a collar of n words is listed below.

=========== =========== =================== ==============
Algorithm   Prediction  Test                Total at RL 2
=========== =========== =================== ==============
MATS+       3n          2(RL + 2)n + n      12n
March C-    5n          4(RL + 2)n + n      22n
March SS    13n         4(RL + 4)n + n      38n
=========== =========== =================== ==============

From grant to RESULT a collar of 16,384 words at RL 2 with one pair takes
at most 12n + 32 cycles for MATS+, 22n + 32 for March C- and 38n + 32 for
March SS.

Signature
---------

Each controller has one MISR of M bits, where M is the width of the widest
collar of the build rounded up to a multiple of 16, and at least 32
(``sno_pkg::misr_width``). Its feedback polynomial is primitive and is
listed below, with the x^M term and the constant term included.

==== ======================================
M    Polynomial
==== ======================================
32   x^32 + x^22 + x^2 + x + 1
48   x^48 + x^28 + x^3 + x + 1
64   x^64 + x^11 + x^2 + x + 1
80   x^80 + x^54 + x^2 + x + 1
96   x^96 + x^19 + x^2 + x + 1
112  x^112 + x^63 + x^2 + x + 1
128  x^128 + x^7 + x^2 + x + 1
144  x^144 + x^11 + x^2 + x + 1
==== ======================================

Let P be the polynomial without its x^M term as an M-bit word (bit i is the
coefficient of x^i). The MISR is zero before the first read of each pass.
Each read of a prediction or test pass, in issue order, with data word D
(the read data below the collar's width XOR the read's expected flip
pattern, ``f ? F : 0``, zero-extended to M bits) takes the state S to

``S' = ((S << 1) mod 2^M) XOR (S[M−1] ? P : 0) XOR D``

For prediction reads the flip is 0, so D is the read data. After the last
read of the prediction pass, S is the predicted signature. After the last
read of the test pass, S is the seen signature. With a fault-free memory
both streams are the words a in read order and the signatures are equal.

In a transparent session no read raises a fail and BIRA takes no input.
When the seen signature differs from the predicted one, the pair fails and
exactly one fail record is made once the last read of the test pass has
been compared. It has signature set, the local collar index, the pair index, the pair's
background code and port 1 when the pair's reads were on port b. Every other
field is zero. It counts in FAIL_COUNT and goes to the FIFO or
OVERFLOW_COUNT as any fail does, so the FIFO rule of section 11 holds.

SIG_INFO, SIG_PRED and SIG_SEEN hold the first mismatching pair since
START, with SIG_INFO valid set, and later mismatches do not change them.
START clears them. Word w of a signature holds bits 32w+31 to 32w, and bits
at and above M read zero. SIG_INFO bits 23:16 give M at all times.

Collar origin register
----------------------

Each collar has an origin register as wide as its macro, reset to zero. The
test bus marks transparent operations with two descriptor bits, listed
below.

=========== ======== =======================================================
Bit         Op       Meaning
=========== ======== =======================================================
desc.transp any      The data pattern is ``invert ? F : 0``, with F from
                     bg and intra_k and the collar's width
desc.origin read     Origin read: the register loads the macro's read data
                     XOR the read's pattern
desc.origin write    Origin-relative write: the macro stores the register
                     XOR the write's pattern, with every bit below the
                     width enabled
=========== ======== =======================================================

An origin read issued on the test bus in cycle t loads the register at the
end of cycle t + 1 + RL, on the same edge as the collar's read-data
register, so it holds the new value from cycle t + 2 + RL on. An
origin-relative write issued in cycle t' reaches the macro in t' + 1 with
data taken from the register in that cycle, so t' ≥ t + RL + 1 gives the
value of its own address. No path leads from the macro's read data to its
inputs within one cycle. The register holds its value until the next origin
read, also while issue is stopped. A paired operation never carries
desc.origin, so a paired write always takes its own pattern and mask.

Pauses, aborts and the restore sweep
------------------------------------

A PAUSE stops issue as in a session that is not transparent, also between
an origin read and its write, and the collar stays owned. RESUME continues
from the resume point, and the origin register still holds the value of the
interrupted address. A later write of that address keeps its spacing
measured from the origin read.

An ABORT, an ABORT_COLLAR or a watchdog abort taken after the first
operation of a test pass has been issued and before its last operation has
been issued does not release the collar at once. For a message sent in
cycle m (the ABORT of the watchdog included), the interrupted address is
the address of the first operation of the test pass that is not on the
test bus by cycle m + 4. The interrupted element is the element of that
operation, or the pause element ahead of it when a cycle of the pause is
still due in cycle m + 5. From cycle m + 5 on, also when a PAUSE is in
force, the test bus carries the remaining operations of that address with
their spacing and then the restore sweep, with no other idle cycle. When
the first operation not issued is the first of its address, no operation
of that address is issued, the test bus is idle in cycle m + 5 and the
sweep starts in cycle m + 6. It runs over every
address of the collar in the sweep order of the interrupted element, with
the pair's address order, and up when that element is a pause or runs
either way. At each address it issues an origin read with flip fs, then RL
idle cycles, then an origin-relative write with flip 0, so each address
takes RL + 2 cycles and gets back its word a. fs is the flip of the value
the interrupted element leaves in a cell (the flip of its last write, or of
the value it found when it has none) for the addresses up to and including
the interrupted address in sweep order, when that address had an operation
issued, and the flip of the value the element finds for the others. A pause
element finds and leaves the value of the March element before it. Sweep
reads carry pass RESTORE, are not compacted and raise no fail.

The sweep ignores PAUSE, RESUME and a second ABORT or ABORT_COLLAR. Once
its last write is issued, the controller drains the collar and sends the
RESULT with verdict ABORTED and the reason of the first abort, within
(RL + 2)n + 16 cycles of the sweep's first read on the test bus. An abort
taken in a prediction pass, before the first operation of a test pass or
after its last, needs no sweep and ends the collar as in section 8. A test
pass cut off by an abort makes no signature compare and no signature
record, also when the remaining operations of the interrupted address
complete it.

A core reset during a transparent run ends it without a sweep, so the
content of the collar under test is then undefined.

Repair and results
------------------

A transparent session writes no repair register, runs no verify pass and
never replaces a repair table entry. In the cycle own_gnt is seen, the
controller compares ``tbus_rsp.repair`` with the entry of the grant as the
table holds it, applied flag included, and sets held when they are equal
and readback in every case. A collar aborted before own_gnt (rule 7 of
section 12.1) ends without a read-back. A collar without a fused repair therefore holds
its entry with applied clear, as the power-up load left it.
It then starts the first pair. The RESULT of a collar that was granted has
transparent set, BIRA status NONE, error NONE, verdict FAIL when any of its
pairs had a signature mismatch and PASS otherwise, pair_na when a pair was
skipped, and the repair entry of the grant. An ABORTED or DENIED result also
has transparent set.

The hub treats a transparent RESULT as section 12.1 says. A transparent
session with a fault-free memory leaves every word as it was at the grant,
completed or aborted at any cycle, and no functional request to the collar
is granted between own rising and own falling.

In-field runs and the period timer
----------------------------------

RUN_START bit 8 makes the run in-field, and START carries the flag to each
controller of the mask. A controller whose SESSION transparent bit is clear
refuses an in-field START. It admits no collar and sends DONE at once with
session error NOT_TRANSPARENT, so an in-field run never writes over
functional data. A transparent session ignores the flag. The lock and BUSY
rules of RUN_START are unchanged.

The period timer starts in-field runs without software. It counts clk
cycles while PERIOD is not zero and expires every PERIOD × 1,024 cycles. A
write of PERIOD restarts the count from zero, and a PERIOD of zero stops
it. At each expiry the hub starts an in-field run on PERIOD_MASK, as an APB
write of RUN_START with bit 8 set would, when all of the conditions below
hold. It then counts the period in PERIOD_STARTED.

1. PERIOD_MASK is not zero and no controller of it runs.
2. APB holds the lock of every controller of PERIOD_MASK.
3. The power-up load has ended (FUSE_STATUS loaded) and no readback or
   reload runs (FUSE_STATUS busy clear).
4. INT_STATUS bits TRANSP_FAIL, RUN_ERROR and WATCHDOG are clear.

Otherwise the period is skipped, counted in PERIOD_SKIPPED and INT_STATUS
bit PERIOD_SKIP is set. Rule 4 keeps the results and records of a failing
run until software has read them and cleared the interrupt. Both counters
saturate at 2^32 − 1 and are cleared by a core reset only. A RUN_START
write in the cycle of an expiry is executed first.

INT_STATUS bit TRANSP_FAIL is set by every transparent RESULT with verdict
FAIL, in-field or not, and drives error_o.

Signature test
==============

A signature pass reads every word of a memory twice without writing,
compacts the read data in the controller's MISR and compares the signature
with an expected one. It is the only test of a ROM collar. On a RAM or
register file it checks, without changing it, that a table loaded by
software is still intact. A session with no ROM collar in MASK and no
SIGNATURE pair behaves exactly as the rest of this document says.

ROM collars
-----------

A collar entry with port_type ROM (code 3) describes a read-only memory
with one read port, no write port, no bit-write enables and no redundancy
pins. Its depth, width, latency, mux, row_perm, mirror and weight follow the
ranges and rules of section 2, and the spare counts of the build do not
apply to it. Its rom_signature is the signature of its content under the
rules of section 17.2. It is a constant of the build, because the content
is fixed with the netlist. The field is 144 bits wide, the largest M of any
build. Zero is a legal value, because a ROM whose words are all zero has
that signature.

A ROM image is a text file of exactly depth words, one a line in address
order, each as hexadecimal digits with no prefix and no bit set at or above
the collar's width. Blank lines and text from ``//`` to the end of a line
are ignored, so ``$readmemh`` reads the same words. The script
rtl/builds/rom_sig.py computes rom_signature from the image, the depth and
width and the widest collar of the build, with M from
``sno_pkg::misr_width`` and P from the table of section 16.5, by the rule of
section 17.2. It reads the ROM collars of a build from the manifest
rtl/builds/<build>.roms and writes the package ``sno_rom_pkg``
(rtl/sno_rom_pkg.sv), which says it is generated and holds each constant as
<BUILD>_SIG_<NAME>, from every manifest. The configurations of sno_pkg take
their rom_signature from it. make lint fails when that file differs from
what the script makes of the manifests and their images.

cfg_check also applies the rules listed below, and stops elaboration with
the rule number given. Port type codes 5 to 7 are rejected by rule 4.

==== ======================= ==================================================
Rule Name                    Rejected configuration
==== ======================= ==================================================
11   CFG_STRAY_SIGNATURE     A collar that is not ROM has a nonzero
                             rom_signature
12   CFG_WIDE_SIGNATURE      A ROM collar's rom_signature has a bit set at or
                             above M
13   CFG_NO_CHAIN            Every collar is ROM, so the repair chain would
                             have no stage
==== ======================= ==================================================

Rule 11 makes a constant that was left behind when an entry changed its
type show up at elaboration.

A ROM collar uses its ports as listed below.

=================== ===========================================================
Port                Use
=================== ===========================================================
Macro port a        Reads only. we, wdata and bwe are held at zero
Macro port b        Unused, held at zero
Redundancy pins     Held at zero
fn_req a            Reads only. A request with we high is never granted and
                    never reaches the macro
fn_req b            Never granted
chain_i, chain_o    chain_o is chain_i. The chain strobes are ignored
=================== ===========================================================

A functional read on port a is granted as section 9.3 says, and test
ownership works as section 9.1 says. The controller sends a ROM collar
reads only, and the collar applies no write to its macro whatever the test
bus carries. A ROM collar has no repair register, so ``tbus_rsp.repair`` is
zero and a ``repair_we`` pulse is ignored. Its update stage net of section
3.1 does not exist, and chain[i+1] equals chain[i] for a ROM collar i.

Signature pass
--------------

A signature pass is the March sequence ⇑(r); ⇓(r) over the logical
addresses 0 to n − 1, where n is the collar's depth. The macro sees the
addresses 0, 1, ..., n − 1 and then n − 1, n − 2, ..., 0, one read per
cycle. The 2n reads are on the test bus in 2n consecutive cycles, with no
idle cycle at the direction change and no write. The scramble table and
the SESSION scramble bit do not change the addresses, so the signature
depends on the content alone. The up sweep is element 0 and the down sweep
element 1, and the sweep index of a read is its address.

The reads are on port a of a ROM, single-port or 1R1W collar. On a
dual-port collar they are on the pair's main port, which is port b when
main_b is set. No read raises a fail and BIRA takes no input.

The pass uses the MISR of section 16.5, with its width M and its polynomial
table, and the widths of ROM collars count toward M. The MISR is zero
before the first read. Each read, in issue order, takes the state S to S'
by the equation of section 16.5 with no flip pattern, so D is the read data
below the collar's width, zero-extended to M bits. After the last read, S
is the seen signature. For a memory whose word k holds a[k], the seen
signature is therefore the MISR state after the words a[0] to a[n − 1] and
then a[n − 1] to a[0].

When the last read of the pass is on the test bus in cycle t, the seen
signature is compared with the expected one in stage S6+RL of that read
(cycle t + 4 + RL). A mismatch makes the signature record of section 17.5
in stage S7+RL (cycle t + 5 + RL), where a fail of that read would be
recorded. The passes of one collar follow each other with no idle cycle.

From GRANT to RESULT, a collar of n words at RL 2 whose only pass is one
signature pass takes at most 2n + 32 cycles.

Where a pass runs
-----------------

A ROM collar of MASK runs exactly one signature pass against its
rom_signature in every session that admits it, whether normal, transparent,
in-field or power-on. The pair list is not applied to it, so no pair sets
pair_na or interact_na on it.

In a transparent session a pair entry may name SIGNATURE (algorithm 5). On
a collar that is not a ROM the pair runs one signature pass against the
collar's SIG_EXPECT entry when that entry is valid. When the entry is not
valid the pair is not applicable. It is skipped and sets pair_na, so it
never passes without a compare. A SIGNATURE pair writes nothing and is its
own transparent form. It runs no prediction pass and no restore sweep, the
background and zero-mask rules of section 16 do not apply to it, and it
runs in in-field runs and under the period timer as any transparent pair
does. Main port B on a single-port collar makes it not applicable as
section 10.1 says, and on a 1R1W collar main_b has no effect.

SIGNATURE is refused in a session that is not transparent, because it
would read what the destructive pairs left and its record could meet a
verify pass. The refusals are listed below.

============================================== ====================================
Case                                           Outcome
============================================== ====================================
PAIR write naming SIGNATURE with a nonzero bg, ILLEGAL, the entry keeps its value
intra_k or order field
START of a session that is not transparent,    No collar admitted, DONE at once
with a pair below PAIR_COUNT naming SIGNATURE  with session error ILLEGAL_PROGRAM
SIGNATURE pair on a collar whose SIG_EXPECT    Skipped, pair_na set
entry is not valid
SIG_EXPECT write while the controller runs     BUSY (section 17.4)
============================================== ====================================

STATUS bits 23:21 read 4 (SIGNATURE) after every START that is not
transparent and has a pair below PAIR_COUNT naming SIGNATURE, whatever else
the pairs hold. An in-field START of such a session still ends with
NOT_TRANSPARENT, which is checked first (section 16.9).

Registers
---------

SIG_EXPECT holds one entry per collar of the controller, entry k for local
collar k below collars_per_ctrl. Entry k takes the six words at
0x400 + 32·k listed below. An access to an entry at or above
collars_per_ctrl, or to words 6 and 7 of an entry, is DECODE.

====== ====== =================================================================
Word   Bits   Field
====== ====== =================================================================
0 to 4 31:0   Expected signature bits 32w+31:32w in word w
5      0      valid
====== ====== =================================================================

Signature bits at and above M read zero and must be written zero. A write
that sets one of them, or a bit of word 5 other than valid, is ILLEGAL. A
write of a signature word leaves valid as it is, and valid resets to 0. The
signature words are kept behind the RAM wrapper and are not reset, so a
word that has not been written since the core reset reads an undefined
value below M. With at most 16 entries of 144 bits, the table stays under
the 4,096 bits above which the wrapper uses a macro, so it is held in flops
in every build.

SIG_EXPECT is configuration. A write is BUSY from the cycle in which the
controller takes START, the cycle after the hub sends it (section 8), until
the controller sends DONE, also while STOPPED. At the register interface of
section 3.5, a write handed to the registers in cycle r is BUSY when the
controller took START in cycle r or earlier, and executed when it takes
START in cycle r + 1 or later. A write handed over in the cycle before DONE
is on the sideband, or later, is executed. An executed write is used by
every session that starts after it, so no write is both accepted and left
out of a session, and an entry stays as it was at START for the whole
session.

SIG_LAST and SIG_LAST_INFO describe the last signature pass since START that
reached its compare: its seen signature, its local collar, its pair (0 for
a ROM collar), valid, and mismatch, which is set when the seen signature
differed from the expected one. Every compared pass replaces them, matching
or not. After a session of one ROM collar they therefore hold that ROM's
signature, which is how the constant of a known-good part is read. They are
loaded at the compare and cleared by START, and passes of transparent March
pairs never change them.

A mismatching signature pass also loads SIG_INFO, SIG_PRED and SIG_SEEN as
section 16.5 gives for the first mismatching pair since START, with the
expected signature in SIG_PRED and background 0 in SIG_INFO.

Results and records
-------------------

The RESULT of a granted ROM collar has the fields listed below.

============ ==================================================================
Field        Value
============ ==================================================================
verdict      PASS when the seen signature equals rom_signature, FAIL when it
             differs, ABORTED after an abort (section 17.6)
bira         NONE
error        NONE, or the reason of the abort
pair_na      0
interact_na  0
diagnostic   0
held         0
transparent  1 in a transparent session, 0 otherwise
readback     0
ALLOC        The entry of the grant, with no allocation
============ ==================================================================

A ROM collar runs no verify pass, and the hub never writes its repair table
entry from a RESULT. A SIGNATURE pair whose signature differs makes the
collar's verdict FAIL as a mismatching transparent pair does (section
16.8). INT_STATUS TRANSP_FAIL is set by every transparent RESULT with
verdict FAIL, from a ROM collar or a SIGNATURE pair alike. A ROM collar that
fails in a session that is not transparent raises no interrupt.

A mismatch makes exactly one fail record. It has signature set, the local
collar index, the pair index (0 for a ROM collar), background 0, and port 1
when the reads were on port b. Every other field is zero. It counts in
FAIL_COUNT and goes to the FIFO or OVERFLOW_COUNT as any fail does, so the
rule of section 11 holds. A pass that matches makes no record.

Diagnosis, pauses and aborts
----------------------------

A signature pass always runs whole with one read per word. The repeat-read
filter does not repeat its reads, and restart-from-address does not replay
it. Only a ROM collar can meet them, because a transparent session refuses
both.

The signature record of a ROM collar counts toward DIAG_STOP. When it makes
FAIL_COUNT equal to DIAG_STOP, every read of the pass has been issued, so
the controller enters STOPPED after the compare, with the collar owned and
its RESULT not sent. RESUME_POINT then holds pair 0, element 1, repeat 0 and
operation 0, and RESUME_ADDR holds 0. A resume sends the RESULT and the
session goes on with the next collar. A resume written with the restart
enable set acts there as a plain resume and is not a restart. An abort
taken while the collar is STOPPED there ends it with verdict ABORTED and
keeps its signature record, SIG_LAST and SIG_LAST_INFO.

A PAUSE during a signature pass stops issue as section 8 says, and the MISR
keeps its state. RESUME continues from the resume point, so a paused pass
issues exactly the reads of an uninterrupted one and gives the same
signature.

An ABORT, an ABORT_COLLAR or a watchdog ABORT sent in cycle m cuts the pass
off when its last read is not on the test bus by cycle m + 4. A pass that is
cut off makes no compare and no record, and leaves SIG_LAST, SIG_LAST_INFO
and the registers of section 16.5 as they were. The controller drains the
collar and sends the RESULT with verdict ABORTED and the reason of the first
abort taken. No restore sweep runs, because the pass changed no word. When
the last read is on the test bus by cycle m + 4, the compare, its record and
SIG_LAST take place as usual, and the RESULT is ABORTED unless it was
decided before the abort was taken (section 8, rule 4). An abort in the test
pass of a transparent March pair on the same collar still runs its restore
sweep (section 16.7).

A quiesce acknowledge lost during a pass sends PAUSE, and a timeout then
sends ABORT_COLLAR with QUIESCE_TIMEOUT (section 13), which ends the pass as
above.

Repair table and fuses
----------------------

A ROM has no spares. The repair rules of section 12 and of the fuse
controller datasheet (doc/fuse.rst) apply to ROM collars with the
differences listed below, where R is the number of ROM collars of the
build.

1. The repair table entry of a ROM collar keeps every spare FREE and status
   NONE. No RESULT replaces it, and only a reload sets its applied flag, as
   a reload does for every entry.
2. A record copy whose collar field names a ROM collar is bad, as one that
   names a collar at or above N is. A program command owes no record for a
   ROM collar.
3. The repair chain has L = (N − R) × CHAIN_W stages. The load and readback
   streams carry the words of the collars that are not ROM, in the same
   order, and skip the ROM collars.
4. A readback or chain check treats a ROM collar as one whose word matches.
   Its REPAIR_HELD bit is set by every readback whose marker returns,
   cleared when the marker does not return and kept by a failed load or
   reload check, and FUSE_CHAIN never names it. The bit, and with it
   repair_ready_o, therefore follows the power-up load as for a collar
   whose entry is empty.
5. No session writes or reads back the update stage of a ROM collar, so its
   RESULT has readback and held clear and never changes REPAIR_HELD.

Builds with ROM collars
-----------------------

The default build has no ROM collar. The sweep build ``SNO_CFG_ROM``
(rtl/builds/sno_top_rom.f) places ROM collars beside RAM collars on both of
its controllers, and make lint, make elab, make test and make synth run it.
It has 2 controllers of 3 collars, 2 spare rows, 1 spare column, F = 4 and
one repeater stage per link, and M is 144. Its collars are listed below.

========== ====== ===== ======= ===== === ===
Controller Collar Type  Words   Bits  RL  Mux
========== ====== ===== ======= ===== === ===
0          0      ROM   64      8     1   4
0          1      SP    1,536   72    2   4
0          2      ROM   1,536   9     3   8
1          0      ROM   16,384  144   2   16
1          1      DP    1,024   32    3   8
1          2      2P    256     16    1   8
========== ====== ===== ======= ===== === ===

The rom_signature of each ROM collar is the signature of the image that the
testbench loads into its macro model, which is kept with the test inputs.
A wrong constant therefore fails every session that admits the collar.

The reduced build for layout and gate-level simulation (``SNO_CFG_SMALL``)
has a third collar, a ROM of 1,024 words of 32 bits at RL 2 with mux 8, so
synthesis, layout and the gate-level run cover a ROM collar. Its fourth
collar is a CAM, which section 18.10 describes.

CAM match-line test
===================

A CAM collar connects a binary content-addressable memory. Each entry holds
a word and a valid bit, and a search compares a key with every valid entry
at once and raises one match line per entry. The collar tests it with one
built-in algorithm, CAM-ML, at one operation per cycle. A build and a
session with no CAM collar behave exactly as the rest of this document
says.

CAM collars
-----------

A collar entry with port_type CAM (code 4) describes a CAM. Its fields have
the meanings and ranges listed below.

============= ================= ==============================================
Field         Range             Meaning
============= ================= ==============================================
depth         16 to 128         Entries n, any value in the range
width         8 to 144          Word bits w
latency       1 to 3            Search latency SL in clk cycles
mux           MUX_NONE (0)      Does not apply
row_perm      ``perm_none()``   Does not apply; the identity permutation
mirror        MIRROR_NONE (0)   Does not apply
weight        0 to 255          Power weight
rom_signature 0                 Does not apply
============= ================= ==============================================

Entries are addressed by index in physical row order, so a CAM has n rows
and no column positions. ``sno_pkg::cam_entry(n, w, SL, weight)`` makes such
an entry. The spare counts of the build do not apply to a CAM, and the width
of a CAM counts toward M (section 16.5) as every collar's does.

cfg_check applies the rules listed below to a CAM entry, in this order, and
stops elaboration with the rule number given. Port type codes 5 to 7 are
rejected by rule 4. Rules 5, 8 and 9 do not apply to a CAM entry.

==== ======================= ==================================================
Rule Name                    Rejected CAM entry
==== ======================= ==================================================
14   CFG_BAD_CAM_ENTRIES     depth outside 16 to 128
6    CFG_BAD_WIDTH           width outside 8 to 144
7    CFG_BAD_LATENCY         latency 0
15   CFG_CAM_MUX             mux other than MUX_NONE
16   CFG_CAM_SCRAMBLE        row_perm other than ``perm_none()``
17   CFG_CAM_MIRROR          mirror other than MIRROR_NONE
11   CFG_STRAY_SIGNATURE     nonzero rom_signature
==== ======================= ==================================================

Rule 13 counts a CAM collar as a ROM collar, because neither has a repair
register. ``sno_pkg::norepair_collars(CFG)`` gives the collars of a build
without a repair register (ROM and CAM), and every unit takes that mask
from it. ``rom_collars`` and ``cam_collars`` give the two kinds alone.

Macro and functional ports
--------------------------

The CAM macro has a write port and a search port. They are carried by
``sno_cam_req_t`` and ``sno_cam_rsp_t`` on the CAM slot of the collar
(``cam_req_o`` and ``cam_rsp_i`` of sno_top), which are sized by the
package's maxima as the memory structs are. The fields are listed below.

========================= ====================================================
Field                     Meaning
========================= ====================================================
cam_req.we                Write entry ``entry`` in this cycle
cam_req.entry             Entry index, 7 bits
cam_req.word              Word to store, bits at and above w zero
cam_req.valid             Valid bit to store. Writes are whole-entry writes
cam_req.se                Search in this cycle
cam_req.key               Key, bits at and above w zero
cam_rsp.match             Match line e in bit e for e < n, SL cycles after
                          the search
cam_rsp.addr              Lowest matching entry, zero without a hit
cam_rsp.hit               At least one match line is high
cam_rsp.multi             Two or more match lines are high
========================= ====================================================

A search sees every write of an earlier cycle. A write and a search in the
same cycle are allowed and the search sees the old content. The search
outputs are undefined in cycles other than SL cycles after a search.

Each key bit b drives a true search line (key bit) and a complement search
line (its inverse). The lines are laid out interleaved: true 0,
complement 0, true 1, complement 1 and so on. A compare cell storing d
discharges its match line when d is 0 and the true line is high, or when d
is 1 and the complement line is high. The macro model of the testbench and
its fault list use this layout.

A functional client reaches both ports through ``sno_cam_req_t`` on the
CAM slot (``cam_fn_req_i``), with request and grant as section 9.3 says for
a RAM. It gets the grants and the search outputs in ``sno_cam_fn_rsp_t``
(``cam_fn_rsp_o``). The uses are listed below.

===================== ===========================================================
Field                 Use
===================== ===========================================================
cam_fn_req.we         Write request, granted by write_gnt in the same cycle
cam_fn_req.se         Search request, granted by search_gnt in the same cycle
cam_fn_req (rest)     Passed to the macro when granted
cam_fn_rsp.search     The macro's search outputs (``sno_cam_rsp_t``), with no
                      added latency
===================== ===========================================================

Grants stop while a controller owns the collar, and ownership is granted
once the searches in flight have returned, as for reads (section 9.1).

sno_collar_cam serves CAM collars. It takes ``CFG``, its global index
``GIDX`` and the CAM port types of sno_top. Its ports are listed below.

=================== ===== =============== ======================================
Port                Dir   Type            Function
=================== ===== =============== ======================================
clk_i, rst_n_i      in    1               Core clock and reset
fn_req_i            in    cam_fn_req_t    Functional write and search request
fn_rsp_o            out   cam_fn_rsp_t    Grants and search outputs
mem_req_o           out   cam_req_t       Macro write and search port
mem_rsp_i           in    cam_rsp_t       Macro search outputs
tbus_req_i          in    tbus_req_t      Test bus from its controller
tbus_rsp_o          out   tbus_rsp_t      Zero unless this collar answers
=================== ===== =============== ======================================

A CAM collar has no repair register and no chain ports. sno_top connects
chain[i+1] to chain[i] for a CAM collar i, ``tbus_rsp.repair`` is zero and
a ``repair_we`` is dropped.

Test bus
--------

A CAM operation is a test bus operation of port a (``tbus_req.op``) with
the descriptor fields listed below. ``tbus_req.pair`` and the origin bit are
never used on a CAM collar. A paired operation, an origin operation or a
``repair_we`` sent to a CAM collar is a fault of the controller, which the
collar drops and its assertions report.

============ ====================================================================
Field        Meaning
============ ====================================================================
cam_valid    Valid bit of a test write
cam_mode     Expected pattern of a search (``sno_cam_mode_e``): ALL (0), NONE
             (1), LOW (2) for entries 0 to i, HIGH (3) for entries i to n − 1
cam_flip     For a search, invert key bit i
============ ====================================================================

A test write (``en`` and ``we``) stores the word that sno_bg makes of the
descriptor at the collar's width with no mirroring, with valid bit
``cam_valid``, in entry ``addr``. A search (``en`` without ``we``) uses that
word as key, with bit ``addr`` inverted when ``cam_flip`` is set. For a
search, ``addr`` holds the index i of the pattern, or the inverted bit b.
The words CAM-ML uses are made as listed below.

=========================== ====================================================
Word                        Descriptor
=========================== ====================================================
0101… (bit 0 is 0)          bg INTRA, intra_k 1
1010…                       bg INTRA, intra_k 1, invert
all zeros                   bg SOLID
all ones                    bg SOLID, invert
complement C of W           W's descriptor with invert toggled
=========================== ====================================================

Response word
-------------

The collar registers the macro's search outputs in stage S4+SL and drives
them on ``tbus_rsp.rdata`` as read data of latency SL, with ``rvalid`` as
for a read. The response word of a CAM of n entries has the layout listed
below, where A = ``cam_addr_bits(n)`` = ceil(log2 n). Its width
``cam_rsp_width(n)`` = n + A + 2 is at most 137 bits, and the bits above it
are zero.

=============== ============================================================
Bits            Field
=============== ============================================================
n−1:0           Match line e in bit e
n+A−1:n         Lowest matching entry, zero without a hit
n+A             hit
n+A+1           multi-hit
=============== ============================================================

The controller builds the expected word of the same layout in its
expected-data path from ``cam_mode`` and ``addr`` (``sno_pkg::cam_expect``).
The expected lowest entry is the lowest entry of the pattern, hit is set
when the pattern holds an entry and multi-hit when it holds two or more.
The comparator compares the two over ``cmp_width(entry)`` bits at alignment
SL as it compares a read, so the collar adds no logic to its response path.

CAM-ML
------

CAM-ML runs over four background words W in the order 0101…, 1010…, all
zeros and all ones, with C the complement of W and e_b the word with only
bit b set. Its elements are listed below. LOW(−1) and HIGH(n) are issued as
NONE with the index i of their step in ``addr`` (0 in M5, n − 1 in M4 and
M6).

======= ============================================================ =============
Element Operations                                                   Words
======= ============================================================ =============
M1      ⇑ i: w W (valid)                                             all four
M2      s(W) → ALL, i = 0                                            all four
M3      for b = 0 to w − 1: s(W ⊕ e_b) → NONE, addr = b              all four
M4      ⇑ i: w C, s(C) → LOW(i), s(W) → HIGH(i + 1)                  solid only
M5      ⇓ i: w W, s(W) → HIGH(i), s(C) → LOW(i − 1)                  solid only
M6      ⇑ i: w invalid, s(W) → HIGH(i + 1)                           solid only
======= ============================================================ =============

CAM-ML therefore issues (n + w + 1) operations for each alternating word
and (9n + w + 1) for each solid word, 20n + 4w + 4 in all, on consecutive
cycles with no idle cycle at element or word changes. It ends with every
entry invalid. The operations carry element 0 to 5 for M1 to M6, the
operation index within the element (0 to 2), pair 0 to 3 for the word in
the order above, and the word's background code. The entry index is used
directly, so the scramble table and the SESSION scramble bit do not change
it.

A CAM collar of MASK runs CAM-ML exactly once in every normal session that
admits it (normal and power-on runs), whatever March pairs the list holds.
The pair list sets no pair_na or interact_na for it. In a transparent
session, an in-field run or a period of the timer, a CAM collar is not
applicable: it is granted and released, receives no operation and its
RESULT has pair_na set. A session refused at START admits no collar, CAM
collars included (section 17.3 for SIGNATURE in a normal session).

From GRANT to RESULT, a CAM collar of n entries and w bits at SL 2 takes at
most 20n + 4w + 32 cycles.

Fail records and diagnosis
--------------------------

A search whose response word differs from the expected one in any bit below
``cmp_width`` makes exactly one fail record. It has cam set (word 1 bit 29),
row = the search's ``addr`` (the entry i, or the bit b of an M3 search),
col 0, first_bit, last_bit and bit_count over the response word, and the
element, operation, pair and background of the search, with port 0. The
lowest and highest wrong match lines therefore name entries directly, and
bits at and above n show a wrong address, hit or multi-hit. A CAM record
counts in FAIL_COUNT and goes to the FIFO or OVERFLOW_COUNT as any fail
does. BIRA takes no CAM input.

DIAG_STOP counts CAM records. When a record makes FAIL_COUNT equal to
DIAG_STOP, the controller stops after the failing search and the operations
already issued, and RESUME continues with the next operation. RESUME_POINT
holds the pair (word), element, repeat 0 and operation of that operation,
and RESUME_ADDR the index of its step (the entry i of an M1, M4, M5 or M6
step, the bit b of an M3 search, 0 for M2). A resume with the restart enable set
acts as a plain resume. The repeat-read filter does not apply, so every
search is issued once.

Pauses, aborts and the invalidate sweep
---------------------------------------

PAUSE stops issue as section 8 says and keeps the collar owned. RESUME
continues with the next operation.

An ABORT, an ABORT_COLLAR (QUIESCE_TIMEOUT included) or a watchdog ABORT
ends CAM-ML at the next operation. The sequencer then issues the invalidate
sweep: a write with cam_valid 0 to every entry, 0 to n − 1, one per cycle.
The sweep writes carry element 6, operation 0, the pair of the word being
run and the all-zero word (solid background, not inverted), so an entry
holds zero after the sweep. An abort taken before the controller sees
own_gnt runs no sweep, because no test operation has reached the collar.
This covers a GRANT answered at once (section 8, rule 3) and an abort taken
while the controller waits for own_gnt. From the first cycle in which the
controller sees own_gnt, an abort runs the whole sweep, also before the
first operation of CAM-ML. One taken after the last operation runs none,
because CAM-ML has then left every entry invalid.
The sweep ignores PAUSE, RESUME and a second abort, as the restore sweep of
section 16.7 does. The controller drains the collar and sends the RESULT
with verdict ABORTED and the reason of the first abort taken. The sweep adds
at most n + 8 cycles to the error bound of section 13. A functional client
therefore never finds test words as valid entries after a completed or
aborted run.

A core reset in the middle of CAM-ML leaves the content undefined, as it
leaves a RAM's. No sweep runs, and the client must clear its CAM after such
a reset.

Results, repair and fuses
-------------------------

The RESULT of a granted CAM collar has the fields listed below.

============ ==================================================================
Field        Value
============ ==================================================================
verdict      PASS when no search failed, FAIL when one did, ABORTED after an
             abort
bira         NONE
error        NONE, or the reason of the abort
pair_na      1 in a transparent session, in-field run or timer period, else 0
interact_na  0
diagnostic   0
held         0
transparent  1 in a transparent session, 0 otherwise
readback     0
ALLOC        The entry of the grant, with no allocation
============ ==================================================================

A CAM collar runs no verify pass, and the hub never writes its repair table
entry from a RESULT. The repair table, fuse and chain rules for ROM collars
(section 17.7) apply to CAM collars unchanged, with R the number of collars
without a repair register: no chain stage, no fuse record owed, a record
naming a CAM collar is bad, and REPAIR_HELD set only by readbacks.

Errors
------

The CAM cases and their outcomes are listed below.

================================================ ===============================
Condition                                        Outcome
================================================ ===============================
Wrong match line, address, hit or multi-hit in   Collar FAIL, one CAM record per
a search                                         failing search
CAM collar in a transparent session, in-field    Not applicable, pair_na, no
run or timer period                              operation
March pairs in a normal session with a CAM       Not run on the CAM, CAM-ML runs
collar
Abort or watchdog in CAM-ML                      Invalidate sweep, then ABORTED
Core reset in CAM-ML                             Content undefined, no sweep
CAM entry out of its ranges, or with mux,        Elaboration stops in
scramble or mirror set                           cfg_check
================================================ ===============================

Builds with CAM collars
-----------------------

The default build has no CAM collar. The sweep build ``SNO_CFG_CAM``
(rtl/builds/sno_top_cam.f, which defines ``SNO_CAM_PORTS``) places CAM
collars beside RAM and ROM collars, and make lint, make elab, make test and
make synth run it. It has 2
controllers of 3 collars, 2 spare rows, 1 spare column, F = 4 and one
repeater stage per link, and M is 144. Its collars are listed below.

========== ====== ===== ============= ===== ========
Controller Collar Type  Words/entries Bits  RL or SL
========== ====== ===== ============= ===== ========
0          0      CAM   16            8     1
0          1      SP    1,536         72    2
0          2      ROM   64            8     1
1          0      CAM   48            9     3
1          1      CAM   128           144   2
1          2      DP    1,024         32    3
========== ====== ===== ============= ===== ========

The ROM collar takes the test image of the ROM sweep build, and its
constant comes from rtl/builds/sno_top_cam.roms.

The reduced build for layout and gate-level simulation (``SNO_CFG_SMALL``)
has a CAM of 64 entries of 32 bits at SL 2 as its fourth collar
(``cam_entry(64, 32, 2, 2)``), so synthesis, layout and the gate-level run
cover a CAM collar. Its source list syn/sno_top_small.f defines
``SNO_CAM_PORTS`` ahead of the RTL. The CAM is narrower than the widest collar of the build,
so M and the ROM constant of its third collar are those of the build with
three collars.
