# Sinoite-MBIST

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

The features listed below are in this release. The interface specification
(doc/interface.rst) gives every port, register and rule, and
doc/known_issues.rst lists what is specified but not yet built.

| Feature | State |
|---|---|
| IEEE 1149.1 TAP with IDCODE, BYPASS and a tagged ACCESS register, APB4 slave, tagged four-phase clock crossing, per-controller locks | built |
| Packet ring with sequence numbers, CRC-16, resend on timeout or CRC error, malformed-packet drop counters | built |
| Scheduler with power budget, oldest-first admission, quiesce handshake with timeout, pause and resume, abort, run watchdog | built |
| Microcoded March sequencer with MATS+, March C-, March SS and user programs, address generator with scramble tables, backgrounds from physical row and column | built |
| Collars for single-port, 1R1W and dual-port macros with request/grant bypass and repair register | built |
| Comparator with latency-aligned expected data and a 32-entry fail FIFO with exact overflow count | built |
| Redundancy analysis, fuse controller, repair chain load, diagnosis modes | see doc/known_issues.rst |

## Measured results

The figures below are measured by the make target named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| March C-, 16,384 words, RL 2, grant to result | 10n + 32 | not yet measured | make test |
| March SS, 16,384 words, RL 2, grant to result | 22n + 32 | not yet measured | make test |

## Use

`make ci` is the test command. It runs `make lint` (Verilator and slang on
every shipped build), `make elab` (synthesis lint for latches, loops and
undriven or multiply driven nets), `make mutants` once the mutant table has
rows, and `make test` (unit and top-level tests in the simulator). `make
model` runs the Murphi models of the ring and sideband protocols
(doc/models.rst) and is not part of CI. The tools that run each step, and
their versions, are listed in tools/README.rst.

Synthesis and layout also run outside CI. `make synth` synthesizes and times
the full default build. `make pnr` lays out two parts of it, the reduced
build of syn/sno_top_small.sv (1 controller of 2 collars) and the hub alone,
which holds the register file macros, and proves each routed netlist equal to
its RTL. `make gate` runs the synthesized reduced build from X in the
simulator. doc/timing.rst gives the results.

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
