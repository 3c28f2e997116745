# Thrips-AER

Thrips-AER is a reliable address-event transport engine for a multi-chip
neuromorphic array. One instance serves one chip quadrant: it carries spike
events from 32 local cores to up to 64 endpoints over a 128-bit router port
with two virtual channels, repairs losses by selective-repeat
retransmission, and delivers the events it receives exactly once, in the bin
of their delivery tick, on an AXI4-Stream port.

```
 event ports x32 ──> ingress ──> multicast ──> assembler ──> send contexts ──> scheduler ──> framer ──> flits out
                     policer     table x2      64 open       retransmit        3-in-4 rule   header, CRC   VC0 data
                     knockout    duplicator    packets       buffer, timer     credits       control,      VC1 control
                     32:4, FIFOs                             wheel                           tick-close
                                                                 ^ acks                 ^ SACK, NAK, RNR, tick-close acks
 AXI4-Stream <── reorder buffer <── receive contexts <── parser <──────────────────────────────── flits in
                 64 bins, blocks    dedup, ack, nak       CRC, checks, VC split
                       ^ release <── tick tracker
 APB4 ──> registers, error log, statistics, interrupt
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | The specification: ports, event and packet formats, protocol, registers, errors, reset |
| doc/architecture.rst | Units, what passes between them, memories, budgets |
| doc/ingress.rst, transmit_front.rst, send.rst, transmit.rst, receive.rst, reorder.rst, memories.rst | One chapter per unit |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/verification.rst | Top-level test plan and results |
| doc/protocol_model.rst | Model check of the link protocol |
| doc/mutants.rst | Deliberate test bugs and the tests that catch them |
| doc/synthesis.rst | Constraints, synthesis results and failing paths |
| include/thr_regs.h | Register header for software |
| tools/README.rst | The team's synthesis, simulation, equivalence and layout tools, and which step each runs |

## Build and test

The test command is `make test`. The CI script `.ci/run` installs the
system and Python packages and runs `make lint`, `make elab`,
`make formal`, `make test`, `make test-team` and `make mutants`. With eight cores or more the team
simulator runs beside the Verilator tests and the mutants.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make elab` | The synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | Unit, receive-path and top-level cocotb tests on Verilator, fixed seeds, assertions on, four workers |
| `make mutants` | 30 one-line RTL faults, each on a copy, against the test that must catch it |
| `make test-long` | Long top-level runs (goodput under loss, slow ticks), outside CI |
| `make test-team` | The same cocotb tests on the team simulator (tools/README.rst), three workers |
| `make model` | The Murphi models of the link protocol, outside CI |
| `make synth` | Full-size and layout-size synthesis at the slow corner, outside CI |
| `make pnr` | Layout-size place and route to global route, outside CI |

Requirements: Verilator 5.052, slang, Python 3.11 with cocotb 2.1,
cocotbext-axi, cocotbext-apb, SciPy, pytest and pytest-xdist, rumur for
`make model`, and the tools listed in tools/README.rst.

## Features

Built and tested at unit level and, where the top-level tests say so, end to
end between two instances over a lossless network model:

- 32 event ports with tick stamping, the tick-range and enable checks, and a
  per-core dual token bucket policer (peak rate, sustained rate, maximum
  burst size); drops counted per core and cause, cores flagged.
- 32-to-4 knockout concentrator with rotating priority and a shifter into
  four FIFOs that act as one 64-entry queue; tick markers in line.
- Multicast translation through two ECC-protected table copies, masked with
  the subscriber mask, and a duplicator making two copies per cycle.
- Packet assembler with 64 open packets in a two-port CAM, row staging,
  CRC residue, close on 14 events, 64 cycles, tick marker or eviction.
- Send contexts with sequence assignment, window of 32 with parking,
  cumulative, SACK and NAK acknowledgments; retransmit buffer with SECDED,
  slot directory and deferred free of a slot acknowledged while queued;
  timer wheel with exponential backoff.
- Scheduler with the three-in-four rule and whole-packet credit checks,
  framer with the piggybacked acknowledgment and zlib CRC-32, control
  generator (SACK, NAK, RNR, TC_ACK) and the tick-close builder with resend.
- Parser with CRC, length, type, field, destination and source checks, whole
  packet drop; receive contexts with duplicate filter, SACK coalescing,
  NAK once per gap, RNR; tick tracker with the newest-tick rule.
- Event-time reorder buffer, 64 bins of 16-event blocks, reserve admission
  by emit tick, AXI4-Stream delivery with empty-tick beats.
