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
`make mutants`. With eight cores or more `make test` starts first with six
workers, because its full-size build and the top-level tests after it are
the longest chain, and lint, elaboration and the proofs run beside it; the
team simulator (two workers) and the mutants (two at a time) follow beside
the rest of it. With fewer cores lint, elaboration, the proofs, `make
test` and the coverage report run one after another, and the mutants and
the team simulator are not run, because with them a two-core run passed
the 120-minute limit (Known issues, CI time). `make test-team
TEAM_TESTS='$(TEAM_SUBSET)'` runs the team simulator on the unit
directories and the two layout-size top-level tests alone. On Verilator
the long test modules run as one pytest item a cocotb test (`split_tests` in `dv/common/runner.py`), so that the workers
share them out; the team simulator compiles for every item, so there a
module stays one item. The per-cycle code of the Verilator models is
compiled at `-O2` instead of Verilator's `-Os` (`THR_OPT_FAST` sets
another level). The order of the tests is set in `dv/tests/conftest.py`, and
`python3 dv/common/schedule.py build/test-report.xml -n 4 6` replays the
times of the last run on a number of workers in that order (a model of the
scheduler, not a measurement). The two-core path of `.ci/run` took 86.9
minutes on aa595a7 (Known issues, CI time).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds |
| `make elab` | The synthesis front end on both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes: the FIFO, the error log, the transmit credit counters, the reorder block lists, the ingress queue, the assembler's input window and packets, the send window, the on-wheel bit, the timer wheel's lists and the retransmit slot states, `FORMAL_JOBS` tasks at a time (one by default, three in CI on 8 cores) |
| `make test` | Unit, receive-path and top-level cocotb tests on Verilator, fixed seeds, assertions on, four workers, built with line, branch and cover-point coverage; the top level runs at full size with a layout-size subset |
| `make coverage-report` | The coverage report of the last `make test`: fails below 90% of lines or of branches, on an RTL file without data, or when that run failed or did not finish |
| `make coverage` | `make test`, then `make coverage-report` |
| `make test-team` | The same cocotb tests on the team simulator (tools/README.rst), three workers; `TEAM_TESTS` names a subset |
| `make mutants` | 30 one-line RTL faults, each on a copy, against the test that must catch it or the proof that shows it equivalent (`MUTANT_JOBS`, four at a time) |
| `make test-long` | Long top-level runs (goodput under loss and backpressure, slow ticks, holdback at the event ports), outside CI |
| `make model` | The Murphi models of the link protocol and the resync handshake, outside CI |
| `make synth` | Full-size and layout-size synthesis at the slow corner, outside CI |
| `make equiv` | Equivalence of the layout-size synthesized netlist with the RTL, unit by unit and the top with its units as black boxes, outside CI (also part of `make pnr`) |
| `make pnr` | The release check of the layout-size build, outside CI: one synthesis run with the stages of the equivalence check, then side by side the layout from floorplan to GDS (`make pnr-layout`), the equivalence of that netlist with the RTL (`make pnr-equiv`) and the short gate-level cases on it (`make pnr-gate`), then `make equiv-route`; it fails on a negative setup or hold slack at either corner, a design-rule violation, an unrouted net, a check that ends without a proof, a failed case, or a report it cannot read |
| `make equiv-route` | Equivalence of the routed netlist of the last layout run with the netlist it was given, one flat check, outside CI |
| `make gate`, `make gate-route` | Short layout-size pair cases (reset from X with every control output known after it, events through both instances in one tick) with the synthesized or the routed netlist in one instance and the RTL in the other (`THR_GATE_PAIR=both` for the netlist in both), on the team simulator, outside CI |
| `make pnr-macros` | Writes the committed macro placement `syn/macro_place.tcl` from the macro placer's result on the layout-size netlist, outside CI |

The full size is far past 40,000 cells, so it is synthesized and timed
(`make synth`) and not laid out. `make pnr` lays out the layout-size build
(`thr_top` with 8 core ports, 32 endpoints and 256 contexts per side,
`syn/thr_layout.f`) whole, from one configuration (`syn/config.mk`) and one
SDC (`syn/thr_top.sdc`), so every unit is placed and routed as part of it.
Each part writes its log to `build/pnr/check`, and the flow's reports and
the GDS are under `build/pnr`. The synthesis chapter describes the flow
and its settings, and tools/README.rst names the tool of each step.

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
- Tick-closes list each core's next sequence as of the tick's marker.
  Their sequence reads take every issue slot of the send-context pipeline
  that no acknowledgment needs, and at least every other one, and a marker
  waits while a build for an older tick is still reading.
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
- Tick tracker that judges each tick against its own tick-close, a later
  one waiting until the release reaches it, peer failure after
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
  tick, router port, delivery port).

## Measured results

