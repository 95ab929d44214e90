..
   ===========================================================================
   fuse.rst : fuse controller datasheet
   ===========================================================================

==========================
Fuse Controller (sno_fuse)
==========================

.. sectnum::

Design
======

sno_fuse keeps the repair of every collar in an OTP macro and brings it back
at power-up. It sits in the hub between the OTP word port, the repair table
and the repair chain. After the core reset it reads the repair records from
the OTP, checks both copies of each, shifts the result into the collars over
the repair chain, fills the repair table and reads the chain back to confirm
that every collar holds its entry. It keeps one held bit per collar, and
repair_ready_o is the AND of those bits. On FUSE_CTRL commands it appends a
record for every table entry that the OTP does not yet hold (program), reads
the chain back (readback) or shifts the repair table into the collars again
(reload).

ROM and CAM collars have no spares and no chain stage. The unit skips them in
every chain stream and never writes a record for them (section "Collars
without repair").

The unit is built from four parts. sno_fuse_load reads and checks records,
sno_fuse_chain streams, checks and reads back the repair chain,
sno_fuse_prog writes one record with read-back verify, and sno_fuse
sequences them and keeps the held bits. sno_fuse also keeps the spares of
the last good record of each collar in a RAM (behind sno_ram_1r1w) with a
valid flag per collar in flops. The chain is loaded from
that RAM, and programming compares the table against it, so neither needs the
OTP a second time.

Ports
=====

The ports of sno_fuse are listed below. N is the number of collars and A is
``clog2(N)``.

================ ===== =============== ==========================================
Port             Dir   Type            Description
================ ===== =============== ==========================================
clk_i            in    logic           Core clock
rst_n_i          in    logic           Core reset, active low, asynchronous
otp_req_o        out   otp_req_t       OTP word request
otp_rsp_i        in    otp_rsp_t       OTP word response
chain_o          out   logic           Repair chain serial out, to collar 0
chain_i          in    logic           Repair chain return, from the last stage
chain_shift_o    out   logic           Shift every chain stage this cycle
chain_update_o   out   logic           Copy every shift stage to its update stage
chain_capture_o  out   logic           Copy every update stage to its shift stage
table_req_o      out   logic           Repair table read request
table_raddr_o    out   A               Entry to read
table_gnt_i      in    logic           Read taken this cycle
table_rvalid_i   in    logic           Read data valid
table_rdata_i    in    sno_repair_t    Read data
table_we_o       out   logic           Repair table write, only before loaded_o
table_waddr_o    out   A               Entry to write
table_wdata_o    out   sno_repair_t    Write data
applied_set_o    out   N               Set the applied flags of table entries
program_i        in    logic           Program command pulse, taken when idle
readback_i       in    logic           Readback command pulse, taken when idle
reload_i         in    logic           Reload command pulse, taken when idle
error_o          out   sno_err_e       Last error code
busy_o           out   logic           Loading, programming, reading back or
                                       reloading
chain_busy_o     out   logic           Reading back or reloading
loaded_o         out   logic           Power-up load finished
warn_count_o     out   COUNT_W         Bad copies seen, saturating
fuse_event_o     out   logic           Pulse per record ignored (FUSE)
chain_event_o    out   logic           Pulse when a chain check or readback
                                       fails (CHAIN)
chain_first_o    out   7               FUSE_CHAIN first mismatching collar
chain_mismatch_o out   logic           FUSE_CHAIN mismatch
chain_broken_o   out   logic           FUSE_CHAIN broken
held_set_i       in    N               Set held bits, from results with
                                       readback and held
held_clear_i     in    N               Clear held bits, from results with
                                       readback and held clear
held_o           out   N               Held bits (REPAIR_HELD)
================ ===== =============== ==========================================

The OTP port follows the rules of the interface specification. A request is
held until its one-cycle acknowledge, and the next request may start in the
cycle of the acknowledge.

OTP record format
=================

The OTP holds 1,024 words of 32 bits, split into two halves of 128 slots. Copy
A of slot s takes words 4s to 4s+3 and copy B takes words 512+4s to 512+4s+3,
so a local defect in the array cannot reach both copies. A record is written
to both copies of one slot, and slots are filled in ascending order.

The words of one copy are listed below. Words 0 to 2 use the layout of the
REPAIR registers.

====== ======== ===============================================================
Word   Bits     Field
====== ======== ===============================================================
0      13:0     Spare row 0: 11:0 row, 13:12 state (0 FREE, 1 USED, 2 BAD)
0      29:16    Spare row 1
1      13:0     Spare row 2
1      29:16    Spare row 3
2      9:0      Spare column 0: 7:0 IO, 9:8 state
2      25:16    Spare column 1
3      15:0     CRC-16
3      22:16    Collar, global index
3      31:24    Record mark, 0x5A
====== ======== ===============================================================

Bits not listed are zero. The CRC is CRC-16/CCITT (polynomial 0x1021, initial
value 0xFFFF, no reflection, no final XOR) over words 0, 1 and 2 and then bits
31:16 of word 3, each word most significant bit first. Because the CRC sits
last, a whole copy run through the same CRC leaves a remainder of zero, which
is how the loader checks it. The record mark makes a written copy never
blank.

A copy is good when its CRC remainder is zero, its mark is 0x5A, its collar is
below N and not a ROM or CAM collar, no spare has state 3, and every spare beyond
``CFG.spare_rows`` and ``CFG.spare_cols`` is FREE. A copy is blank when all
four words are zero. A slot is blank only when both copies are blank.

Power-up load
=============

The load starts in the first cycle after the core reset. Slots are read from
slot 0 upward, copy A words 0 to 3 and then copy B words 0 to 3, until the
first blank slot or the end of the OTP. Each slot that is not blank ends in
one of the outcomes listed below.

=========================== ======================= ============ ===========
Copies                      Record                  FUSE_WARN    FUSE error
=========================== ======================= ============ ===========
Both good and equal         Used                    \+0          No
Both good, any word differs Ignored                 \+0          Yes
One good, other bad         Good copy used          \+1          No
One good, other blank       Good copy used          \+1          No
Both bad (or bad and blank) Ignored                 \+2          Yes
=========================== ======================= ============ ===========

A used record replaces any earlier record of the same collar. A FUSE error
pulses fuse_event_o, which sets INT_FUSE, and sets the error code to FUSE.
FUSE_WARN counts bad copies and saturates at 2^32−1. Reading goes on after an
ignored record, so a damaged slot never hides the records behind it.

After the chain load each collar with a used record gets the table entry
{status REPAIRABLE, applied, spares of the record}, where applied is set only
when the chain check passed. Other entries keep their reset value (all spares
FREE, status NONE). When the chain check passed, a readback follows, and
the load ends when it does. Loaded then rises whatever the outcome, and the
held bits show which collars hold their entry.

Repair chain load
=================

The chain runs from chain_o through the shift stage of every collar that is
not a ROM or CAM, collar 0 first, and returns on chain_i. With R ROM collars,
C CAM collars and L = (N − R − C) × CHAIN_W it is L flops long. The unit shifts the stream listed
below, one bit per cycle, with chain_o and chain_shift_o both registered.

============ ========= ===================================================================
Segment      Bits      Content
============ ========= ===================================================================
Marker       16        0xA5C3, bit 0 first
Data         L         Collars with a stage, highest first, each CHAIN_W bits, bit 0 first
CRC          16        CRC-16/CCITT of the data bits in shift order, bit 15 first
Data again   L         The same data
============ ========= ===================================================================

The data word of a collar is {applied, columns, rows} of its entry, which is
{1, spares} for a collar with a used record and zero otherwise. Sending the
last collar first leaves collar k holding its own word, least significant bit
at bit 0, when the stream ends.

The bits leaving the chain are checked while the stream goes on. The first L
are the old contents and are skipped. Then the marker must return exactly,
and the returned CRC must equal both the CRC computed over the returned data
and the CRC that was sent. The last checked bit returns with the last shift,
because the second copy of the data is L bits long. chain_update_o pulses once,
two cycles after the last shift, only when every check passed.

A failed check pulses chain_event_o, which sets INT_CHAIN, sets the error
code to CHAIN and sets FUSE_CHAIN broken. The held bits are left as they
were, which after a core reset means all clear. No readback follows. The update stages keep their contents, so every memory runs without
its fused repair, and the table entries show the fused spares with applied
clear. A chain stuck at 0 or 1, a broken link, or a chain one bit longer or
shorter than L always fails the check. Recovery is described in section
"Reload and recovery".

chain_shift_o, chain_update_o and chain_capture_o each drive every stage of
every collar (4,928 flops in the default build), so synthesis must buffer
them as a tree. All three leave the unit from a flop, and at most one of
them is high in a cycle.

Readback
========

A readback shows whether every update stage still holds its repair table
entry. It pulses chain_capture_o, which copies each update stage into its
shift stage, and then shifts the chain L + 16 times. The stream listed below
goes in on chain_o while the captured words come out on chain_i.

============ ========= =================================================
Segment      Bits      Content
============ ========= =================================================
Marker       16        0xA5C3, bit 0 first
Fill         L         Zero
============ ========= =================================================

The first L bits that return are the captured words, highest collar first,
each least significant bit first. They are compared bit by bit with the table
entry of the same collar, status field excluded ({applied, columns, rows}).
The last 16 bits that return must be the marker. A marker that does not
come back whole means the chain is broken, and then no word is trusted.
The results are listed below.

=========================== ============================ =====================
Outcome                     FUSE_CHAIN                   Held bits
=========================== ============================ =====================
Every word matches          0                            All set
Some words differ           Bit 8, lowest such collar    Those clear, others
                            in bits 6:0                  set
Marker does not return      Bit 9                        All clear
=========================== ============================ =====================

A mismatch or a broken chain pulses chain_event_o and sets the error code to
CHAIN. A readback that passes leaves the error code as it is. No update
stage and no redundancy pin changes, because chain_update_o stays low and
the shift stages drive no pin. The shift stages hold the fill afterwards.

The table is read through its fuse port, which yields to the scheduler and
the register reads. Entries are fetched from the highest collar with a stage
down, one ahead of the word being compared, and a shift is issued only once
the entry of the bit it returns has arrived, so a busy table port slows the
readback but never breaks the compare.

Reload and recovery
===================

A reload shifts the repair table into the collars with the stream and check
of the power-up load (marker, data, CRC, data again), taking each collar's
word from its table entry, status field excluded, instead of from the OTP
records. The applied bit of every word is sent set, whatever the table
holds. chain_update_o pulses only when the check passes, and in the same
cycle applied_set_o sets the applied flag of every table entry, so REPAIR
never shows applied clear over spares that drive the pins. A readback
follows. The update writes each collar's own entry, so a collar that
already holds it sees no change on its redundancy pins. A reload whose check
and readback both pass clears a CHAIN error code to NONE, sets every held
bit and so raises repair_ready_o. A failed check changes no update stage and
no table entry, sets FUSE_CHAIN broken and leaves the held bits as they
were, so collars that test runs had restored keep their held bits.

After a CHAIN error the steps below are taken.

1. Read FUSE_CHAIN and REPAIR_HELD. The functional clients of every collar
   whose held bit is clear are kept away from it, because its pins may not
   hold its repair.
2. Write FUSE_CTRL reload (4) while no controller runs, and poll FUSE_STATUS
   busy.
3. When the error code is NONE and repair_ready_o is high, every collar
   holds its entry. A mismatch that stays after a reload points to a faulty
   update stage, and a broken chain that stays points to a faulty link.
   Both can only be worked around by leaving the memories concerned out of
   functional use.

A test run also restores one collar. At each grant the controller writes the
granted entry, with applied set, into the collar's update stage and reads
it back over the test bus. A transparent run writes nothing and only reads
the update stage back at the grant. A RESULT with readback and held set sets
that collar's held bit (held_set_i). A RESULT with readback set and held
clear means that the update stage did not read back equal, and it clears
the held bit (held_clear_i). A RESULT with readback clear comes from a
collar that an abort released before it was read, so its update stage did
not change and the held bit stays as it was.

Programming
===========

A program command scans the table from collar 0 to collar N−1. A record is
owed for a collar that is not a ROM or CAM when its entry has status REPAIRABLE, at least one spare of
the build that is not FREE, and spares that differ from the last good record
of that collar (or no record at all). The applied flag and the status are not
compared. Each owed record goes into the next free slot. The slot number
continues from the first blank slot that the power-up load found.

A record is written word by word, copy A words 0 to 3 and then copy B words 0
to 3. Every word is programmed and then read back. A word that reads back
different is programmed again, at most twice, so a word gets at most three
program requests. The other words of the record are still written, so that
one good copy can still carry it.

The outcomes of a program command are listed below.

=============================== ================ =============================================
Event                           Error code       Then
=============================== ================ =============================================
All owed records verified       NONE             Idle
A word still differs            PROGRAM_VERIFY   Stop. The record is owed again next time
No slot left for an owed record OTP_FULL         Stop. Earlier records of the scan are kept
=============================== ================ =============================================

After PROGRAM_VERIFY the slot counts as used if any of its words reads back
non-zero. A slot that still reads blank in both copies is used again by the
next command, so the loader never meets a blank slot ahead of a record.
Programming assumes that the slots after the first blank slot are blank. A
word that already holds other bits fails its verify unless those bits are a
subset of the record word.

A core reset during programming can leave a partly written record. The next
load reports it as a bad copy or as a FUSE error, and the next program
command writes the record again if no good copy of it survived.

Collars without repair
======================

A ROM or CAM collar has no spares, no repair register and no chain stage, so
its chain input passes straight to its chain output. Every unit takes these
collars from the mask ``sno_pkg::norepair_collars(CFG)``. The differences
listed below apply to every such collar of a build.

=========================== ===================================================
Item                        Rule
=========================== ===================================================
Table entry                 Every spare FREE and status NONE. A RESULT never
                            writes it and never sets its applied flag. Only a
                            reload sets the applied flag
Record copy                 Bad when its collar field names such a collar
Program command             Owes no record for such a collar
Chain streams               Carry no word for such a collar
Readback and chain check    Such a collar counts as one whose word matches
Held bit                    Set by a readback whose marker returns, cleared by
                            one whose marker does not, kept by a failed load
                            or reload check. RESULTs never change it
FUSE_CHAIN                  Never names such a collar
=========================== ===================================================

The held bit of a ROM or CAM collar, and with it repair_ready_o, therefore follows
the power-up load as for a collar whose entry is empty. The stages of the
chain are found at elaboration from the configuration, and each collar's
next lower collar with a stage is a constant table of the build.

Registers
=========

The hub page fields of the unit are listed below.

============= ====== ===================================================================
Register      Access Behaviour
============= ====== ===================================================================
FUSE_CTRL     W      1 programs, 2 reads back, 4 reloads. Rules in the interface
                     specification
FUSE_STATUS   R      3:0 last error code, 4 busy, 5 loaded
FUSE_WARN     R      Bad copies seen since the core reset
FUSE_CHAIN    R      6:0 first mismatching collar, 8 mismatch, 9 broken
REPAIR_HELD   R      Four words, bit i%32 of word i/32 is the held bit of collar i
============= ====== ===================================================================

The error code is NONE after reset, FUSE when the load ignored a record, and
CHAIN when a chain check or a readback failed (CHAIN replaces FUSE). A
program command clears it to NONE when it starts, and a passing reload
clears CHAIN. Busy is set from reset until the load ends and during every
command, so FUSE_STATUS reads 0x10 from reset until the load ends. Loaded rises when the load ends, with or without an error, and
stays set until the next core reset. RUN_START is BUSY until loaded is set
and while a readback or reload runs, so no test writes an update stage while
the chain moves. Readback and reload are BUSY while any controller runs for
the same reason.

Timing
======

One OTP read takes the OTP latency plus one cycle. A slot takes eight reads
and one decision cycle. The chain load takes 2L + 32 shifts, the table fill
N cycles and the readback L + 16 shifts. The measured times of the default
build (64 collars, L = 4,928) with an OTP latency of 4 are listed below.
Command times run from the register response to busy falling.

============================== ======== ====================
Operation                      Cycles   Limit
============================== ======== ====================
Power-up load, blank OTP       14,950   666,000 (2 ms)
Power-up load, 128 slots used  20,157   666,000 (2 ms)
Readback                       4,951
Reload                         14,843
============================== ======== ====================

The CRC of a record advances one word per cycle and the chain CRC one bit per
cycle.

Verification
============

The unit testbench (dv/unit/fuse, top tb_fuse) connects sno_fuse to the real
repair table, the hub registers and a chain of one sno_collar_repair stage per
collar that is not a ROM or CAM, with those collars as plain wires. It runs on
the default build (dv/unit/fuse/fuse.f) and on the builds ``SNO_CFG_ROM``
(fuse_rom.f), ``SNO_CFG_SMALL`` (fuse_small.f) and ``SNO_CFG_CAM``
(fuse_cam.f), which place ROM and CAM collars first, last, side by side and
between RAM collars. The testbench finds these collars from the port types
itself and not from the package mask. Programming is started through FUSE_CTRL, and the results
are read back through FUSE_STATUS, FUSE_WARN and INT_STATUS as well as at the
ports. Its OTP model sets stuck bits per word and can vary its latency. A
reference model in testbench classes encodes records with a bit-serial CRC and
derives the expected table, FUSE_WARN and FUSE errors of each load from the
OTP image. Every load checks every table entry, every update stage, the error code,
the warning count, the event pulses, the interrupt bits, the held bits,
REPAIR_HELD and FUSE_CHAIN. During every load it checks that FUSE_STATUS reads 0x10 at the first
access after reset, that every FUSE_CTRL command and RUN_START are BUSY and
that repair_ready_o is low. The update stages are preset with random values through their test bus
load after each reset, so a refused update shows. The expected readback
result is worked out from the update stages and the table entries, and the
testbench breaks the chain only on its own wiring (a stuck return, a broken
link into one stage) or by forcing an update stage. Every readback checks
that no update stage and no redundancy pin changed, and every reload that
the pins of collars already holding their entry did not change and that the
OTP was not read. repair_ready_o is compared with the AND of the held bits
in every cycle. The tests of the default build are listed below.

======================= =============================================================
Test                    Case
======================= =============================================================
empty                   Blank OTP, eight reads, chain load of zeros
records                 Five collars including 0 and N−1
supersede               A later record of a collar replaces the earlier one
one bad copy            Copy A of one record and copy B of another damaged
both bad                Record ignored, earlier record of the collar kept, FUSE
copies differ           Two good copies that differ, FUSE
copy A blank            Not a blank slot, the records after it are loaded
chain faults            Stuck at 0 and 1, one bit long and short, CHAIN, no update,
                        FUSE_CHAIN broken, no held bit
readback pass           Readback after a good load, every held bit set, time
readback stuck          Return stuck at 0 and at 1, broken, a readback that passes
                        keeps CHAIN, a reload clears it
broken link             Link into collar 20 stuck at 0 during a readback and at 1
                        during a reload and a power-up, then a reload
flipped bit             One flipped bit in collar 37, then flipped bits in collars
                        5, 37 and 50 (collar 5 named first)
reload after failure    Collar 37 forced wrong through the power-up load
                        (mismatch, RUN_START allowed), a reload that cannot fix
                        it, release, a reload with a changed entry
failed reload keeps     A reload with a broken link after a good load keeps every
held                    held bit, and after a mismatch keeps all but collar 37,
                        then a good reload sets them all
reload sets applied     An entry written with applied clear, a reload, every table
                        flag set in the cycle after the update, stages and table
                        equal with applied set
readback rules          BUSY while a controller runs, ILLEGAL values, RUN_START
                        after a failed load
held results            A held result sets its bit and raises repair_ready_o, a
                        lost result clears one bit only, an applied flag set
                        alone
program                 Changed, new, unrepairable and spare-free entries, exact
                        OTP image, no rewrite on a second command, reload
program verify          Stuck word programmed three times, PROGRAM_VERIFY, the
                        record goes to the next slot, a blank failed slot is reused
OTP full                127 slots used, one record fits and the next is OTP_FULL
random damage           200 power-ups with random records, bit flips, blank copies,
                        differing copies and varying OTP latency
load time               Blank and full OTP, printed and checked against 2 ms
======================= =============================================================

The builds with ROM or CAM collars run the tests listed below. Besides the checks of
every load, each load, reload and readback checks the number of bits that
return and that the marker comes back after exactly L shifts. The reference
model rejects every copy that names a ROM or CAM collar. In the table, ROM
stands for both.

======================= =============================================================
Test                    Case
======================= =============================================================
rom load                One record for every collar with a stage, then a blank
                        OTP, ROM held bits set, ROM entries empty
rom records             Copies naming ROM collars beside good copies, in both
                        copies and beside a blank copy, later slots still read
rom chain faults        Stuck at 0 and 1, one bit long and short, ROM held bits
                        clear
rom readback            Flipped bits in the first and last stage named in
                        FUSE_CHAIN, a broken return clearing the ROM held bits,
                        a failed reload keeping them, a reload setting them and
                        the applied flag of the ROM entries
rom results             Held and lost results on ROM collars change nothing,
                        result writes to ROM entries are dropped
rom program             Every entry written, records owed only for collars with a
                        stage, exact OTP image, power-up from it
rom random              40 power-ups with random records over every collar,
                        damage and varying OTP latency
======================= =============================================================

The testbench passes in the simulator with seeds 1 to 3 (fuse_unit_1 to
fuse_unit_3), the last two from a random start state of sno_fuse, on
``SNO_CFG_ROM`` with seeds 1 and 2 (fuse_rom_1, and fuse_rom_2 from a random
start state), on ``SNO_CFG_SMALL`` with seed 1 (fuse_small_1) and on
``SNO_CFG_CAM`` with seeds 1 and 2 (fuse_cam_1, and fuse_cam_2 from a random
start state).
