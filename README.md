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
| `make equiv` | Equivalence of the layout-size synthesized netlist with the RTL, unit by unit and the top with its units as black boxes, outside CI (about 1.5 hours) |
| `make pnr`, `make pnr-route`, `make pnr-reroute`, `make pnr-finish` | Layout-size place and route to global route, then on to detailed route (which fails on any design-rule violation left), or global and detailed route again after a change of routing settings, then the final timing report and the GDS, outside CI |
| `make gate`, `make gate-route` | The layout-size basic test on the synthesized or the routed netlist on the team simulator, outside CI |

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
| Goodput as above over 100,000 cycles, lossless, delivered into b / a | 1.4 events per cycle | 1.318 / 1.321 | `make test-long` |
| Goodput as above over 100,000 cycles, lossy, delivered into b / a | 1.4 events per cycle | 0.826 / 0.924 | the lossy test of `make test-long`, run on its own |
| Link use, full size, unicast both ways from every core | saturated | 0.997 flits per cycle | `make test` (top, perf) |
| Setup slack at 2,778 ps, slow corner, full / layout size | 0 ps or more | -22 ps at 8 endpoints / met (layout size on an earlier merge) | `make synth` |
| Layout size, place and route of an earlier netlist (522,376 cells), 8 um macro halo | every net routed, no violation | global route: +354 ps setup, no violation; detailed route: every net routed, 384 violations | `make pnr`, `make pnr-route` |
| Equivalence of the layout-size netlist with the RTL, nine units and the top | proved | proved, on the netlist of an earlier merge | `make equiv` |
| Gate-level basic test, layout size | passes | not finished (about 100 minutes and 12 GB needed) | `make gate` |
| Mutants killed, equivalent or waived | 30 of 30 | see doc/mutants.rst | `make mutants` |
| Resync model (one peer, two resets after boot, loss, duplication, reordering), and one side reset alone | no error | 771,400 and 114,872 states, no error | `make model` |
| Proofs: FIFO at depths 4 and 3, error log counts | proved | proved by induction; records bounded at depth 6 | `make formal` |
| Line / branch coverage of the unit tests, measured before the last merges | 90% | 99.1% / 98.2% | `make coverage` |
| Peer reset mid-tick, one side reset with traffic both ways | no hang, exactly once after the resync | passes (`test_resync_one_side`), as do the other nine resync tests | `make test` (top, fail) |
| Double-bit error in each of the ten ECC memories under traffic | the specified outcome, no hang | passes in all ten | `make test` (top, ecc) |
| Team simulator | every folder passes | every folder passes | `make test-team` |

## Known issues

- Goodput misses its target of 1.4 events per cycle into each instance at
  full size: 1.248 / 1.257 over 20,000 cycles with loss
  (`test_goodput_lossy_short`, `make test`), 1.318 / 1.321 over 100,000
  cycles without loss and 0.826 / 0.924 with loss (`make test-long`), all
  expected failures. Without refusals the link is saturated and about 30%
  of it is overhead: headers of packets averaging 7.7 events take 17% and
  SACKs 12% (0.7 per data packet, because each of the 32 streams into one
  endpoint sends a packet only every 190 cycles, longer than the
  acknowledgment age, and a data packet carries one stream's
  acknowledgment). With loss, the reorder buffers refuse packets even with
  both delivery ports ready, and the RNR pauses leave the link idle a fifth
  of the time; the cause of those refusals is not found.
- `test_rob_overload_rnr`, `test_rob_full_retransmissions` and
  `test_goodput_backpressure` are expected failures: after an overload the
  receiver keeps refusing and releases about one tick per 6,000 cycles, so
  events still wait at the end. The reading (not probed) is that
  far-ahead events hold the reorder blocks, the receiver stays near its RNR
  threshold and keeps the sender paused. The order failure at the end of a
  pause is fixed. In `test_goodput_backpressure`, STAT[22] of b read 27,181
  against 27,171 events seen by the scoreboard (not investigated).
- The overload pause check cannot see when a packet closed, so a packet
  closed in a pause from events accepted before it, and sent inside the
  pause, is not caught. Packets already queued for the scheduler (up to the
  540-flit backlog) still leave during a pause, as the specification allows.
