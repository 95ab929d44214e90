# Sinoite-MBIST 1.3

Sinoite-MBIST is a memory built-in self-test and repair subsystem for the
SRAMs of a chip. A hub takes register accesses from a JTAG TAP or an APB4
slave and reaches up to 8 March controllers over a CRC-protected packet
ring. Each controller tests the memories of its cluster through collars at
one memory operation per cycle, with physically correct backgrounds and
fail capture into a FIFO.

## Block diagram

```
   JTAG (tck)   APB4 (clk)                             OTP word port
       │            │                                        │
  ┌────┴────────────┴────────────────────────────────────────┴───────┐
  │ sno_hub   access: TAP, APB, tagged CDC, arbiter, locks           │
  │           hub registers   scheduler (budget, quiesce)   repair   │
  │           ring master                                   table    │
  └────┬───────────────────────────┬───────────────────────────────┬─┘
       │ ring (16-bit flits, CRC)   │ sideband per controller        │ quiesce
       ▼                            ▼                                ▼ req/ack
  ┌──────────────┐  ring  ┌──────────────┐        ┌──────────────────────────┐
  │ sno_ctrl 0   │ ─────► │ sno_ctrl 1   │ ─ ... ─│ functional clients        │
  │ node, regs   │        │              │        └────────────┬─────────────┘
  │ seq, addr    │        │              │                     │ fn port
  │ cmp, FIFO    │        │              │        ┌────────────┴─────────────┐
  └──────┬───────┘        └──────────────┘        │ sno_collar (per memory)  │
         │ test bus (descriptors) / read data ──► │ mux, bg expander, repair │
         └──────────────────────────────────────► └────────────┬─────────────┘
                                                               │ macro port
                                                           SRAM macro
```

## Features

Release 1.3 contains every feature of the interface specification
(doc/interface.rst), which gives every port, register and rule. It adds the
CAM match-line test (section 18: CAM collars, the CAM-ML algorithm and the
invalidate sweep) to release 1.2, which brought the ROM and register-file
signature test (section 17) to release 1.1 with its transparent March and
in-field runs (section 16) and the features of release 1.0. ROM and CAM
collars are placed in the sweep builds `SNO_CFG_ROM` and `SNO_CFG_CAM` and in
the reduced build, and the default build keeps its 64 SRAM collars. The
macro and functional ports of sno_top are numbered by slot within each
macro kind, so a RAM or ROM collar carries no CAM pin and a CAM collar no
RAM pin. The CAM port group exists only in builds whose file list defines
`SNO_CAM_PORTS` (rtl/builds/sno_top_cam.f, syn/sno_top_small.f), and
elaboration stops when the macro and the configuration disagree. The known
weaknesses and the tests that make coverage leaves out are listed in
doc/known_issues.rst.

| Feature | Where |
|---|---|
| IEEE 1149.1 TAP with IDCODE, BYPASS and a tagged ACCESS register, APB4 slave, tagged four-phase clock crossing, per-controller locks with JTAG force-release | sno_access |
| Packet ring of up to 8 nodes: sequence numbers, retry bit, CRC-16, resend on timeout or CRC error, node response cache, malformed-packet drop counters, one receiver shared by master and nodes | sno_net |
| Microcoded March sequencer: MATS+, March C-, March SS, the bit-write-enable test (BWE) and user programs of 16 elements, repeat counts, pauses, port interaction, one operation per cycle | sno_seq |
| Address generator: up, down, row-fast, column-fast, any row count, per-collar row permutation, mux 4 to 16, mirrored halves | sno_addr |
| Backgrounds from physical row and column: solid, checkerboard, inverse, row and column stripes, intra-word patterns, write masks | sno_bg |
| Collars for single-port, 1R1W and dual-port macros, request/grant bypass, masked test writes, repair register with capture and read-back | sno_collar |
| Comparator aligned to read latency, 32-entry fail FIFO with exact overflow count, stop-on-nth-fail, restart-from-address with BIRA input bounded to each fail once, repeat-read filter | sno_cmp, sno_ctrl |
| On-the-fly redundancy analysis with verify passes, and the repair entry written and read back at every grant | sno_bira, sno_ctrl |
| Fuse controller: duplicated CRC-checked OTP records, append programming with verify, repair chain load with marker and CRC, readback, reload, per-collar REPAIR_HELD and repair_ready_o | sno_fuse |
| Scheduler: power budget, oldest-first admission, quiesce handshake with timeout, pause and resume, abort, watchdog, power-on run | sno_sched |
| Transparent March: prediction and test passes of MATS+, March C-, March SS and user programs that meet rules T1 to T6, flips relative to the content found, read-latency spacing, MISR signatures, restore sweep after an abort | sno_seq, sno_collar, sno_cmp, sno_ctrl |
| In-field runs: RUN_START in-field bit, period timer with start and skip rules, interrupts for transparent fails and skipped periods | sno_sched, sno_hub, sno_ctrl |
| Signature test: ROM collars with a build constant computed by rtl/builds/rom_sig.py, one signature pass ⇑(r); ⇓(r) per ROM in every session, SIGNATURE pairs against the per-collar SIG_EXPECT table in transparent and in-field runs, SIG_LAST, a repair chain that passes ROM collars by | sno_collar, sno_seq, sno_cmp, sno_ctrl, sno_fuse |
| CAM match-line test: CAM collars of 16 to 128 entries, 8 to 144 bits and search latency 1 to 3 with functional writes and searches through the bypass, CAM-ML (20n + 4w + 4 operations over alternating and solid words) once per CAM in every normal session, the raw match lines, address, hit and multi-hit compared as read data, CAM fail records, DIAG_STOP and RESUME, an invalidate sweep after every abort, not applicable in transparent and in-field runs | sno_collar_cam, sno_seq_cam, sno_cmp, sno_ctrl, sno_fuse |

