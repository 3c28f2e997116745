# Thrips-AER

Thrips-AER is a reliable address-event transport engine for a multi-chip
neuromorphic array. One instance serves one chip quadrant: it carries spike
events from 32 local cores to up to 64 endpoints over a 128-bit router port
with two virtual channels, repairs losses by selective-repeat
retransmission, and delivers the events it receives exactly once, in the bin
of their delivery tick, on an AXI4-Stream port.

```
 event ports x32 ──> ingress ──> multicast ──> assembler ──> send contexts ──> scheduler ──> framer ──> flits out
                     policer     table x2      64 open       retransmit        3-in-4 rule   header, CRC    (VC0 data,
                     knockout    duplicator    packets       buffer, timer     credits       per-VC credits  VC1 control)
                     32:4, FIFOs                             wheel
                                                                 ^ acks                ^ SACK, NAK, tick-close
 AXI4-Stream <── reorder buffer <── receive contexts <── parser <──────────────────────────────── flits in
                 64 bins, blocks    dedup, ack, nak       CRC, checks, VC split
                       ^ release <── tick tracker
 APB4 ──> registers, error log, statistics, interrupt
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, event and packet formats, protocol, registers, errors, reset (the specification) |
| doc/architecture.rst | Microarchitecture: units, memories, budgets |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/verification.rst | Test plan |
| doc/protocol_model.rst | Model check of the link protocol |
| include/thr_regs.h | Register header for software |
| tools/README.rst | The team's synthesis, simulation, equivalence and layout tools, and which step each runs |

## Build and test

The test command is `make test`. The CI script `.ci/run` installs the
Python packages and runs `make lint`, `make elab` and `make test`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make elab` | The synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | Unit and top-level cocotb tests on Verilator, fixed seeds, assertions on |
| `make model` | The Murphi models of the link protocol (outside CI) |

Requirements: Verilator 5.052, slang, Python 3.11 with cocotb 2.1,
cocotbext-axi, cocotbext-apb, SciPy and pytest, and the tools listed in
tools/README.rst.

## Features

Features are listed as built and tested; see the known issues below for
what is not built yet.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |

## Known issues