Figures name the commit they were measured on. Figures from the team
simulator give the same cycle counts as the Verilator run of the same
test.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Events held back at the event ports vs the 32-to-4 binomial figure, p = 0.025, 0.035, 0.045, 0.055 | within 10% | not met: 0.0677, 0.1174, 0.1725, 0.2317 against 0.00157, 0.00507, 0.01162, 0.02181, near the 32-to-2 figures, counted at the ports since this landing (at the concentrator's boundary before, which matched by construction); a concentrator that met it (ratios 0.980, 0.964, 1.041, 1.093, a349966) cut the goodput to 1.20 events per cycle and was taken back | `make test` (ingress) |
| Concentrator under a read side that frees entries in every other cycle, offers alternating by port parity (`alternating_offers_starvation`) | every port served, at most 62 other grants while it waits with the queue full | not met: 16 of 32 ports got 3 or 4 entries in 4,000 cycles and waited up to 3,995 cycles (0e3af3a, expected failure); with the starving flag of 726787f, taken back, 126 to 130 entries per port, at most 49 other entries between two of one port and waits of at most 38 cycles | `make test` (ingress) |
| Concentrator with offers by port in every third cycle and two entries read in every third cycle (`third_cycle_offers_starvation`) | every port served, at most 62 other grants while it waits with the queue full | 97 to 186 entries per port in 6,000 cycles, at most 54 other entries between two of one port (the test allows 62 and 8 more), waits of at most 65 cycles (f0c7dae) | `make test` (ingress) |
| Concentrator alone, queue full, zero to two entries freed per cycle in six repeating patterns and at random (`full_queue_wait_bound`) | at most 62 other grants before a take | not met: 46 to 49 with the patterns, 79 with random freeing (expected failure, f0c7dae); 33 to 41 with the starving flag of 726787f, taken back | `make test` (ingress) |
| Event ports held for owed markers (`hold_for_owed_markers`) | not ready while six or more are owed, no offer lost | held 409 cycles with the read side stalled, ready 6 cycles after it resumed, every offer delivered once (b799edd) | `make test` (ingress) |
| Multicast copies per cycle, duplicator | 2 | 2.000 | `make test` (mcast) |
| Multicast to two endpoints from every core, copies per cycle into the assembler at the top level (review finding R1) | 2, link saturated | 1.127 copies per cycle with the link of a at 0.922 flits per cycle (team simulator, 14ccaaf); the test checks the link only, and passes | `make test` (top, perf) |
| Reorder drain with its oldest tick open, events per cycle out / in | 2 | 2.000 / 1.990 | `make test` (reorder) |
| Reorder lists cut by bad links 64 cycles apart, three and four in one sweep: blocks of each list back after its error | 2,048 cycles | three lists 20, 996, 940 cycles; four lists 20, 998, 942, 886 cycles; every cut tick and the tick after them within 400 cycles of the error, no block lost or returned twice (45b1aa1; on 91763ae both cases fail, a cut tick waiting for the sweep) | `make test` (reorder) |
| Reorder delivery while the free list is rebuilt after a bad link read by the refill | 2 events per cycle, rebuild within 2,048 cycles | 2.000 events per cycle over the 907 cycles of backlog during the rebuild, and 2.000 over 835 with a bin cut during it (45b1aa1, e7076b9; on 91763ae delivery stops during the rebuild and the case fails) | `make test` (reorder) |
| NAK recovery, full size: NAK in to retransmission out, worst | 32 cycles | 27 cycles (worst of 28, team simulator, 14ccaaf) | `make test` (top, recovery) |
| NAK recovery across the sequence wrap | 32 cycles | 18 cycles | `make test` (top, corner) |
| Timeout recovery, full size: expiry to retransmission out, worst | 64 cycles | 32 cycles (worst of 32, team simulator, 18b1213) | `make test` (top, recovery) |
| Goodput, full size, an event waiting at every port of both instances in every cycle, each for the other instance (32 streams each way), delivery ticks 1 or 2 ahead, 1,000-cycle ticks, 540-cycle round trip, 1 flit in 1,000 corrupted, 20,344 cycles, delivered into b / a | 1.4 events per cycle | 1.474 / 1.464, 12.3 / 11.8 events per data packet, no refusal or RNR (Verilator, RTL of 31220c1, the tick-close hold); 1.420 / 1.430 with the starving flag of 726787f, taken back; 1.405 / 1.459 on the team simulator at 14ccaaf | `make test` (top, goodput) |
| Goodput as above over 100,000 cycles, lossless / lossy, delivered into b / a | 1.4 events per cycle | 1.539 / 1.542 without loss (RTL of 18b1213); 1.536 / 1.512 with loss, drain complete (RTL of 31220c1, and again on the RTL of this landing, 2c97abe, 12.3 / 12.2 events per data packet, 2 RNRs); before a later tick-close waited, 0.724 / 0.780 with a drain that stopped (RTL of 18b1213 and 91763ae) | `make test-long` |
| Goodput run with TREADY of b high in 60% of the cycles (`test_goodput_backpressure`): review finding R10 and the drain | no retry inside a pause, every event delivered | 0.931 / 1.531 events per cycle into b / a, 1,399 refusals at b, 79 RNRs into a, no retry inside a pause, drain complete (RTL of 31220c1); its drain stopped on 45e00ae | `make test-long` |
| Drain after an overload with RNR, every accepted event delivered in its bin | every event | inside the sizing rule of the reorder buffer (`test_rob_overload_short_leads`) every event is delivered; beyond it with `TICK_TIMEOUT` 1,000 (`test_rob_overload_tick_timeout`) 6 ticks are flagged and the 30 events missing from them count as late, then the pair runs clean (Verilator, RTL of 27096bb); beyond it at the reset values `test_rob_overload_rnr` stops (see Known issues), while the lossy variants complete; since the tick-close hold (31220c1) `test_rob_overload_drops_1` stops and is an expected failure, and `test_rob_overload_tick_timeout` passes with the scoreboard's excuse rule of 9f5d498 (Verilator; see Known issues) | `make test` (top, corner) |
| Event ports held by owed tick-closes, idle port with its input register empty | not ready from six pending markers (Ingress) | from the sixth, no event lost (Verilator, 91763ae) | `make test` (top, reasoned) |
| Tick-close to b while a rebuild for an endpoint that left `SUB_MASK` is due or reading | no delay | 37 cycles after the pulse in eight trials, 37 without the endpoint (Verilator and team simulator, 91763ae) | `make test` (top, reasoned) |
| Release of bin t + 1 once the packets and tick-close that tick t needs have arrived, every packet of tick t + 1 from a lost for 1,200 cycles (`test_tick_not_held_by_later_close`) | within 200 cycles (the test's bound, see Known issues) | 8,944 cycles, 20 cycles after the lost packets arrived (Verilator, RTL of 0e3af3a and 4c60cef) | `make test` (top, reasoned) |
| Acknowledgment latency per receive context, full size, b and a model sender at 0.2 events per cycle each to a, pulses 250 to 400 cycles apart, last flit in to the first acknowledgment that covers the packet (`test_ack_latency_per_core`) | `ACK_AGE` + 64 cycles (192) | 127 / 135 cycles at worst over the 64 contexts (b / model sender), 824 SACKs for 939 packets; on c98ecd5 1,838 cycles for core 31 of b (Verilator) | `make test` (top, acks) |
| The same at 0.4 events per cycle each (`test_ack_latency_heavy`) | `ACK_AGE` + 64 cycles (192) | 171 / 142 cycles, 963 SACKs for 1,292 packets; on c98ecd5 3,859 cycles (Verilator) | `make test` (top, acks) |
| The same at layout size, 8 cores (`test_ack_latency_per_core_layout`) | `ACK_AGE` + 64 cycles (192) | 106 / 110 cycles; on c98ecd5 186 / 220 (Verilator) | `make test` (top, acks) |
| Release under 0.4 events per cycle from each of two senders to a, delivery port ready in 60% of cycles (`test_release_steady_load`) | none set (the case's bound is 1,116 cycles from the pulse of the bin's tick) | at most 430 cycles, mean 272, no refusal, late event or peer failure; on c98ecd5 up to 3,993 cycles (Verilator) | `make test` (top, acks) |
| Tick-close latency, full size, tick pulse during a burst from every core to both endpoints, pulse to the first tick-close to each endpoint | none set (the case's own bound is 267 cycles) | 283 to 529 cycles, the same on both simulators (RTL of this landing; 286 to 569 on 2570ff5) | `make test` (top, model cases) |
| Link use, full size, unicast both ways from every core | saturated | 0.963 / 0.965 flits per cycle (team simulator, 14ccaaf) | `make test` (top, perf) |
| Setup slack at 2,778 ps, slow corner, full / layout size | 0 ps or more | met at both sizes on the RTL of this landing (27096bb): +6.0 ps / +93.4 ps, no failing endpoint; on 6ae8014 -151 ps in 16 endpoints of `u_rx` and -21 ps in 4 of `u_tx` / +136.4 ps | `make synth` |
| Layout size, place and route in the committed flow, no step by hand | every net routed, no violation, timing met at both corners | met in `make pnr` on a clean checkout of bd51c32 (RTL of 27096bb, minimum port delays 30 ps, hold repair margin 10 ps): 0 design-rule violations, 0 unrouted nets, setup +574.0 / +1,305.9 ps and hold +40.0 / +17.9 ps at the WC / BC corners on extracted wires, 153,653 um2 and 42.6% utilization, GDS merged; the whole target took 29 minutes on 8 cores | `make pnr` |
| Equivalence of the layout-size netlist with the RTL, nine units and the top | proved | all nine units and the top proved, 782 s in turn beside the layout (send 372 s), on the netlist that layout was given | `make pnr` |
| Equivalence of the routed layout-size netlist with the netlist handed to layout | proved | proved in 58 s, one flat job with the 70 macros compared at their pins; with the unit checks on the same netlist this ties the routed netlist to the RTL | `make pnr` |
| Gate-level test, layout size (short pair case and reset from X) | passes | both cases pass on the netlist that layout was given, in instance a with the RTL in b (every control output known from X through reset, 16 events delivered at each endpoint in tick 1001), 1,014 s; `make gate-route` passed on the routed netlist of an earlier layout of the same RTL (18 s and 763 s) | `make pnr`, `make gate-route` |
| Mutants killed, equivalent or waived | 30 of 30 | 30 of 30 (27 killed, m04 and m29 proved equivalent, m17 waived on a reading) in 11.7 minutes (`.ci/run` of this landing, 8 cores, two at a time); 10.4 minutes at cb995d8; 19.1 minutes on 2 cores (CI run of 2570ff5) | `make mutants` |
| Protocol models: window, tick-close, pipelines, resync, one side reset, three RNR pause runs, two drain runs | no error | the first eight runs without error in one run of the target; the drain runs without error when run on their own (2,464,867 states in 232 s, the closest to the 300 s limit) | `make model` |
| Proofs: FIFO at depths 4 and 3, error log counts and records, transmit credit counters, reorder free list and block lists, ingress banks and concentrator, assembler input window | proved | proved by induction (RTL of this landing, see Formal proofs chapter) | `make formal` |
| Proof of the assembler's packets at two open assemblers and two streams: every copy taken in exactly one packet, in stream order, no packet across two ticks | proved | proved by induction in 24 s; the rows and descriptors by a bounded run of depth 12 in 161 s (process time, load average about 60, RTL of this landing) | `make formal` |
| Proofs of the send side: send window and on-wheel bit of the context update, retransmit slot states at 64 slots, timer wheel lists at 8 slots and 4 streams | proved | proved by induction (slot states re-proved on the split directory of 5b9ef85 in 193 s, the wheel lists with flushes in any cycles in 21 s on 78d45d1), and the pair-down timing by a bounded run of depth 12 | `make formal` |
| Timer wheel, second flush while entries of the first still wait, back to back and 1 to 12 cycles apart (`flushes_in_a_row`) | nothing queued before a flush comes off the wheel | nine flush pairs pass on 78d45d1, each handing out exactly the streams inserted after the second flush and the due stream shown through it; the wheel before that change stops on `due_once` in the first pair | `make test` (timer_wheel) |
| Line / branch coverage of the whole Verilator suite | 90% | 99.7% / 99.1%, 142 of 147 cover points hit (`.ci/run` of this landing, 8 cores); 99.6% / 99.1% and 138 of 143 in the CI run of the previous landing | `make test`, `make coverage-report` |
| Peer reset mid-tick, one side reset with traffic both ways, silent endpoint | no hang, exactly once after the resync | the 16 top-level resync tests (`-k resync`) pass on 207f02f on both simulators (21.1 minutes on Verilator, 13.8 on the team simulator, two workers), without the scoreboard's check of the pair state; with that check (no data on a pair from its restart until it is up) 14 of them pass on 0e3af3a and the two software `RESYNC` cases fail there on data left over from before the restart, the fault that 207f02f removes | `make test` (top, fail) |
| Double-bit error in each of the ten ECC memories under traffic | the specified outcome, no hang | passes in all ten under traffic from every core, and at set words (first, middle and last retransmit row, descriptor and send and receive context of one stream, first, middle and last reorder row of a block, reorder link on the free list), on both simulators (RTL of 2570ff5); the four reorder cases pass again on Verilator with the RTL of b799edd | `make test` (top, ecc) |
| Team simulator | every folder passes | 139 passed and 2 skipped (`.ci/run` of this landing, 8 cores), as on Verilator; 131 and 2 at cb995d8; 111 passed and 1 skipped in the CI run of 18b1213 | `make test-team` |

## Known issues

- Three cases of the top-level rules (`test_top_rules`, verification
  chapter, Rules checked at the ports) are expected failures: the two
  below and `test_holdback_at_ports` (Concentrator holdback, below). The
  other five fail on 5eea391 and pass on the RTL of this landing
  (`make test`).
  - `test_backlog_bound_held_credits`: with the router keeping the VC0
    credits, 552, 560 and 568 flits wait at 1, 2 and 3 streams against
    the case's 547, 555 and 563, which count a packet until the router
    takes it. The extra packet is the one that the transmit side has read
    and holds for want of credits, which the specification's backlog
    bound leaves out (interface specification, Retransmission), so the
    case is stricter than the specification.
  - `test_holdback_at_ports_high`: at p = 0.045 from all 32 ports to one
    endpoint, 236 of 4,416 events (0.0534) wait longer than an event taken
    at once, against the 32-to-4 figure 0.01162, with waits of 4 to 18
    cycles. The 1.44 events per cycle offered to 32 streams lie above the
    1.2 copies per cycle that the assembler takes with 24 or more streams
    in turn (review finding R1 below), so the event queue fills and holds
    the ports. The cause was read from the figures and not traced.
    The figure is missed at the lower loads as well (Concentrator
    holdback, below).
- `test_timeout_release_long_stall` (top level, release after a peer
  failure beyond the sizing rule, `TICK_TIMEOUT` 3,000) is an expected
  failure: with seed 303 the peer failed for bin 1019 3,087 cycles after
  bin 1018 was released by a normal closure, against the 3,000 cycles that
  the interface specification (Peer failure) counts from that release, and
  bin 1019 was released 9 cycles later. The same late count showed once on
  the RTL before the rejoin mend; about 100 other failures in 17 runs came
  2,999 to 3,006 cycles after the count start. The cause was not traced.
  The same test with a 14,000-cycle stall (`test_timeout_release_after_stall`)
  passes, and has no layout-size variant, because at layout size the stall
  did not push the buffer past its sizing rule.
- Peer failure, unit test: `rx_peer_fail_held_stream` does not check that
  the peer stays failed between the close of the failed tick and the
  judgement of the next one. The reorder buffer's admission edge tests
  take R from `rel_tick_o` one cycle behind the tick before the first tick
  pulse, which is the design's behaviour and not a rule of the
  specification; a change of `ROB_RESERVE` near a request and R advancing
  in two cycles in a row are not tested.
- `test_rob_overload_rnr` (drain after an overload without loss) stays an
  expected failure: its traffic lies beyond the sizing rule of the reorder
  buffer (interface specification, Reorder buffer and release). About 525
  events per tick with leads of 1 to 63 ticks keep about 16,800 events
  alive, twice the buffer, so no admission rule can hold them. A probe of
  the stop on 2570ff5 finds the buffer of b full of events for bins that
  cannot be released (R 1022, 7,164 of 7,168 events in bins 1022 to 1084)
  and 13 contexts holding at E a packet of emit tick 1021 refused for
  room. With `TICK_TIMEOUT` at its reset value the stop outlasts the
  test's 20,000-cycle drain. It passed on 1f2ecaf by chance: the same case
  with seed 84 stops there in the same state (7,168 of 7,168 events,
  R 1022). `test_rob_overload_short_leads` (leads of 1 to 3 ticks, inside
  the rule) delivers every event, and `test_rob_overload_tick_timeout`
  (the same overload, `TICK_TIMEOUT` 1,000) checks the outcome beyond the
  rule: flagged ticks, late events counted, then clean traffic.
  The same drain with 1%, 3% and 10% of the data packets lost completes,
  but its traffic lies beyond the rule as well, so another seed can stop
  it in the same way, and with the tick-close hold the 1% case stops (see
  the next item).
- Tick-close hold (31220c1): a later tick-close waits while the applied
  one still covers the judged tick (interface specification, Ticks). With
  it the 100,000-cycle lossy goodput run (`make test-long`) gives 1.536 /
  1.512 events per cycle with a complete drain, and
  `test_goodput_backpressure` passes; both expected-failure marks are off.
  Before it a tick-close for t + 1 raised the requirements at once, so a
  loss among the packets of t + 1 also held back the release of t, and
  the releases fell behind until both reorder buffers refused packets
  (0.724 / 0.780 on 18b1213, drain stopped). `test_rob_overload_drops_1`,
  which passed before, stops with the hold in its drain with 8,532 events
  waiting at b, and is now an expected failure. Its traffic lies beyond
  the sizing rule, as that of `test_rob_overload_rnr`. A probe of b finds R
  1022 from cycle 16,000 to the end of the drain at about 34,000, 47 free
  blocks, peer a blocked, a's tick-close of 1023 applied and its newer
  ones waiting. The release lagged by more than one tick there, so 1021
  was judged against the tick-close of 1023, because only one later
  tick-close waits per peer. No fault of the hold was found beyond the
  changed timing, but the hold makes this stop more frequent: the same
  case with traffic seeds 86, 88, 89 and 90 (a probe module, not in the
  suite) stops with 3 of the 4 seeds on 31220c1 and with 1 of 4 (90, 7,793
  events waiting) before it, so the drain completed before only by chance
  of the seed. The cause of the difference was not found. One reading,
  not checked, is that the faster releases let more packets use the
  reserve by their emit tick, so the reserve fills with packets behind a
  lost one. `test_rob_overload_tick_timeout` failed with the hold on the
  scoreboard's excuse rule, which took a packet as present from its first
  arrival although that arrival was refused for room. The scoreboard now
  takes a packet as present from its last arrival before the
  acknowledgment that covered it, and the test passes (Verilator, RTL of
  31220c1, scoreboard of 9f5d498). That time is an upper bound of the
  acceptance, which the ports do not show, so the excuse can be wider
  than the design's own acceptance by the acknowledgment's delay.
  A probe of the lossy run on 91763ae puts the tick-close latency at about 740 cycles on average
  and up to 2,444 with loss, against about 455 without. At the register defaults
  a packet emitted at or after the release tick is refused from about 188
  free reorder blocks (64 never promised plus `ROB_RESERVE` 124), above
  `RNR_THRESHOLD` 160, so the low-space RNR comes only after the first
  refusal (the goodput probe's samples and reading; no default changed).
  An `RNR_THRESHOLD` of at least 64 + `ROB_RESERVE` + 32 (220 at the
  reset values) would send the RNR first; the short lossy goodput run saw
  207 free blocks at its lowest and the 100,000-cycle one 187 on
  31220c1, so that default needs the goodput runs measured again before
  it is taken (not done).
- Review finding R1: with every core multicasting to both endpoints the
  assembler takes 1.127 copies per cycle against 2, with the link of a at
  0.922 flits per cycle; `test_r1_multicast_full_rate` checks only the
  link. With copies to 24 streams in turn the assembler bench reaches
  1.2 copies per cycle, the limit now written in the specification
  (`link_rate_many_streams`, expected failure against its 1.75).
- `test_tick_close_behind_closes` is an expected failure against its own
  bound of 267 cycles from the tick pulse to the first tick-close, with
  283 to 529 measured (results table). The specification sets no bound on
  that latency.
- Timing: on the RTL of this landing (27096bb) `make synth` meets the
  clock with +6.0 ps at full size and +93.4 ps at layout size, so the
  full size has almost no margin (worst path from the RNR scan of the
  receive contexts into the piggyback offer memory). Paths near the period
  move between runs without a change on them. The send directory keeps a
  registered count of live slots per stream for the window query of the
  age close; at full size the counts take 18,432 registers (2,048 streams
  of 9 bits) in flops, above the 4,096-bit rule for arrays, because every
  cycle reads them at three streams. A macro would need two copies, and a
  bit per stream kept by the context pipeline would be smaller, neither
  tried.
- The top-level silence model (`dv/model/silence.py`) allows 600 cycles
  past `SILENCE_TIMEOUT`, below the 768 of the interface specification
  (Endpoint silence), so a silence check near the end of a spell can be
  too tight (by reading the model, not run). The figure of 1.3 to 1.5
  events per packet with 128 streams at full load (Packets and sequences)
  has no test in the suite.
- Layout: `make pnr` meets the layout target with the minimum port delays
  of 30 ps, below the 34 ps basis of the synthesis chapter, and the hold
  repair aiming 10 ps past zero (`HOLD_SLACK_MARGIN`): the BC corner holds
  by +17.9 ps and the WC corner by +40.0 ps. The input delays refer to the
  ideal clock while the clock reaches the registers later at the BC corner,
  so input paths carry hold buffers (15,092 after the clock tree, 7,807
  after global route). Detailed route peaked at 9.5 GB, and the three
  parts of `make pnr` together at 15.1 GB. The GDS has had no design-rule
  check beyond the router's, and its memory macros are empty cells.
  `rst_ni` has no synchronizer. The full size has never been laid out.
- Equivalence: the full-size netlist has not been checked.
  The equivalence check in `make pnr` reads the netlist in
  `build/syn/layout`, so a synthesis of the layout build started in the
  same tree while `make pnr` runs would change the netlist under it.
- Gate level: the event case cannot be made much shorter in simulated
  time, because 5.87 of its 6.98 us are the clearing of the memories after
  reset, which the design does one word a cycle. `make pnr` runs the cases
  on the synthesized netlist; `make gate-route` (the routed netlist) was
  not run on the layout of bd51c32.
- Endpoint silence: the count moves in steps of 256 cycles and looks at
  each retransmit slot once per step, so it fires between
  `SILENCE_TIMEOUT` and `SILENCE_TIMEOUT` + 768 cycles after the last
  acknowledgment that freed a slot, the first packet held or sent, or the
  end of the last pause (interface specification, Endpoint silence).
  Timed by a probe outside the suite from the first data flit to the
  SKIP, a `SILENCE_TIMEOUT` of 2,237 gave 2,525 cycles and one of 2,194
  gave 2,778 (584 past the value). A pair that is down for
  longer than `SILENCE_TIMEOUT` with held packets fails its streams, which
  then stay failed until a `STREAM_CLEAR` write or a resync (a staggered
  boot can do this). With traffic on all 32 streams to a silent endpoint
  whose pair is up, the 256 retransmit slots fill in about 500 cycles,
  far below the reset value of 16,384, so other traffic can stall for most
  of that time (by reasoning; the tests offer to the silent endpoint from
  eight cores per instance).
- Tick-close sequences: a read answers as of the marker of the tick it
  carries, from the closes of the stream's last two emit ticks, and the
  send contexts hold a marker back while reads for a tick before the last
  marker are pending, so that no read is served after closes of a third
  later tick (`read_exact_across_two_markers`). While a marker waits, the
  closes behind it and so the assembler wait too, up to two cycles per
  read left in the build; this needs a tick to end while a build for the
  tick two before it is still reading, and was seen only in that unit
  case. The count of the middle
  tick saturates at 1,023 packets, beyond which a read lists packets of a
  later tick (by reasoning, no test). The tick compare is modulo 2^16, so
  a stream whose last close is more than 32,767 ticks older than the
  read's tick would have it left out. Reads go behind acknowledgments, so
  under acknowledgments in every cycle they still take only every other
  issue slot. A rebuild is cut, and none is started, for an endpoint that
  has left `SUB_MASK`, so such an endpoint gets no resend of its last
  tick-close (the interface specification does not say whether it should).
  `test_tick_close_two_markers` (pulses 64 cycles apart, every core of
  a sending, a SACK from b for every packet) stopped on
  `read_lists_no_later_tick` on the RTL of 91763ae and passed on 2d29150
  (31 of 39 first tick-closes after two later pulses, every listing
  right), and passed again on the merged RTL of this landing (Verilator),
  so its mark is off. On 91763ae and 2d29150
  `test_acks_during_tick_close_builds` saw no control packet wait for
  room at a and every SACK from b reach a within 6 cycles, with pulses
  400 and 128 cycles apart, and `test_rebuild_left_sub_mask` saw the
  tick-close to b leave 37 cycles after the pulse in eight trials around
  a rebuild for a departed endpoint, as without it.
- Age-close gate: the window answer counts live slots, so a SACK hole
  above U can make it report an open window for a close that will park;
  the window answer and the pause bits are one or two cycles old; an age
  candidate that closes in the same cycle for another reason leaves one
  cycle without an age close.
- RNR exemption: every RNR that leaves its endpoint paused walks that
  endpoint's 32 streams, and the load of these walks was not measured.
  Exempt slots of a paused endpoint stay excused from the backlog bound,
  and a resend range waits for room in the new-data register even when
  every slot it finds is held. A released packet at U waits up to two
  cycles in its register, and still reaches the scheduler if its pair
  goes down then, where the framer drops it. The
  overload pause check cannot see when a packet closed, and does not check
  the resend order or held exempt packets.
- Reorder buffer: the 2,048-cycle bound of a cut list counts from the end
  of its tick, which a stalled stream sink can delay after the link error,
  and a bad link read by the refill while the free list is rebuilt starts
  the rebuild again, so that bound counts from the last such error.
- Receive side: a carried acknowledgment restarts the `ACK_COUNT` count
  only when it covers the whole state (R empty), and the restart lands
  one packet late when the report arrives while its context is in the
  third stage; a held framer report replaces another that still waits. A
  data packet lost on the link loses the acknowledgment it carried, and
  the sender's timeout recovers it. The receive data grant can leave an
  issue slot empty when the chosen scanner group has emptied.
- The acknowledgment bound of the receive contexts (`ACK_AGE` + 64
  cycles, interface specification, Receive contexts) holds only while
  data packets arrive at one per three cycles or fewer, the delivery port
  keeps up and nothing is lost. SACK builds share the issue slots of the
  contexts with data, requirement writes and rechecks, and wait behind a
  data operation held in S2 for the streamer before a release. With the
  delivery port of a ready in 60% of cycles `test_release_steady_load`
  sees 221 cycles, and a run of three-flit packets with 1% loss in a
  throwaway bench saw 398 cycles at `ACK_AGE` 128 (quarter-phase aging,
  not rerun). Two-flit packets at the full link rate leave the builds
  too few slots beside the requirement writes of tick-closes.
- Ingress: the event ports are held while six or more markers are owed,
  as the interface specification gives, for as long as the read side
  keeps the queue full (`hold_for_owed_markers`).
- Concentrator holdback: the share of events held back at the event ports
  is 0.0677, 0.1174, 0.1725 and 0.2317 at p = 0.025, 0.035, 0.045 and
  0.055, against the 32-to-4 figures 0.00157, 0.00507, 0.01162 and 0.02181
  (review finding R11), because registers that begin to wait together are
  taken at two per cycle (Ingress chapter, Holdback). `test_holdback`
  (ingress), `eight_offers_at_once` (ingress) and `test_holdback_at_ports`
  (top level, p = 0.025 and 0.035, held shares 0.0720 and 0.1287 on
  5eea391) are expected failures. Before this landing the count was taken
  at the concentrator's boundary, which matched the figure by
  construction, and the README reported it as met. A concentrator that
  decides all four winners of a set in the cycle it enters, with one round
  robin for all ports (a349966), met the figure at all four loads (ratios
  0.980, 0.964, 1.041 and 1.093) and the wait bound (at most 31 other
  grants), but under full load it hands the assembler 32 streams in turn,
  where the assembler takes 1.2 copies per cycle (interface
  specification, Packets and sequences), and `test_goodput_lossy_short`
  fell from 1.47 to 1.200 / 1.197 events per cycle against the target of
  1.4, `test_r1_multicast_full_rate` to 0.872 flits per cycle on the link
  and the overload cases no longer reached their overload. It was taken
  back. Meeting both needs an assembler that keeps its rate with 32
  streams in turn, which was not built.
- Concentrator fairness: `alternating_offers_starvation` and
  `full_queue_wait_bound` are expected failures. With offers alternating
  by cycle and a read side that frees entries in every other cycle, the
  credits come to one parity of sets and the registers offered in the
  other parity wait for thousands of cycles (16 of 32 ports took 3 or 4
  entries in 4,000 cycles, waits up to 3,995 cycles), against the bound of
  the interface specification (Ingress). The concentrator alone, with the
  queue full and zero to two entries freed per cycle at random, lets a
  request wait through 79 other grants against 62. Three changes met the
  bound and were taken back. Losers that sat out the next set only when
  the second stage could take them cut the short lossy goodput run to
  1.318 / 1.427 events per cycle. A starving flag per register (set after
  31 other grants while it waits, so that after a set with a limit of two
  or less it does not sit out and is searched first) cut it to 1.323 /
  1.192 with refusals for room before the tick-close hold. With the hold
  the same flag (726787f) passed every ingress case (at most 49, 52 and 41
  other grants in the three starvation cases) and gave 1.420 / 1.430
  against 1.474 / 1.464 without it, with no refusal, but `make synth`
  failed at full size by -143 ps in 144 endpoints of the concentrator
  (the grant count of the set added to the wait counts, `carry_limit_q`
  to `wait_q`), so it was taken back too. A wait count that adds the
  registered grant count of the cycle before would take the adder off
  that path, at one cycle more of wait; it was not built. Why the flag
  filled the reorder buffers without the hold was not found.
- `test_resync_software_held` (RESYNC of a for b and for a itself in
  back-to-back writes under traffic) and `test_resync_software_crossing`
  pass with the scoreboard's wire check of the pair state on the merged
  RTL of this landing (Verilator), so their marks are off. Before
  207f02f, data packets already chosen for sending when a pair restarted
  (in the scheduler's queues, being read or waiting in the framer) still
  left while the pair was down, most with the new pair epoch and the old
  run's sequences. A probe of the link ports (seed 1, Verilator) found 13
  such packets in this test and 7 in `test_resync_software_crossing`, 12
  and 6 of them with the new epoch before the sender's first resync
  message after its restart. Since 207f02f the framer drops a data header
  whose pair is down or has gone down since its read. The same probe on
  207f02f finds no data packet granted on a pair that is down and none
  with the new epoch before that message (1,434 and 1,427 data packets),
  and every stream of the new runs starts at sequence 0 with no sequence
  skipped. The probe is not part of the suite, and the scoreboard does
  not check the pair state of a sender. On an earlier RTL, after the
  pair came up, b's stream from core 29 to a went from sequence 3 to 5.
  This fits the same fault, by reasoning only (no trace was read): an
  old packet taken into the new run with the new epoch is acknowledged
  by the receiver, and that acknowledgment frees the new packet of the
  same sequence before it is sent. Both pairs come up, STAT[41] reads 2
  at a and 1 at b, and the scoreboard excuses the events of packets that
  a restart freed unacknowledged when the sender logged RESYNC_LOSS for
  the receiver. Whether the second write reaches the resync unit's
  held-request cover point was not measured. The scoreboard's
  wire check of the pair state (next item) fails both tests on the RTL
  before 207f02f.
- Tick-close across a restart: a build whose pair restarts before its
  header is finished is dropped unsent and built again from the new run
  after `TC_RESEND` cycles (60d5037). `tclose_restart_mid_build` (transmit
  unit) fails on the RTL before it, where the tick-close left 168 cycles
  after the restart with 31 of its 32 sequences read in the old run, and
  passes on it. The top-level tests have no case that restarts a pair
  during a build, so the receiver's side of this was not run.
- Control packets and tick-closes across a restart: the resync unit marks
  a pair as restarting from its epoch change until both walks have
  rewritten its contexts. Control items and SKIP requests carry the pair
  epoch they were built in, and the control generator drops one of an
  earlier epoch or to a restarting pair unsent. No tick-close build starts
  for a restarting pair, and one built or waiting for the link is dropped
  unless it has started to leave. The item's epoch tag has 4 bits, so an
  item waiting through 16 restarts of its pair would match again; each
  restart needs a handshake through the control generator, so this was
  judged not to occur (by reasoning, not run). A control item or finished
  tick-close is also dropped when the pair epoch changes through a
  handshake without a restart, which the receiver would drop as a wrong
  epoch anyway (not run). No receive-unit test checks that items are not
  queued while a pair restarts or that its RNR causes are cleared; the
  top-level restart cases below see only the packets that leave.
- The scoreboard checks at each link port that no
  data leaves on a pair from its restart until the sender is up: data with a
  new pair epoch before the sender's first resync message after the restart,
  data after that message and before an RS_ACK with the sender's reset id or
  an RS_CONF has reached it, and a new run's stream that does not start at 0
  or skips. In both tests a sends b a data packet with epoch 4 and an
  old-run sequence before its RS_REQ (cycles 6,740 and 6,742, on both
  simulators), and an earlier trace showed b doing the same during its own
  restart. The other 14 resync tests pass with the check. Copies lost when a pair goes down are
  now excused only for a reset instance's own copies, for packets that a
  restart freed unacknowledged or unsent when the sender logged RESYNC_LOSS,
  and for a sender that logged EP_SILENT for the receiver, whose silence
  failure frees the same slots first (`test_resync_own_traffic`). Data of a
  restarted sender with the old epoch before its first resync message is
  taken as sent before the restart, because the restart's latency is not
  specified.
- `test_tick_not_held_by_later_close` (data delayed 600 cycles in the
  network, every copy of a's packets of tick t + 1 dropped for 1,200
  cycles) passes on the merged RTL of this landing (Verilator). Before the
  tick-close hold, b released bin t + 1 8,944 cycles after the packets and
  tick-close that tick t needs had arrived, against the test's bound of
  200. Only one later tick-close waits per peer, so a release that lags by
  two ticks is still judged against a later one (see the tick-close hold).
- Checks: every top-level test bounds STAT[17], STAT[20], STAT[26] and
  STAT[43] from the times at the link ports. STAT[17] and STAT[20] are
  exact where the receiver sent no RNR, STAT[26] where no retransmission
  could have been either an expiry or a NAK's and no acknowledgment came
  within 64 cycles of a deadline, and STAT[43] is checked as zero without
  an RNR or restart. With RNRs, STAT[17] and STAT[20] are only bounded
  (the overload cases ran the bound and passed) and STAT[26] and STAT[43]
  keep the lower bound of their sum, and after a pair restart or a reset
  of one side none of the four is bounded. The specification did not
  give the rules that would make them exact: how admission counts reorder
  blocks and the latency from the link port to it, when the timer starts
  and the latency from an acknowledgment to it (taken as at most 64
  cycles), and the latency of an RNR to the send side. The specification now
  gives these latencies, but only while nothing else waits, with no upper
  bound under load, and not the close time of a packet, which starts the
  timer when U = N, so the four stay bounded: exact figures still need upper
  bounds on the admission decision, the acknowledgment to the timer, the
  wheel's compare and the RNR to the send side. The rate, reset,
  layout-size, most resync and 14 of the memory error tests have not run
  with the record in every test yet (verification chapter). STAT[4]
  and STAT[38] are exact only in the single-stream failure cases, and
  STAT[4] is bounded from below for streams that fail under traffic from
  every core. The exact STAT[4] counts a packet closed on a failed
  stream, a reading of the specification. The tick-close record, timer
  wheel and multicast double-bit cases are hit wherever the next write
  lands, at two seeds each; the other memories also have cases aimed at a
  set word.
  The resync tests accept a lost event in a tick delivered with the error
  flag when its source had not closed the tick before it at the receiver
  64 cycles before the first beat. The scoreboard cuts the tick-closes of
  a receiver that restarts at the arrival of the new request, or at the
  start of the `RESYNC` write, and still judges a tick whose first beat
  comes within 16 cycles by the tick-closes before the cut, since neither
  the restart's latency nor the release's is specified. A bin is judged
  while the bin before it drains, so a first beat that follows the last
  beat of that bin within 16 cycles is judged by the tick-closes that
  counted at that bin's first beat. This widens the check: a release
  decided just after a restart on state the restart should have cleared
  would pass when the bin before it was still draining across the cut.
  The scoreboard keeps no tick-close that arrives while the receiver's
  pair with its sender is down, from the receiver's reset, `RESYNC` write
  or the arrival of the new request until an RS_CONF, or an RS_ACK with
  its own reset id and the kept bit set, arrives there. The receiver's own transition to up comes a
  few cycles after that arrival, so a tick-close right behind it is kept
  by the scoreboard and may not be by the design.
- Peer failure during set-up: the tick timeout runs whether or not
  `CTRL.ENABLE` is set, and the interface specification does not say
  otherwise. With `TICK_TIMEOUT` written before a configuration that
  outlasts it (2,000 cycles in the resync cases, where the table writes
  wait for the init sweep), every peer fails before the block is enabled
  (cycle 9,522 in `test_reset_block_old_closes`, on tick 1004). Because a
  tick-close taken while the pair is down is not kept, such a peer
  rejoins only with its first tick-close after the pair is up, and the
  bins released until then carry the error flag. No event is lost by
  this, because data from the peer is dropped while the pair is down.
- Peer failure over half the tick range: ticks are compared modulo 2^16,
  and a failed peer rejoins only with an applied tick-close after the tick
  it failed on. Once it has been failed for 32,768 ticks or more, a
  current tick-close no longer counts as after that tick, so the peer
  stays failed for up to 32,768 more ticks, and bins are released without
  waiting for it. The same range makes the applied tick-close of a failed
  peer that has applied none for 32,768 ticks count as a close of the
  judged tick, so bins released then carry no error flag for it unless one
  of its contexts is blocked. Both were found by reading the tick-close
  unit and were not run. Telling a tick-close applied since the failure
  from an older one takes more than the tick number, which is all the
  unit is given.
- Proofs (Formal proofs chapter): `make formal` proves the FIFO, the error
  log, the transmit credit counters, the reorder block lists, the ingress
  queue, the assembler's input window, the retransmit slot states on a
  directory of 64 slots, and the send window and the on-wheel bit one
  context update at a time. The live count per stream of the window query
  (task `count` of the slot proof, run by naming it) passed its base case,
  but its induction step gave no answer in 72 minutes (2,218 s of solver
  time) and was stopped, so the count is checked by assertions in
  simulation only, at three streams per cycle. The assembler's packets are
  proved by induction at two open assemblers, two streams, four slots and
  packets of six events, with the input window replaced by a queue of two
  and the CRC left free; the rows and descriptors are checked by a bounded
  run of depth 12 only, which covers the first full packet. The timer
  wheel's lists are proved at eight slots and four streams without memory
  errors. The context pipeline's forwarding has no proof and is checked by
  assertions in simulation only. The reorder proofs leave out RAM errors
  and the sweep, and prove the store at two bins and four blocks, where
  the free list is never used, and the free list apart at eight blocks.
  The ingress proofs leave out the tick markers and take the port
  registers and credits of `thr_ingress` as a copy in the wrapper. The
  transmit credit proof counts a flit when the framer loads it, one cycle
  before the port.
- Wheel rebuilds in a row: the wheel itself now counts the entries
  queued before a flush instead of tagging them, so flushes back to back
  or a few cycles apart drop them all (`flushes_in_a_row`, and the wheel
  list proof without its rule on flushes). The wheel's unit checks are
  now excused only from an uncorrectable wheel error to the next flush,
  and the wheel head, wheel link and send context double-bit cases pass
  with them at full size (Verilator, RTL of 78d45d1). The rebuild sweep of the send
  contexts decides which streams to put back by a one-bit generation in
  each context word, so since 71da3a2 a rebuild asked for while a sweep
  runs waits until the sweep has ended. Before that, two rebuilds before
  the sweep reached a stream left it off the wheel with its on-wheel bit
  set. `ecc_rebuilds_in_a_row` (send unit, a context error a few cycles
  after a wheel error) fails on the RTL before 71da3a2, with no stream
  resent, and passes on it. A held rebuild leaves a damaged wheel in use
  for up to one sweep (2,048 cycles at full size), during which a damaged
  list can still hand out streams (by reasoning, not run).
- A cumulative acknowledgment more than 32 past U, which only a faulty
  peer can send, releases a range of up to N - U - 32 sequences that the
  new-data queue walks one per cycle (found by the window proof).
- `make model`: the window and tick-close runs use a window of 3 (reason
  in the protocol model chapter); the resync run took 166 s of its 300 s
  limit at a load average of 40, and the drain run 232 s at a load average
  of about 28. The drain model checks loss with one lost data packet, and
  its timers are free, so it cannot show a stop that needs pauses to
  follow each other at set times.
- CI time: the full `.ci/run` of this landing (a fresh clone of 4b462cd,
  empty HOME, 8 cores, no other work on the machine) passed in 2,570 s,
  past the 30-minute aim: `make test` took 2,217 s (305 passed, 2 long
  runs skipped), `make mutants` beside it 30 of 30, and the team
  simulator's 143 items 2,304 s beside it (141 passed, 2 skipped). The
  tests and the RTL are those of aa595a7, whose run passed in 1,727 s
  (`make test` 1,536 s) on the same kind of machine, so the difference
  lies in the machine's speed on the day; it was not traced further.
  A two-core run of `.ci/run` on a fresh clone of aa595a7 (the tests of
  this landing), pinned to two cores of the machine while a layout ran on
  the others for its first half hour, passed in 5,212 s: 334 s for lint,
  elaboration and the proofs and 4,863 s for `make test` (305 passed, 2
  skipped), inside the 120-minute limit. CI on fewer than eight cores runs
  neither the mutants nor the team simulator, because with them a
  two-core run of 031256d took 8,735 s, past the limit.
- CI time, known costs left: every top-level test starts with the
  bring-up of the pair, 5,519 cycles at full size, which is more than
  half of a short test. At the start of `make test` on 8 cores each of
  the six workers builds with four compile jobs, so the machine is
  oversubscribed until the builds end. The recovery and throughput
  modules stay whole, because each writes one results table for all of
  its tests. The mutant table still names whole test modules, and the
  judge stops at the first failing item (`-x`), which is the first
  killing test in the order of the file and not always the shortest.
- Coverage comes from `make test`, over the unit, receive-path and
  top-level tests together, and `make coverage-report` (in CI) checks it
  (99.6% of lines, 99.0% of branches in the CI run of 2c97abe). Six cover
  points were not hit: the reorder row write waiting for a block, the
  software-held resync, the control generator's drop of a stale
  acknowledgment (`ack_dropped`), full read tags of the tick-close
  builder, and full new and retransmit queues of the scheduler.
  `test_resync_software_held` aims at the held request and
  `test_tick_close_two_markers` at the read tags from the ports, and
  neither hits its point. No stimulus was written for `ack_dropped`. The
  scheduler's queues hold every slot number once and cannot fill, and a
  row waits for a block only when the free stack runs dry, which the
  admission limit prevents (by the transmit and reorder chapters), so no
  stimulus was written for these three.
- Mutant m17 stays waived on a reading. No test can see it, because every
  read of the mutated default is qualified, and an induction proof of the
  whole assembler with the affected signals left unmatched ran out of
  memory under a 6 GB cap. At the size of the packet proof the same
  induction, with those signals hidden on both sides, gave no answer in
  47 minutes, likely because two copies of the flit CRC lie
  behind the qualifier (Mutation testing, Known issues).
- The `duplicates` report lists pairs that are the same only in shape
  (port lists of split units, package structs, Murphi declarations that
  rumur cannot include, unit tests that set different knobs, the formal
  stand-in of the assembler's window, whose port list is that of the unit
  it replaces, and the pointer and counter blocks of the split send
  directory beside those of other units). Repeated
  code that was not merged: the two halves of the assembler's eviction search, and the macro
  instance blocks and address split of the two RAM wrappers (reasons in
  the verification chapter).
- Restart cases (`cocotb_top_restart`, full size, Verilator) run with two
  scoreboard checks that only these tests turn on. One judges every
  tick-close by the rule of Ticks (interface specification), and the other
  fails a SACK, NAK, piggybacked acknowledgment, SKIP or TC_ACK with the new
  pair epoch that names sequences or tick-closes the new run has not seen,
  and a packet with the old epoch that leaves after the pair came up with
  the new one. The rest of the suite has not been run with them. All eight
  pass on the RTL of this landing (`make test`). On 5eea391
  `test_restart_stale_ack`, `test_restart_stale_skip`,
  `test_restart_close_reads`, `test_reset_block_old_closes` and
  `test_late_rs_ack` fail, and `test_close_light_lossless` fails on the RTL
  before the tick-close fix of 50b0c5f. Three cases do not show the fault
  they were written for: `test_close_after_marker` (64-cycle ticks, a tenth
  of the first transmissions lost) passes before 50b0c5f as well, though it
  found the marker gap of e7a0bb6; `test_restart_stale_sack_loss` passes
  on 5eea391, because its stale SACK, held 596 cycles and sent in after
  the new run's first packet was lost twice, did not free that packet,
  for a reason not read; and the tick-close that listed old-run sequences
  of all 32 cores (case D of the restart rule) was seen in one run of
  `test_restart_close_reads` only, whose network then reused the ids of
  freed packets, and not again. The tick-close check excuses a left-out
  core whose sequence matches an acknowledged state of the last 256
  cycles, so an omission near an acknowledgment can pass, and a claim
  still undecided when a run restarts is dropped without a verdict.
  `test_restart_close_reads` drops the old-epoch packets it flags in the
  network so that the run goes on, so its timing after the first flag
  differs from an undisturbed network.
