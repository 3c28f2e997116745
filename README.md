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
                     32:4, FIFOs                             wheel, pause,                   tick-close,
                                                             backlog bound                   SKIP, resync
                                                                 ^ acks, RNR            ^ SACK, NAK, RNR, SKIP_ACK, tick-close acks
 AXI4-Stream <── reorder buffer <── receive contexts <── parser <──────────────────────────────── flits in
                 64 bins, blocks    dedup, ack, nak,      CRC, checks, VC split,
                                    SKIP                  pair epoch
                       ^ release <── tick tracker, peer timeout
                               resync unit: per-peer handshake, pair epochs, restarts
 APB4 ──> registers, error log, statistics, error injection, interrupt
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | The specification: ports, event and packet formats, protocol, resync and failure rules, registers, errors, reset |
| doc/architecture.rst | Units, what passes between them, memories, budgets |
| doc/ingress.rst, transmit_front.rst, send.rst, transmit.rst, resync.rst, receive.rst, reorder.rst, memories.rst | One chapter per unit |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/verification.rst | Top-level test plan, results and coverage |
| doc/protocol_model.rst | Model checks of the link protocol and the resync handshake |
| doc/formal.rst | Proofs at small sizes |
| doc/mutants.rst | Deliberate test bugs and the tests that catch them |
| doc/synthesis.rst | Constraints, synthesis results per unit, failing paths and the layout run |
| include/thr_regs.h | Register header for software, generated from the register model by running dv/tests/regs/test_regs.py as a script |
| tools/README.rst | The team's synthesis, simulation, equivalence and layout tools, and which step each runs |

## Build and test