- APB4 registers, error log, statistics, interrupt, C header.
- Link restart on reset (`link_down_o`) with fresh credits on both sides.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Concentrator holdback vs binomial, p = 0.025, 0.035, 0.045, 0.055 | within 10% | ratio 0.979, 0.969, 1.041, 1.086 | `make test` (ingress) |
| Multicast copies per cycle | 2 | 2.000 | `make test` (mcast) |
| Assembler copies per cycle, two / six / 24 streams, rows every other cycle | 1.75 | 1.779 / 1.766 / 1.190 | `make test` (assembler) |
| Transmit link use with data waiting, unit | 1 flit per cycle | 597 flits in 597 cycles | `make test` (tx) |
| Reorder buffer events per cycle in / out | 2 | 2.000 / 1.984 | `make test` (reorder) |
| NAK recovery, two instances: NAK in to retransmission out, worst of 28 | 32 cycles | 27 cycles | `make test` (top, recovery) |
| Timeout recovery, two instances: expiry to retransmission out, worst of 8 | 64 cycles | 31 cycles | `make test` (top, recovery) |
| Two instances, unicast both ways from every core: link flits / events accepted per cycle | 1 / 1.75 | 0.972 / 1.743 | `make test` (top, perf) |
| Two instances, multicast to both from every core: link flits per cycle | saturated (0.9 or more) | 0.975 | `make test` (top, perf) |
| Goodput, 540-cycle round trip, 1 flit in 1,000 corrupted, delivered at a / b | 1.4 events per cycle | 0.333 / 0.401, then no drain | `make test-long` |
| Setup slack at 2,778 ps, full / layout size, slow corner | 0 ps or more | -0.2 ps (4 endpoints) / -30 ps (10 endpoints) | `make synth` |
| Mutants killed, equivalent or waived | 30 of 30 | see doc/mutants.rst | `make mutants` |
| Protocol model states, window / tick-close / pipelines | no error | 1,448,744 / 3,707,844 / 269,331, no error | `make model` |

## Known issues

- Not built: epoch resync with reset ids, stream failure after the retry
  limit with stream-skip, RNR pauses on the send side, tick timeout and
  peer failure. Their rules are in the specification. Until resync is
  built, the peers of a reset instance must be reset or reconfigured with
  it, and an RNR is sent but not obeyed.
- Timing is not met at 2,778 ps in synthesis after two rounds of
  retiming: worst -0.2 ps at full size (assembler close decision) and
  -30 ps at layout size (control header driven to `link_tx_flit_o` without
  a register), measured by `make synth` (doc/synthesis.rst).
- Place and route, equivalence of the routed netlist and the gate-level
  test have not been run on the current RTL. The layout-size build is
  about 459,000 cells, far over the 40,000 cells that are laid out whole,
  so the release layout must go unit by unit or at reduced sizes; which
  one is not decided yet.
- Goodput under loss misses its target by far: over 100,000 cycles with a
  540-cycle round trip and corruption, 0.333 and 0.401 events per cycle
  were delivered against 1.4, and afterwards the offers did not drain
  within 50,000 cycles (`test_goodput_lossy`, `make test-long`). The same
  collapse happens without corruption. The sender queues more packets than
  the link carries, tick-closes list that backlog, the peer's releases fall
  behind until its reorder buffer refuses later-tick packets, and refused
  packets are recovered only by a timer that keeps doubling, because RNR
  pauses are not built and a refusal counts as a retry. The fixes are to
  build the RNR pause with a timer restart at its end, to keep refusals
  out of the backoff, and to bound the unsent backlog per peer.
- `STAT[0]` (events accepted) was seen to read up to 69 below the events
  accepted at the ports under heavy offers, although every event was
  delivered (top-level recovery tests, early version; no test covers it).
- Assembler: with copies of each event to 24 streams the eight-row write
  queue overruns and 1.19 copies per cycle reach the packets
  (`link_rate_many_streams`, expected failure).
- Multicast to two endpoints from every core carries 1.39 copies per cycle,
  because with 16 streams open packets close by age (64 cycles) before
  they are full; the link is saturated (`test_r1_multicast_full_rate`).
- The tick-close after a tick pulse can wait behind a burst of closes:
  worst 187 cycles against a stated bound of 141
  (`test_tick_close_behind_closes`, expected failure).
- The retransmit-buffer write port takes a row only in write cycles; also
  writing in idle read cycles was tried and broke a send-context test, so
  it was not kept.
- Reorder buffer: if senders ignore RNR and offer more than it drains, it
  fills with later ticks admitted from the reserve and stops
  (`overload_without_rnr`, expected failure); RNR pauses are not built on
  the send side. An uncorrectable error in its link memory is logged but
  not repaired.
- Assembler eviction (a new stream with 64 packets open) is not reached at
  these sizes, because the oldest packet always closes by age first.
- The packet codec of the tests is written twice (top-level and
  receive-path models) and is to be merged.
- The ECC error paths of the send side are not tested, because error
  injection is tied to zero there.
- Control packets with a stale epoch are not yet dropped by the parser, as
  the specification now requires.
- The unit testbenches now start their clocks low, so that the team
  simulator sees no clock edge before reset; `make test-team` passed in 3
  of 13 test folders before that change and has not been re-run since
  (tools/README.rst). The transmit and top-level testbenches still need
  changes for it.
- While seven tick-closes are owed at the ingress (a backlog of about
  seven ticks), the event ports are held not ready.
- The ingress keeps separate round robins for even and odd cycles, so under
  overload the two groups of ports share the queue about equally whatever
  their sizes (found by reasoning, no test).
- The concentrator holdback at p = 0.055 is within 1% to 2% of its limit.
- Full-size builds take several minutes, so the first `make test` on a new
  machine is slower than later ones.