## Measured results

The figures below are measured by the make target named in each row. The
targets are the customer's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| March C-, 16,384 words, RL 2, grant to result | 10n + 32 | 10n + 24, no idle cycle | make test (top_cycles_16k) |
| March SS, 16,384 words, RL 2, grant to result | 22n + 32 | 22n + 24, no idle cycle | make test (top_cycles_16k) |
| Transparent MATS+, March C- and March SS, 16,384 words, RL 2, grant to result | 12n + 32, 22n + 32, 38n + 32 | 12n + 19, 22n + 19, 38n + 19, no idle cycle beyond the spacing rule | make test (top_transparent_cycles_16k, top_transparent_cycles_16k_ss) |
| Signature pass, 16,384-word ROM, RL 2, grant to result | 2n + 32, no idle cycle at the direction change | 2n + 18 (32,786 cycles), 2n reads in 2n cycles | make test (top_rom_cycles_16k) |
| ROM fault detection, 1,000 faults drawn before the run over the ROM classes, aliasing counted as a miss | at least 99% | 100.00% (1,000 of 1,000), none aliased | make test (rom_fault_detection) |
| Content check, 1,000 corruptions of one word of a loaded table | every one FAIL, PASS with none | 1,000 of 1,000 FAIL, PASS with none | make test (rom_content_check) |
| CAM-ML, 128 × 144 CAM, SL 2, grant to result | 20n + 4w + 32 (3,168 cycles), no idle cycle at element or background changes | 20n + 4w + 22 (3,158 cycles), 3,140 operations on consecutive cycles | make test (top_cam_cycles) |
| CAM fault detection, 1,000 faults drawn before the run over the CAM classes, entry faults credited only when a record names an entry of the fault | at least 99% | 100.00% (1,000 of 1,000) | make test (cam_fault_detection) |
| Invalidate sweep after an abort inside CAM-ML | at most n + 8 cycles | 53 cycles for 48 entries, 133 for 128, every entry written invalid once | make test (top_cam_abort, _abort_collar, _watchdog, _quiesce_timeout) |
| Release after an abort in a transparent test pass | RESULT within (RL + 2)n + 16 of the restore sweep's first read | (RL + 2)n + 6 in every aborted run | make test (top_transparent_abort_run, _watchdog, _quiesce, _sweep, _pairs) |
| Content after transparent runs, completed or aborted | every word as at the grant | unchanged in every run of every port type, RL 1 to 3, widths 8 to 144 | make test (top_transparent_*, top_transp_*) |
| Fault detection, 4,000 faults drawn before the run, credited classes, sessions of algorithm and background pairs (not transparent) | at least 99% | 100.00% (8,595 of 8,595 trials); 97.95% with one background per trial | make test (fault_detection) |
| Neighbor bridges, March C- solid and checkerboard, scramble on / off | report | 100% / 99.50%; plain checkerboard test 100% / 70.75% | make test (fault_detection) |
| Fault detection in transparent sessions, 4,000 faults drawn before the run, random content, classes credited per transparent built-in, MISR aliasing counted as a miss | at least 99% | 100.00% (7,394 of 7,394 credited faults), none aliased | make test (fault_detection_transp_1 to _8) |
| Neighbor bridges in transparent sessions, scramble on / off | report | 100% / 100% (400 of 400 each) | make test (fault_detection_transp_1 to _8) |
| BIRA against an exhaustive allocator, 3,450 maps over every spare count | at least 98% of repairable maps, no unrepairable map called repairable | 100% (1,995 of 1,995), none | make test (bira_unit) |
| Robustness, 1 packet in 500 corrupted and fuse-copy damage | correct result or reported error within 2 ms (666,000 cycles) | every session correct or reported, worst 15,115 cycles (88 sessions) | make test (top_robustness_1, top_robustness_2) |
| Power-up fuse load with readback, default build | within 2 ms | 14,950 to 20,157 cycles | make test (fuse_unit_1) |
| Core clock, slow corner, full build, ROM, CAM, edge (4 spare rows, 2 spare columns, F = 16) and max sweep builds | 3.0 ns | +423 ps, +504 ps, +617 ps, +377 ps and +211 ps slack (362,525, 86,072, 85,272, 114,578 and 794,323 cells), no untimed port or register | make synth |
| Layout, reduced build with its ROM and CAM collars and hub, WC and BC | no negative slack, no DRC, every net routed, a minimum and maximum delay on every port | clean at both corners, worst setup +941.4 ps, worst hold +16.4 ps, every net routed, no DRC violation, no port without delays and no unconstrained endpoint, routed netlists proved equal to the RTL | make pnr |
| Gate-level session of the reduced build from X, ROM and CAM collars included | every control output known after reset, session correct | clean | make gate |
| Line and branch coverage, the 64 tests not marked nocov | 90% each | 91.7% lines, 94.6% branches | make coverage |
| Cover points of the verification plan, transparent runs, the period timer, signature passes and CAM-ML included (same run) | every bin hit or excluded | 292 of 296 hit, 4 excluded, none missed | make coverage |
| make ci on a clean clone | 30 minutes on two cores (aim), 60 minutes and 110 CPU minutes (limit) | 128 minutes and 255 CPU minutes on two cores, so the limit and the aim are missed (doc/known_issues.rst); 50 minutes on eight cores | .ci/run |
| Formal proofs, 39 tasks | every task proved | 39 of 39 | make formal |
| Planted faults, 57 rows (three removed when their lines were replaced) | each killed, proved equivalent or waived, at most two waived | 47 killed, 8 equivalent, 2 waived | make mutants |

