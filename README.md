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
`make formal`, `make test`, `make coverage-report`, `make test-team` and
`make mutants`. With eight cores or more `make test` starts first, because
its full-size build is the longest step, and lint, elaboration and the
proofs run beside it; the team simulator (two workers) and the mutants (two
at a time) follow beside the rest of it. With fewer cores the steps run one
after another and the team simulator runs only the unit directories and
the two layout-size top-level tests (`TEAM_SUBSET` in the Makefile), not
the full-size top level.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make elab` | The synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the FIFO, the error log and the transmit credit counters at small sizes |
| `make test` | Unit, receive-path and top-level cocotb tests on Verilator, fixed seeds, assertions on, four workers, built with line, branch and cover-point coverage; the top level runs at full size with a layout-size subset |
| `make coverage-report` | The coverage report of the last `make test`: fails below 90% of lines or of branches, on an RTL file without data, or when that run failed or did not finish |
| `make coverage` | `make test`, then `make coverage-report` |
| `make test-team` | The same cocotb tests on the team simulator (tools/README.rst), three workers; `TEAM_TESTS` names a subset |
| `make mutants` | 30 one-line RTL faults, each on a copy, against the test that must catch it or the proof that shows it equivalent (`MUTANT_JOBS`, four at a time) |
| `make test-long` | Long top-level runs (goodput under loss and backpressure, slow ticks), outside CI |
| `make model` | The Murphi models of the link protocol and the resync handshake, outside CI |
| `make synth` | Full-size and layout-size synthesis at the slow corner, outside CI |
| `make equiv` | Equivalence of the layout-size synthesized netlist with the RTL, unit by unit and the top with its units as black boxes, outside CI (about 1.5 hours) |
| `make pnr`, `make pnr-route`, `make pnr-reroute`, `make pnr-finish` | Layout-size place and route to global route, then on to detailed route (which fails on any design-rule violation left), or global and detailed route again after a change of routing settings, then the final timing report and the GDS, outside CI |
| `make gate`, `make gate-route` | The layout-size basic test on the synthesized or the routed netlist on the team simulator, outside CI |

Requirements: Verilator 5.052 with `verilator_coverage`, slang, SymbiYosys,
Yosys 0.69 with its slang plugin for the mutant proofs, Python 3.11 with
cocotb 2.1, cocotbext-axi, cocotbext-apb, SciPy, pytest and pytest-xdist,
rumur for `make model`, and the tools listed in tools/README.rst.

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
  CRC residue, close on 14 events, a tick marker, eviction, or 64 cycles
  of age once the link can take the packet (endpoint not paused, stream
  inside its window, sendable new data below `LOW_MARK`); one close per
  cycle.
- Send contexts with sequence assignment, window of 32 with parking,
  cumulative, SACK and NAK acknowledgments; retransmit buffer with SECDED,
  slot directory and deferred free; timer wheel with exponential backoff.
- Receiver-not-ready pause per peer: packets emitted before the receiver's
  release tick, which the RNR carries, and the oldest unacknowledged packet
  of each stream pass the pause, and a held packet leaves as soon as it
  becomes exempt; held packets are resent in sequence order
  at the end of the pause, expiries while paused or just after it are not
  counted as retries; unsent backlog bounded to one round trip of link
  time, with the excess held at the event ports.
- Stream failure after the retry limit or an uncorrectable memory error:
  slots freed, later events dropped and counted, SKIP re-sent until
  acknowledged, software clear through `STREAM_CLEAR`. Endpoint silence:
  every stream to an endpoint that makes no acknowledgment progress for
  `SILENCE_TIMEOUT` cycles fails the same way, logged once as EP_SILENT.
- Tick-closes list each core's next sequence as of the tick's marker, and
  their sequence reads take every other slot of the send-context pipeline.
- Scheduler with the three-in-four rule and whole-packet credit checks,
  framer with the piggybacked acknowledgment, zlib CRC-32 and the pair
  epoch of each peer, control generator (SACK, NAK, RNR, TC_ACK, SKIP,
  SKIP_ACK, RS_REQ, RS_ACK, RS_CONF) and the tick-close builder with resend.
- Epoch resync per peer pair with reset ids: three-way handshake, restart of
  the pair on both sides (RESYNC_LOSS logged), software request through
  `RESYNC`, pair state in `PAIR_UP_LO`/`PAIR_UP_HI`.
- Parser with CRC, length, type, field, destination, source and pair-epoch
  checks (control packets included), whole packet drop; receive contexts
  with duplicate filter, SACK coalescing, the acknowledgment of a pending
  context carried by outgoing data, NAK once per gap, RNR on every refusal
  with the release tick, SKIP applied only when it moves forward.
- Tick tracker with the newest-tick rule, peer failure after
  `TICK_TIMEOUT` with the error flag on the released tick, and rejoin.
- Event-time reorder buffer, 64 bins of 16-event blocks, reserve admission
  by emit tick, registered AXI4-Stream delivery with empty-tick beats and
  zeroed empty lanes; an uncorrectable link error ends the bin with the
  error flag and a sweep returns its blocks.
- APB4 registers, error log with a specified overflow count, statistics,
  interrupt, error injection into any ECC memory through `ECC_INJECT`
  (cancelled by a write with ARMED clear), C header.
- Link restart on reset (`link_down_o`) with fresh credits on both sides.
- Input pins go into a register before any logic beyond a short decode,
  and outputs leave from registers (event ports, APB4 with two wait states,
  tick, router port, delivery port), except the receive credit return
  (see Known issues).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Concentrator holdback vs binomial, p = 0.025, 0.035, 0.045, 0.055 | within 10% | within 10% at all four loads (ratios 0.97 to 1.09 when last printed) | `make test` (ingress) |
| Multicast copies per cycle, duplicator | 2 | 2.000 | `make test` (mcast) |
| Multicast to two endpoints from every core, copies per cycle into the assembler at the top level (review finding R1) | 2, link saturated | 0.716, link 0.975 flits per cycle (the test checks the link only, and passes) | `make test` (top, perf) |
| Reorder drain with its oldest tick open, events per cycle out / in | 2 | 2.000 / 1.990 | `make test` (reorder) |
| NAK recovery, full size: NAK in to retransmission out, worst | 32 cycles | 26 cycles (worst of 28) | `make test` (top, recovery) |
| NAK recovery across the sequence wrap | 32 cycles | 18 cycles | `make test` (top, corner) |
| Timeout recovery, full size: expiry to retransmission out, worst | 64 cycles | 32 cycles (worst of 32) | `make test` (top, recovery) |
| Goodput, full size, 540-cycle round trip, 1 flit in 1,000 corrupted, 20,000 cycles, delivered into b / a | 1.4 events per cycle | 1.296 / 1.223, no refusal or RNR | `make test` (top, goodput) |
| Goodput as above over 100,000 cycles, lossless / lossy, delivered into b / a, before the exemption of the packet at U and the piggyback change | 1.4 events per cycle | 1.326 / 1.326 and 1.016 / 1.185 | `make test-long` |
| Drain after an overload with RNR, every accepted event delivered in its bin | every event | passes without loss (`test_rob_overload_rnr`, `test_goodput_backpressure`) and with 3% loss (`test_rob_full_retransmissions`, one seed) | `make test` (top, corner), `make test-long` |
| Link use, full size, unicast both ways from every core | saturated | 0.973 / 0.975 flits per cycle | `make test` (top, perf) |
| Setup slack at 2,778 ps, slow corner, full / layout size | 0 ps or more | met with the landed RTL (e03b1a6) / met at b942943 | `make synth` |
| Layout size, place and route of the netlist of d19136e | every net routed, no violation, timing met | detailed route: no violation, with the macros moved by hand after clock tree synthesis; setup on extracted wires -70.2 ps at 10 endpoints, hold met; GDS merged | `make pnr`, `make pnr-reroute`, `make pnr-finish` |
| Equivalence of the layout-size netlist with the RTL, nine units and the top | proved | eight units and the top proved on the netlist of b942943, send not checked | `make equiv` |
| Gate-level basic test, layout size | passes | not run to the end (about 100 minutes and 12.4 GB needed) | `make gate` |
| Mutants killed, equivalent or waived | 30 of 30 | 29 of 30 as listed in the last run (doc/mutants.rst); m29's waiver was replaced by a proof that passed outside `make mutants`, and its row waits for the register test to pass again; m04 judged equivalent in 53 s with its new proof (`python3 dv/mutants/run.py m04`) | `make mutants` |
| Protocol models: window, tick-close, pipelines, resync, one side reset, three RNR pause runs, two drain runs | no error | the first eight runs without error in one run of the target; the drain runs without error when run on their own (2,464,867 states in 232 s, the closest to the 300 s limit) | `make model` |
| Proofs: FIFO at depths 4 and 3, error log counts and records, transmit credit counters | proved | proved by induction | `make formal` |
| Line / branch coverage of the whole Verilator suite | 90% | 98.9% / 98.3% at c2902e0, from a run with eight unit tests failing on its base, so not accepted | `make test`, `make coverage-report` |
| Peer reset mid-tick, one side reset with traffic both ways | no hang, exactly once after the resync | ten of the twelve resync tests pass; `test_resync_own_traffic` and `test_resync_software_crossing` are expected failures (see Known issues) | `make test` (top, fail) |
| Double-bit error in each of the ten ECC memories under traffic | the specified outcome, no hang | passes in all ten | `make test` (top, ecc) |
| Team simulator | every folder passes | 101 passed and 1 skipped, with test_resync_software_crossing failing before it was marked as an expected failure | `make test-team` |

## Known issues

- Goodput misses its target of 1.4 events per cycle into each instance at
  full size (all expected failures): 1.296 / 1.223 over 20,000 cycles with
  loss (`test_goodput_lossy_short`, `make test`), and over 100,000 cycles
  1.326 / 1.326 without loss and 1.016 / 1.185 with loss (`make test-long`,
  run before the exemption of the packet at U and the piggyback change, not
  run since). In the 20,000-cycle run the link is 97% busy, with packets of
  about 8 events whose headers take about a sixth of it and SACKs 6%, and
  there is no refusal or RNR. The 100,000-cycle lossy run had refusals with
  both delivery ports ready, whose cause is not found. The piggyback of a pending acknowledgment halved the SACKs (0.31
  per data packet, was 0.7); the rest came from the `ACK_COUNT` rule and
  from contexts beyond the two kept per peer. A carried acknowledgment
  that covers the whole state (R empty) now restarts the `ACK_COUNT` count
  too. Restarting it on every carried E, R or not, gave 1.008 / 0.671 in
  `test_goodput_lossy_short` (run on its own with pytest), with 293 / 697
  refusals. The design with this rule, the held framer reports and the
  registered delivery count gave 1.303 / 1.146 there, with 67 refusals
  into one instance, against 1.296 / 1.223 and none before them. That is
  one seed, and which change brought the refusals is not isolated. The
  registered stage compare of the piggyback offer came after that run and
  was not measured. With TREADY of b high in 60% of the cycles
  (`test_goodput_backpressure`, no goodput target), retransmissions take
  47% of a's link and goodput into b is 0.32 events per cycle.
- The drain after an overload with 3% of a's data dropped
  (`test_rob_full_retransmissions`) passes since a held packet that
  becomes the packet at U leaves at once and a resend is never repeated by
  a later one (unit cases `held_packet_at_u_leaves_at_ack`,
  `chained_pauses_rotate_the_resend`). It has one seed, and it passed
  before the tick-close sequences of review finding L5 were changed, so
  the drain with loss does not depend on them at this seed; other loss
  rates were not run.

  run before the exemption of the packet at U and the piggyback change),
  and on 45e00ae 0.609 / 0.742 with loss. In the 20,000-cycle run the link
  is 97% busy, with packets of about 8 events whose headers take about a
  sixth of it and SACKs 6%, and there is no refusal or RNR. The
  100,000-cycle lossy run on 45e00ae refuses packets with both delivery
  ports ready from about cycle 30,000 on (4,827 and 3,691 refusals), and
  its drain stops with 7,004 events waiting at a, as in the overload
  tests. Its occupancy probe shows the first refusals with about 188 free
  blocks, above `RNR_THRESHOLD` (160): at the register defaults a packet
  emitted at or after the release tick is refused before an RNR for low
  space can be sent. The traffic needs about 330 to 340 blocks there,
  against 324 that such packets may fill (verification chapter,
  Goodput). The piggyback of a pending acknowledgment halved the SACKs (0.31
  per data packet, was 0.7); the rest come from the `ACK_COUNT` rule,
  which a carried acknowledgment does not reset, and from contexts beyond
  the two kept per peer. With TREADY of b high in 60% of the cycles
  (`test_goodput_backpressure`, no goodput target), retransmissions take
  47% of a's link and goodput into b is 0.32 events per cycle.
- `test_rob_full_retransmissions` and `test_rob_overload_drops_10` are
  expected failures: with 3% or 10% of a's data packets dropped, the drain
  after the overload stops. With 3%, 3,623 events wait and 27 accepted
  copies are never sent. With 10%, 2,348 events wait at b, 64 accepted
  copies on 21 streams of a are never sent and b refused 3,662 packets for
  room. An earlier probe shows b refusing, a paused about 99% of the time,
  and contexts waiting for a packet at E that a has not sent. A held
  packet that becomes the packet at U when an acknowledgment moves U waits
  for the next RNR or the end of the pause (found by reasoning). With 1%
  loss the drain completes (`test_rob_overload_drops_1`), and so it does
  without loss (`test_rob_overload_rnr`). The
  drain model (`make model`, run `drain`) passes on the specified rule
  and does not show the stop (see the protocol model chapter). A revision
  of the send side in which a held packet that becomes exempt leaves at
  once, and a resend cut short by the end of its pause is dropped, was
  reported to pass the 3% case; it is not merged here and the 1% and 10%
  cases were not run on it. The tick-close read below may also hold the
  drain back.
- `test_goodput_backpressure` (`make test-long`) is an expected failure
  on 45e00ae, with and without the occupancy probe: its window checks of
  review finding R10 pass (no retry inside a pause, every RNR with a right
  T), but the drain stops with 6,783 events waiting at a and 544 at b, and
  accepted copies of b on 32 streams never sent. It passed when last run,
  on an earlier send side with the exemption of the packet at U.
- `test_tick_close_as_of_marker` is an expected failure: the first
  tick-close from a for a tick can list a next sequence that already
  counts packets emitted in the tick after it (5 of the streams listed in
  18 tick-closes). Such a tick-close makes the receiver's release of the
  next bin wait for packets that the RNR exemption by emit tick does not
  let through. The drain model finds the same read as soon as it is
  allowed (run with `TC_READ=1`). A tick-close that is sent again is
  built from current state, as specified, so it may list such packets
  too, and the test checks only the first one.
- The RNR exemption (send side): every RNR that leaves its endpoint paused
  walks that endpoint's 32 streams, and the load of these walks was not
  measured. A resume walk still running when its pause ends is stopped,
  and its queued entries are dropped, because the end starts a full walk.
  Exempt slots of a
  paused endpoint stay excused from the backlog bound, and a resend range
  waits for room in the new-data register even when every slot it finds is
  held.
  The send side grew from 126,956 to 169,510 cells, mostly by a 16-bit tick
  compare per slot. The RNR models have no real timer lengths, so a stop
  that depends on how pauses follow each other is not shown by them.
- The overload pause check cannot see when a packet closed, so a packet
  closed in a pause from events accepted before it, and sent inside the
  pause, is not caught; it takes the oldest packet of a stream from
  acknowledgments up to 64 cycles old and does not check the resend order
  or held exempt packets.
- `test_r1_multicast_full_rate` passes its link check (0.975 flits per
  cycle of a against 0.9) since lane 1 moves beside an age close, but the
  assembler takes 0.716 copies per cycle against the 2 of review finding
  R1. Letting the lanes append while an age close waits for a row raised
  it from 0.569. A probe of the run at 0.569 (2,400 cycles) found packets
  of 1.27 events on average, 0.37 age closes per cycle, the row write port
  stalled by the
  retransmit buffer in 44% of the cycles and the row queue 5.7 of 8 rows
  full on average. Over 64 streams every packet closes by age with about
  one event, so each event costs a row write, a descriptor and a header
  flit. The age close that waits for the link (Packets and sequences) is
  meant to let these packets fill, but it is not active at the top level
  until the send side drives its gate (see below). The multicast
  duplicator was not the limit: both lanes offered a copy in every
  cycle.
- Full-size synthesis meets the target with the RTL of the last landing
  (e03b1a6), after the piggyback report's match was given a register stage
  (it failed at -56 ps on 84 endpoints before); its layout build was not
  synthesized. Paths close to the period move after unrelated merges
  (`make synth`, doc/synthesis.rst).
- Layout size: the detailed route closes with no violation, but only in a
  run whose macros were moved by hand after clock tree synthesis (netlist of
  d19136e). The committed flow makes the same move after macro placement
  and has not been routed to the end, and why the move clears the pin-edge
  violations is not proven. Timing on extracted wires after detailed route
  fails setup by 70.2 ps at 10 endpoints, worst on the `ev_data_i` input
  path with its 833 ps input delay (shortest period 2,848 ps), and no repair
  after detailed route was tried; hold is met (`make pnr-finish`). The GDS
  has had no design-rule check beyond the router's and its memory macros
  are empty cells. The full size has never been laid out.
- Equivalence was proved for eight units and the top of the layout-size
  netlist of b942943, the send side not checked; the netlists after it,
  the full-size netlist and a routed netlist were not checked (`make
  equiv`, about 1.5 hours, not in CI). Five constant X values are checked as
  free.
- The gate-level test (`make gate`) has not run to the end on any netlist:
  it needs about 100 minutes and 12.4 GB, and could not run beside the
  router.
- `test_tick_close_behind_closes` is an expected failure: at full size the
  first tick-close leaves up to 585 cycles after the tick pulse against a
  bound of 267 (822 before the sequence reads took every other issue slot
  of the send-context pipeline). The assembler closes one packet per two
  cycles, and heavy bursts hold the front back. The second endpoint's
  tick-close follows the first by 77 to 98 cycles.
- While a peer is silent or down, its unacknowledged and held packets can
  take every retransmit slot and stop all other traffic, the loopback pair
  included: in `test_resync_own_traffic` (expected failure) 199 slots wait
  on the reset peer, the tick marker waits behind a copy that needs a slot,
  and a fails itself by `TICK_TIMEOUT` and drops 101 of its own events. The
  specification bounds neither the slots of one endpoint nor how long a
  silent peer may hold them. Tick-close builds to a peer that acknowledged
  its last one now go before the others, and rebuilds last, but a rebuild
  already reading at a marker still delays the others: 93 cycles at worst
  in `tclose_silent_peer` against 76 with the silent peer left out (107
  before). The bench has no third endpoint.
- `test_resync_software_crossing` is an expected failure on both
  simulators since the last merges: b releases tick 1001 without a
  tick-close for 1000 from a around the crossing `RESYNC` writes. The test
  tells the scoreboard of the restart at the writes, which cuts the
  tick-closes seen before them, while the design clears them only at the
  restart a handshake later, so the reading is a scoreboard fault; the
  two-stage tick tracker, merged at the same time, was not ruled out.
- The resync tests accept lost events in ticks delivered with the error
  flag. The scoreboard does not check flagged releases against
  tick-closes, allows 64 cycles between the arrival and the application of
  a tick-close, and cuts the tick-closes of a receiver that does not
  restart at the arrival of a new request. After 16 `RESYNC` restarts an
  old packet enters the new run: its events are delivered after
  RESYNC_LOSS and the sender's next packet on that stream is dropped as a
  duplicate, as the specification allows (`test_resync_epoch_wrap`). The
  other wrap cases (both sides reset, two or more resets of the sender, a
  `RESYNC` write while a confirmation is awaited) are not tested. Data that
  overtakes RS_CONF is dropped and waits for its timeout, and restarts run
  one peer at a time. The resync and memory error tests were not rerun
  after the RNR change before the last CI run.
- Each memory's double-bit test hits it once, with one seed, wherever the
  next write lands; the free-list case of a reorder link error is tested at
  unit level only. The double-bit tests that fail a stream do not check
  STAT[4] or STAT[38]. The sequence of the SKIP after a send-context error
  is checked at unit level only.
- A tick-close read carries no tick and answers for the newest tick marker
  through the send contexts, so a tick-close for t whose reads are served
  after the marker of t+1 also lists the packets of t+1, and a stream
  whose last close is more than 32,767 ticks older than the marker would
  have that close's tick left out (both found by reasoning, no test). A
  read of a damaged context word returns what was read and fails nothing
  until the next operation that writes the word.
- As specified, a lost receive context of an idle stream stays lost until
  its sender sends a SKIP, and the STREAM_SKIP record holds the context,
  not the skipped range.
- Reorder buffer: delivery stops for 1,026 cycles while the free list is
  rebuilt after a bad link read by the refill. Two cut lists share one
  sweep, but a third list cut while two are swept waits for the older one,
  so its blocks can return up to about 2,560 cycles after its error, above
  the 2,048 of the specification. No test cuts three lists in one sweep.
- At the register defaults a packet emitted at or after R is refused from
  about 188 free reorder blocks (64 never promised plus `ROB_RESERVE` 124),
  above `RNR_THRESHOLD` 160, so the low-space RNR comes only after the first
  refusal (the goodput probe's samples and reading; no default changed).
- The receive data grant can leave an issue slot empty when the chosen
  scanner group has emptied; the effect on throughput was not measured.
- `.ci/run` took about 47 minutes on 8 cores in its last full run, before
  the test run was moved to the front with lint, elaboration and the proofs
  beside it, the top-level builds to the start of the test order, and the
  mutants beside the team simulator. The new order has not been run as a
  whole, on 8 cores or on 2, so the 30-minute aim on 8 cores and the
  120-minute limit on 2 are not shown; the parts measured on the shared
  machine are in the CI section of the verification chapter. The
  full-size build with coverage took about 20 minutes at a load average of
  about 30.
- Assembler: with copies to 24 streams the eight-row write queue overruns
  (`link_rate_many_streams`, expected failure). An age candidate that
  closes in the same cycle for another reason (full, sweep or eviction)
  leaves one cycle without an age close.
- The send side does not yet drive the age-close gate or answer the window
  query of the assembler. Until it does, the top level ties the pause bits
  low and the window answer high, and holds age closes with the old
  backlog and free-slot hold in place of the low mark, so the age close
  that waits for the link (Packets and sequences) is tested only in the
  assembler unit bench.
- While seven tick-closes are owed at the ingress, the event ports are held
  not ready, and the ingress keeps separate round robins for even and odd
  cycles (found by reasoning, no test).
- The counters STAT[17] and STAT[20] are checked only as a sum, STAT[26] as
  a lower bound and STAT[43] as zero without an RNR or restart.
- A data packet lost on the link loses the acknowledgment it carried, and
  its context sends no SACK by age for that state and counts `ACK_COUNT`
  again from zero, so the sender's timeout recovers it. A framer report held back while the receive pipeline
  changes its peer's entries is compared again two cycles later, but one
  held report replaces another that still waits. The receive-path bench
  drives no framer reports, and only the unit tests check an RNR's release
  tick.
- The transmit credit proof counts a flit when the framer loads it, one
  cycle before the port, against a router model rather than the test
  network.
- `make model`: the window and tick-close runs use a window of 3 (reason
  in the protocol model chapter); the resync run took 166 s of its 300 s
  limit at a load average of 40, and the drain run 232 s at a load average
  of about 28, so it may run past the limit on a busier machine. The drain
  model checks loss only with one lost data packet and with the other
  streams renewing the pause, and its timers are free, so it cannot show
  a stop that needs pauses to follow each other at set times.
- Coverage now comes from `make test`, over the unit, receive-path and
  top-level tests together, and `make coverage-report` (in CI) checks it.
  The one run made (c2902e0, two workers, 66 minutes at a load average of
  about 30) gave 98.9% of lines and 98.3% of branches with 109 of 119
  cover points hit, but eight unit tests failed in it on the base of this
  change (benches that pack the configuration structure by hand, fixed on
  their owners' branches), so the report refused it. The cost of coverage
  was measured on the send unit only (135 s against 122 s for its build and
  one case); for the top level it was not measured.
- Mutant m04 is now judged by a yosys equivalence proof that took 12 to
  17 s at both sizes on the loaded machine, and m29 by one that took about
  7 minutes; m17 stays waived on a reading, because no proof of the
  assembler finished within the 1,200 s limit (doc/mutants.rst). `make
  mutants` was not run as a whole after these changes.
- The `duplicates` report still lists pairs in dv/ and rtl/common that are
  the same only in shape, with the reason for each in the verification
  chapter. The two RAM wrappers share nine identical lines of macro tiling
  arithmetic, which were not moved to a shared function because that is an
  RTL change.