- Full-size synthesis fails at 8 endpoints, worst -22 ps, all in the tick
  tracker (header tick compared with every peer's ticks, then the peer's
  pending flag), after two retiming attempts on that path; the layout size
  met timing on an earlier merge (`make synth`, doc/synthesis.rst). The
  last change (the timer wheel's error record) was not synthesized. Paths
  close to the period move after unrelated merges.
- Layout-size detailed route does not close: 384 violations with an 8 um
  macro halo, 373 of them at the pin edges of two 128x64 register-file
  macros on the bottom die edge (`make pnr`, `make pnr-route`). That run
  skipped the timing repair after clock tree synthesis (command line only)
  and laid out an earlier netlist; later netlists were not laid out.
  Timing after detailed route, GDS and the routed-netlist equivalence were
  not run.
- Equivalence was proved for the layout-size netlist of an earlier merge
  (`make equiv`, about 1.5 hours, not in CI); the later netlists, the
  full-size netlist and a routed netlist were not checked. Five constant X
  values are checked as free.
- The gate-level test (`make gate`) has not finished on any netlist: it
  needs about 100 minutes and 12 GB, and could not run beside the router.
- `test_tick_close_behind_closes` is an expected failure: at full size the
  first tick-close leaves up to 822 cycles after the tick pulse against a
  bound of 267. Sequence reads come last in the send-context pipeline
  (behind acknowledgments and closes), the assembler closes one packet per
  two cycles, and heavy bursts hold the front back.
- While a peer is reset, the instance that kept its state sends nothing to
  itself until it restarts the pair: in `test_resync_one_side` it failed
  itself by `TICK_TIMEOUT` and dropped 108 of its own events in flagged
  ticks. Packets to a down peer keep their slots and the backlog bound and
  hold back other traffic, and during a long RNR pause the held packets can
  hold back every peer.
- The resync tests accept lost events in ticks delivered with the error
  flag, and the scoreboard relaxes the epoch, release and flag checks for
  800 cycles after a pair comes up. An old packet can still enter a new run
  when its epoch comes round again (both sides reset, two or more resets of
  its sender, or a `RESYNC` write while a confirmation is awaited), as the
  specification allows; there is no test of it. Data that overtakes RS_CONF
  is dropped and waits for its timeout, and restarts run one peer at a time.
- Each memory's double-bit test hits it once, with one seed, wherever the
  next write lands; the free-list case of a reorder link error is tested at
  unit level only. The double-bit tests that fail a stream do not check
  STAT[4] or STAT[38], and the SKIP after a send-context error carries the
  sequence read from the damaged word, unchecked.
- A context error seen by an operation that takes its word from the
  pipeline is logged but fails nothing.
- As specified, a lost receive context of an idle stream stays lost until
  its sender sends a SKIP, and the STREAM_SKIP record holds the context,
  not the skipped range.
- Reorder buffer: delivery stops while the free list is rebuilt after a link
  error (up to 1,024 cycles), and a second cut list waits for the first
  one's sweep, so its blocks can return up to about 2,560 cycles after the
  error, above the 2,048 of the specification. No test cuts two lists in
  one sweep.
- The receive data grant can leave an issue slot empty when the chosen
  scanner group has emptied; the effect on throughput was not measured.
- `ECC_INJECT` cannot be cancelled, STAT[24] and STAT[25] count one per unit
  per cycle, and a bad multicast entry logs once per event that looks it up.
- Two reports lost in one cycle in the send side count once in the overflow.
- The error log's overflow count wraps when built 3 bits wide or less
  (`make formal`, expected failure); the shipped 8 bits are safe.
- The error-log record proof is bounded at depth 6; the transmit credit
  counters have no proof, and the proved properties are not yet run as
  concurrent SVA on the team simulator.
- `make model`: the window and tick-close runs hit their 300-second limit
  on a loaded machine in the last run, so the target failed there; the two
  resync runs passed.
- `make coverage` (27 minutes, unit tests only, 12 cover points not hit) is
  not in CI, to keep CI under 40 minutes, and was not re-run after the last
  merges.
- On a 2-core machine `.ci/run` runs its steps one after another and would
  take more than 40 minutes.
- The `duplicates` report still lists many same-shape pairs in rtl/ and
  dv/ (package structs, port lists, the two RAM wrappers, the memory error
  tests' per-memory checks).
- Assembler: with copies to 24 streams the eight-row write queue overruns
  (`link_rate_many_streams`, expected failure); eviction is not reached at
  these sizes, because age closes come first; finding age candidates a
  cycle ahead can skip a cycle of age closes.
- While seven tick-closes are owed at the ingress, the event ports are held
  not ready, and the ingress keeps separate round robins for even and odd
  cycles (found by reasoning, no test).
- The counters STAT[17] and STAT[20] are checked only as a sum, STAT[26] as
  a lower bound and STAT[43] as zero without an RNR or restart.