The test command is `make test`. The CI script `.ci/run` installs the
system and Python packages and runs `make lint`, `make elab`,
`make formal`, `make test`, `make test-team` and `make mutants`. With eight
cores or more the team simulator runs beside the Verilator tests and the
mutants.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make elab` | The synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the FIFO and the error log at small sizes |
| `make test` | Unit, receive-path and top-level cocotb tests on Verilator, fixed seeds, assertions on, four workers; the top level runs at full size with a layout-size subset |
| `make test-team` | The same cocotb tests on the team simulator (tools/README.rst), three workers |
| `make mutants` | 30 one-line RTL faults, each on a copy, against the test that must catch it |
| `make coverage` | Line, branch and cover-point coverage of the unit tests, outside CI |
| `make test-long` | Long top-level runs (goodput under loss and backpressure, slow ticks), outside CI |
| `make model` | The Murphi models of the link protocol and the resync handshake, outside CI |
| `make synth` | Full-size and layout-size synthesis at the slow corner, outside CI |
| `make pnr`, `make pnr-route` | Layout-size place and route to global route, then on to detailed route, outside CI |

Requirements: Verilator 5.052, slang, SymbiYosys, Python 3.11 with cocotb
2.1, cocotbext-axi, cocotbext-apb, SciPy, pytest and pytest-xdist, rumur
for `make model`, and the tools listed in tools/README.rst.

## Features

Built and tested at unit level and end to end between two full-size
instances over a network model that delays, drops, corrupts and reorders
per virtual channel:

- 32 event ports with tick stamping, the tick-range and enable checks, and a
  per-core dual token bucket policer (peak rate, sustained rate, maximum
  burst size); drops counted per core and cause, cores flagged.
- 32-to-4 knockout concentrator with rotating priority and a shifter into
  four FIFOs that act as one 64-entry queue; tick markers in line.
- Multicast translation through two ECC-protected table copies, masked with
  the subscriber mask, and a duplicator making two copies per cycle; a table
  entry with an uncorrectable error is treated as empty until rewritten.
- Packet assembler with 64 open packets in a two-port CAM, row staging,
  CRC residue, close on 14 events, 64 cycles, tick marker or eviction.
- Send contexts with sequence assignment, window of 32 with parking,
  cumulative, SACK and NAK acknowledgments; retransmit buffer with SECDED,
  slot directory and deferred free; timer wheel with exponential backoff.
- Receiver-not-ready pause per peer: held packets resent in sequence order
  at the end of the pause, expiries while paused or just after it not
  counted as retries; unsent backlog bounded to one round trip of link time,
  with the excess held at the event ports.
- Stream failure after the retry limit or an uncorrectable memory error:
  slots freed, later events dropped and counted, SKIP re-sent until
  acknowledged, software clear through `STREAM_CLEAR`.
- Scheduler with the three-in-four rule and whole-packet credit checks,
  framer with the piggybacked acknowledgment, zlib CRC-32 and the pair
  epoch of each peer, control generator (SACK, NAK, RNR, TC_ACK, SKIP,
  SKIP_ACK, RS_REQ, RS_ACK, RS_CONF) and the tick-close builder with resend.
- Epoch resync per peer pair with reset ids: three-way handshake, restart of
  the pair on both sides (RESYNC_LOSS logged), software request through
  `RESYNC`, pair state in `PAIR_UP_LO`/`PAIR_UP_HI`.
- Parser with CRC, length, type, field, destination, source and pair-epoch
  checks (control packets included), whole packet drop; receive contexts
  with duplicate filter, SACK coalescing, NAK once per gap, RNR on every
  refusal, SKIP applied only when it moves forward.
- Tick tracker with the newest-tick rule, peer failure after
  `TICK_TIMEOUT` with the error flag on the released tick, and rejoin.
- Event-time reorder buffer, 64 bins of 16-event blocks, reserve admission
  by emit tick, registered AXI4-Stream delivery with empty-tick beats and
  zeroed empty lanes; an uncorrectable link error ends the bin with the
  error flag and a sweep returns its blocks.
- APB4 registers, error log with a specified overflow count, statistics,
  interrupt, error injection into any ECC memory through `ECC_INJECT`, C
  header.
- Link restart on reset (`link_down_o`) with fresh credits on both sides.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Concentrator holdback vs binomial, p = 0.025, 0.035, 0.045, 0.055 | within 10% | within 10% at all four loads (ratios 0.97 to 1.09 when last printed) | `make test` (ingress) |
| Multicast copies per cycle | 2 | 2.000 | `make test` (mcast) |
| Reorder drain with its oldest tick open, events per cycle out / in | 2 | 2.000 / 1.990 | `make test` (reorder) |
| NAK recovery, full size: NAK in to retransmission out, worst of 28 | 32 cycles | 26 cycles | `make test` (top, recovery) |
| NAK recovery across the sequence wrap | 32 cycles | 18 cycles | `make test` (top, corner) |
| Timeout recovery, full size: expiry to retransmission out, worst of 32 | 64 cycles | 32 cycles | `make test` (top, recovery) |
| Goodput, full size, 540-cycle round trip, 1 flit in 1,000 corrupted, 20,000 cycles, delivered into b / a | 1.4 events per cycle | 1.248 / 1.257 | `make test` (top, goodput) |
| Goodput as above over 100,000 cycles, lossy / lossless, measured before the age hold and the last send-side fixes | 1.4 events per cycle | 0.812 / 0.830 and 0.829 / 0.816 | `make test-long` |
| Link use, full size, unicast both ways from every core | saturated | 0.997 flits per cycle | `make test` (top, perf) |
| Setup slack at 2,778 ps, slow corner, full / layout size | 0 ps or more | -120 ps at 61 endpoints / met | `make synth` |
| Layout size, place and route on an earlier netlist (459,516 cells) | every net routed, no violation | global route: +28 ps setup, no violation; detailed route: 2,184 violations | `make pnr`, `make pnr-route` |
| Mutants killed, equivalent or waived | 30 of 30 | see doc/mutants.rst | `make mutants` |
| Resync model (one peer, two resets after boot, loss, duplication, reordering) | no error | 749,128 states, no error | `make model` |
| Proofs: FIFO at depths 4 and 3, error log counts | proved | proved by induction; records bounded at depth 6 | `make formal` |
| Line / branch coverage of the unit tests | 90% | 99.1% / 98.2% | `make coverage` |
| Peer reset mid-tick, one side reset with traffic both ways | no hang, exactly once after the resync | passes (`test_resync_one_side`) | `make test` (top, fail) |
| Team simulator | every folder passes | every folder passes | `make test-team` |

## Known issues

- Goodput misses its target: 1.25 events per cycle into each instance
  against 1.4 at full size over 20,000 cycles (`test_goodput_lossy_short`,
  expected failure). The link is saturated; data packets carry about 8
  events and SACKs take 11% of the link. With 32 streams to one peer a
  packet fills slowly, and it closes at the next tick even when the age
  close is held, so packets stay well short of 14 events. The two
  100,000-cycle runs (`make test-long`, expected failures) were last measured
  before the age hold, at 0.81 to 0.83.
- Full-size synthesis fails at 61 endpoints, worst -120 ps (send side:
  pair rebuild to the context pipeline, pause to change set; receive side:
  the due scan), after three rounds of retiming (`make synth`,
  doc/synthesis.rst). The layout size meets timing.
- The layout-size detailed route ends with 2,184 design-rule violations (228
  shorts), on a netlist from before today's changes. The final netlists were
  not laid out; equivalence of a routed netlist and the gate-level test were
  not run, and no target runs the equivalence check.
- Five of the seven top-level resync tests are expected failures
  (`test_resync_lost_ack`, `test_resync_both_reset`,
  `test_resync_second_reset`, `test_resync_two_resets_half_up`,
  `test_resync_stale_data`): the scoreboard does not yet follow a pair
  through every handshake, and their failures have not been split into
  testbench and design causes. `test_resync_one_side` (a peer reset alone in
  mid-tick with traffic both ways) and `test_resync_lost_conf` pass.
- `test_rob_overload_rnr` and `test_rob_full_retransmissions` are expected
  failures: after an RNR pause a new sequence of a stream can leave before
  lower ones that never left, and data headers were seen inside a pause.
- `test_log_overflow_and_masks` is an expected failure: `irq_o` stays low with
  LOG_OVERFLOW set in both `INT_STATUS` and `INT_ENABLE`; the log contents
  and overflow count match the model.
- `test_tick_close_behind_closes` is an expected failure: at full size the
  first tick-close leaves 291 to 983 cycles after the tick pulse against a
  bound of 267.
- `test_goodput_backpressure` passes without reaching a refusal, so no
  top-level test shows R10 (refusals never counted as retries) under load.
- Double-bit errors are tested at the top level only in the retransmit
  rows; the other memories are tested at unit level.
- The handshake relies on no packet outliving a reset plus configuration;
  a model run that keeps packets across a reset finds stale data accepted.
  Data that overtakes RS_CONF is dropped and waits for its timeout, and
  restarts run one peer at a time.
- During a long RNR pause the held packets keep their slots and can hold
  back every peer; a peer that stops acknowledging without an RNR holds the
  others back once its parked packets reach the backlog bound.
- A context error seen by an operation that takes its word from the
  pipeline is logged but fails nothing, and the SKIP after a context error
  carries the damaged next sequence.
- A lost receive context of an idle stream stays lost until its sender sends
  a SKIP, and the STREAM_SKIP record holds the context, not the skipped
  range.
- After an uncorrectable reorder link error, delivery stops for the 1,024
  cycles of the block sweep.
- `ECC_INJECT` cannot be cancelled, STAT[24] and STAT[25] count one per unit
  per cycle, and a bad multicast entry logs once per event that looks it up.
- Two reports lost in one cycle in the send side count once in the overflow.
- The error log's overflow count wraps when built 3 bits wide or less
  (`make formal`, expected failure); the shipped 8 bits are safe.
- The error-log record proof is bounded at depth 6; the transmit credit
  counters have no proof, and the proved properties are not yet run as
  concurrent SVA on the team simulator.
- `make coverage` (27 minutes, unit tests only, 12 cover points not hit) is
  not in CI, to keep CI under 40 minutes.
- On a 2-core machine `.ci/run` runs its steps one after another and would
  take more than 40 minutes.
- The `duplicates` report still lists many same-shape pairs in rtl/ and
  dv/ (package structs, port lists, the two RAM wrappers); only the repeated
  packet codec was merged.
- `thr_rx_ctx.sv` has about 1,090 lines, over the 600-line guide, and is not
  split.
- Assembler: with copies to 24 streams the eight-row write queue overruns
  (`link_rate_many_streams`, expected failure); eviction is not reached at
  these sizes, because age closes come first; finding age candidates a
  cycle ahead can skip a cycle of age closes.
- While seven tick-closes are owed at the ingress, the event ports are held
  not ready, and the ingress keeps separate round robins for even and odd
  cycles (found by reasoning, no test).
- The counters STAT[17] and STAT[20] are checked only as a sum, STAT[26] as
  a lower bound and STAT[43] as zero without an RNR or restart.