## Use

`make ci` is the test command. It runs `make lint` (Verilator and slang on
every shipped build, the configuration cases that cfg_check must reject,
and the ROM signature constants against their images), `make elab`
(synthesis lint for latches, loops and undriven or multiply driven nets),
`make formal` (SymbiYosys proofs, doc/formal.rst), the OpenOCD test of the
TAP (`make access-openocd`), `make coverage` (the tests of dv/tests.list
not marked nocov, under Verilator with line, branch and cover-point
counting), `make test-rest` (the tests marked nocov, in the simulator) and
`make mutants` (the planted faults of dv/mutants/mutants.tsv, whose
baselines come from the two test runs). Each test of the list runs once.
The top-level tests are classes selected by `+test`, so each testbench is
built once per build configuration. `make test` runs the whole list in the
simulator and is not part of CI.

The stage times of .ci/run on a clean clone with an empty HOME are listed
below for the present tree, confined to two cores (taskset) and on all
eight cores of the same machine, each with nothing else running, and for
release 1.3 on two cores. CPU is user plus system time, as .ci/run prints
it. Both runs of the present tree passed all 232 tests. They ran on a day
when the machine was slower: make lint and make formal, whose inputs
differ from those of the trees measured before by one RTL comment, took
117 s and 502 s on two cores against 86 s and 310 s there. Those trees
took 4,415 s in all on two cores and 1,205 s on eight. The verification plan is
doc/verification_plan.rst.

| Stage | Two cores, wall | Two cores, CPU | Eight cores, wall | Eight cores, CPU | Release 1.3, two cores, wall | Release 1.3, two cores, CPU |
|---|---|---|---|---|---|---|
| make lint | 117 s | 220 s | 92 s | 263 s | 92 s | 171 s |
| make elab | 7 s | 12 s | 4 s | 12 s | 4 s | 6 s |
| make formal | 502 s | 962 s | 179 s | 1,008 s | 292 s | 561 s |
| make access-openocd | 1 s | 0 s | 1 s | 0 s | 1 s | 0 s |
| make coverage | 2,639 s | 5,250 s | 1,241 s | 6,644 s | 1,551 s | 3,085 s |
| make test-rest | 3,989 s | 7,975 s | 1,305 s | 10,324 s | 1,963 s | 3,924 s |
| make mutants | 425 s | 850 s | 171 s | 1,296 s | 193 s | 384 s |
| .ci/run in all, package install included | 7,688 s (128 minutes) | 15,275 s (255 minutes) | 3,001 s (50 minutes) | 19,552 s (326 minutes) | 4,100 s (68 minutes) | 8,135 s (136 minutes) |

`make model` runs the Murphi models of the ring and sideband protocols
(doc/models.rst) and is not part of CI. The tools that run each step, and
their versions, are listed in tools/README.rst.

Synthesis and layout also run outside CI. `make synth` synthesizes and times
the full default build and the ROM, CAM, edge and max sweep builds, fails on
negative slack and on an untimed port or register, and prints the cells of
each unit of the default build from a second run that keeps its modules.
`make pnr` lays out two parts of the design, the reduced build of
syn/sno_top_small.sv (1 controller of 4 collars, one of them a ROM and one a
CAM, configuration SNO_CFG_SMALL) and the hub of the default build alone,
which holds the register file macros. It fails on a port without delays or
an unconstrained endpoint after layout, and proves each routed netlist
equal to its RTL. `make gate` runs a top-level
session with checks at the ports only on the RTL of the reduced build and
then on its synthesized netlist from X. doc/timing.rst gives the results.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with .f file lists for each build, and the simulation model of the register file macro in rtl/models/ |
| include/ | Register header for software |
| dv/ | Testbenches, unit tests, test cases and the mutant table |
| doc/ | Specification, design review, protocol models, known issues |
| model/ | Murphi models |
| syn/ | Timing constraints, the reduced build and the layout settings |
| tools/ | Make include and notes for the team's synthesis, layout, simulation and equivalence tools |
