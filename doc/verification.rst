Top-level verification
======================

The top-level testbench runs two instances of ``thr_top`` (``u_a`` at endpoint 4 and ``u_b``
at endpoint 9) on one clock, joined by a network model written in Python. Every expected value
comes from a transaction-level reference model written from the interface specification. The
testbench reads the design at its ports and through its registers. The one exception is the
sequence-wrap case, which writes two context words through the memory models of the testbench
(see Corner cases).

Testbench
---------

The SystemVerilog wrapper ``tb_pair`` brings the ports of both instances out under the prefixes
``a_`` and ``b_``, with the APB and AXI4-Stream names that cocotbext-apb and cocotbext-axi
expect. It also carries three port assertions per instance: a delivery beat is held until it is
accepted, every output is quiet while ``rst_ni`` is low, and no flit or credit leaves while
``link_down_o`` is high.

The Python side is built from these parts.

=================== ===================================================================
Part                Function
=================== ===================================================================
Packet codec        Event, header and control body layouts, CRC with ``zlib.crc32``,
                    decoding with length, type, reserved-bit and tick checks, and the
                    packet builders of the receive-path bench (one module for both)
Reference model     Ingress checks in order (disabled, tick range, policer buckets),
                    translation through the multicast table and ``SUB_MASK`` with one
                    copy per endpoint, lowest first, source chip and core rewrite,
                    send-stream window and acknowledgment rules, receive-context
                    classes, tick-close and release rules, delivery bins
Scoreboard          End-to-end and wire checks listed below
Network model       One router port per instance, routing by ``dst`` (so a packet to the
                    own endpoint comes back), per-VC credits both ways, delay, drop,
                    corruption (per packet or by flit error rate) and reordering per VC
                    on fixed seeds, the drop of a chosen data packet by stream and
                    sequence, the drop of packets that match a test's rule, and a silent
                    endpoint without an instance (see Endpoint silence)
Wire counts         Packets and flits per instance and direction by type, first
                    transmissions and repeats, corrupted packets, distinct data packets
                    received, for the counter check and the goodput report
Event drivers       One queue per event port, valid raised at random with a set
                    probability and held with stable data until ready
Delivery sinks      ``AxiStreamSink`` per instance with TREADY paused in random runs
Configuration       ``ApbMaster`` per instance
Tick driver         One pulse to both instances, at least 64 cycles apart
=================== ===================================================================

The router keeps its own receive buffer per port and VC and returns a credit to the instance
for every flit it moves out of that buffer. It advertises 32 credits on VC0 and 16 on VC1, or
8 and 5 in the minimum mode. Toward each instance it counts the credit pulses of that instance
from the fall of ``link_down_o``, and it sends a flit only against one of them. While
``link_down_o`` is high it sends nothing, forgets its credits, discards the partly sent packet
of that instance and drops what it still holds to or from it. Every packet taken from an
instance is decoded and its CRC is checked. On a lossless link a bad CRC, a malformed packet, a
flit without a credit, a credit beyond the instance buffer or any traffic while the link is down
fails the test.

Every instance is configured the same way: ``LOCAL_EP``, ``EPOCH`` (the same on both),
``SUB_MASK`` and ``PEER_MASK`` holding both endpoints, and four multicast groups per core
(to b, to a, to both, and one empty entry), then ``CTRL.ENABLE``. The testbench then waits
until ``PAIR_UP_LO`` of each instance shows both endpoints, that is, until the resync
handshake of each pair has ended.

Checks
------

================================ ==============================================================
Check                            Rule
================================ ==============================================================
Exactly once                     Each accepted copy is delivered once to its endpoint, in the
                                 beats of its delivery tick. A delivered event that was never
                                 sent to that endpoint, or a second delivery, fails.
Release order                    The first tick delivered is the first tick number plus one.
                                 Ticks follow in order without a gap.
Release rule                     A tick T is delivered only after the local tick reached T and
                                 a tick-close for T-1 or later arrived from every peer, and
                                 after every packet below the requirement of T-1 arrived
                                 (unless a packet of that stream with a later emit tick arrived
                                 first, which is the refused-packet case).
Beats                            TKEEP is ``ffff``, ``00ff`` or ``0000``, an empty tick is one
                                 beat with TKEEP clear, TUSER is the same on every beat, the
                                 last beat has TLAST and the error flag is clear.
Stream order                     The events of new packets on a stream are exactly the
                                 accepted copies in acceptance order, with the emit tick of
                                 their acceptance. Sequences are consecutive from zero.
Window                           A new sequence lies less than 32 after the oldest sequence
                                 not yet acknowledged on the wire.
Retransmission                   A repeated sequence carries the same events and emit tick.
Restarted pair                   No data packet leaves on a pair from its restart or reset
                                 until the sender is up, and the new run's streams start at
                                 sequence 0 with the epoch of the handshake (Resync tests).
Acknowledgments                  A cumulative acknowledgment or SACK bit never covers a
                                 packet that did not arrive, a NAK never names one that did,
                                 and a tick-close acknowledgment names a tick-close that
                                 arrived.
Counters                         Every ``STAT`` counter (0 to 44), ``CORE_DROP`` of every core
                                 and the free retransmit slots in ``FREE`` match the model and
                                 the wire at the end of every test (see below).
Progress                         A test fails when no event transfer, flit or delivery
                                 happens for 20,000 cycles.
================================ ==============================================================

Statistics counters
~~~~~~~~~~~~~~~~~~~

The counters are read once the test has drained: the tick pulses are held and the link must be
idle for 1,500 cycles, so no increment is in flight. The expected values are these.

===================================== ============================================================
Counter                               Expected value
===================================== ============================================================
0 events accepted                     Transfers at the event ports
1, 2, 3                               Drops, copies and empty bitmaps of the reference model
4 packets closed                      Data packets with a new sequence on the wire from the instance
5 data sent                           Every data packet from the instance
6 retransmissions                     Data packets whose sequence was sent before
7, 8                                  Control packets and flits from the instance
9 packets received                    Packets into the instance less those the network corrupted
10 flits received                     Flits into the instance
11 rx CRC                             Packets into the instance that the network corrupted (a
                                      flipped bit always breaks the CRC, which is checked first)
17 + 18 + 19 + 20                     Intact data packets into the instance less packets accepted
21 packets accepted                   Distinct intact data packets into the instance
22 events delivered                   Events delivered, from the scoreboard
26 + 43 expiries                      At least the retransmissions less the packets named by NAKs
                                      into the instance (an expiry while paused sends an exempt
                                      packet again and counts in 43)
27 to 32, 35, 36, 39, 40              Packets of each type on the wire, into or out of the
                                      instance
33 ticks released                     Ticks delivered
34 ticks with error                   Ticks delivered with the error flag
37 stream failures                    Streams failed by the silence model (see Endpoint silence)
38 events dropped on failed streams   Copies for a silent endpoint that never reached it
43 expiries while paused              Zero without an RNR into the instance or a pair restart
44 endpoints failed for silence       Spells of silence of the silence model
12 to 16, 18, 19, 23 to 25, 41, 42    Zero
===================================== ============================================================

Whether a data packet that was not accepted was a duplicate or was refused is not visible on
the wire once the receiver has refused one, so 17 and 20 are then checked against the bounds
below and as a sum. Packets sent again at the end of an RNR pause
are not retransmissions, so once an RNR has reached the instance 6 is checked only as an upper
bound. A test may set the value of a counter it knows exactly (the duplicate case sets 17).
A silent endpoint is sent tick-closes and SKIPs without end, so the link is taken as idle when
only packets to it move, and a counter then may read anything from the value expected before
the counters are read to the value expected after. Whether a packet that closes on a failed
stream counts in ``STAT[4]`` is not specified, so ``STAT[4]`` is then only bounded below by the
new data packets on the wire.

Every top-level test also keeps a record of the times at both link ports (the arrivals and
acknowledgments of each receive context, the RNRs of each pair, the sends and NAKs of each
stream, and the cycle at which each copy was accepted at its event port), from the reset of its
run (``dv/model/counters.py``). It bounds four more counters from the specification's rules,
and a bound whose two ends meet is an exact figure. A resync request after the first data
packet restarts sequences that the record cannot tell from the old ones, so the four bounds are
not checked in a run with a pair restart or a reset of one side. Every bound is written with
the value read to ``build/results/counter_bounds.txt``, with ``(exact)`` where the ends meet.

=========================== ===================================================================
Counter                     Bound
=========================== ===================================================================
17 rx duplicate             Each packet is accepted at one arrival, so at most every arrival
                            but one is a duplicate. At least the arrivals at or after the first
                            acknowledgment from the receiver that covers the packet are
                            duplicates, and so are the arrivals after one that came later than
                            the receiver's last RNR to the sender, because a refused packet is
                            always followed by an RNR to its sender. Without an RNR sent the two
                            ends meet.
20 rx no room               Zero when the receiver sent no RNR, else the sum less 17.
26 timeouts                 At least the retransmissions that no NAK explains (a NAK explains a
                            retransmission when it names the packet and arrived after the
                            packet's previous send). At most these, plus the retransmissions
                            that a NAK explains of a packet whose predecessors were all
                            acknowledged at the link port by then (an expiry sends the packet
                            at U) and whose timer could have run out, plus one expiry for each failed stream, plus one for each
                            acknowledgment that moved U, and each first send of the packet at
                            U, at which the timer could have run out. Checked when no RNR
                            reached the instance and no pair restarted.
43 expiries while paused    Zero under the same conditions.
=========================== ===================================================================

With the record in every top-level test, the basic, recovery, corner, goodput and model-case
modules, the silence, peer-timeout, stream-failure and stale-SACK tests,
``test_ecc_double_bit_rx_ctx`` and the cases by reasoning passed on Verilator (RTL of 91763ae),
but for the expected failures. The rate tests, the reset, random-start and review finding R2
tests, the layout-size runs, the other 18 tests of ``test_top_fail`` and the other 14 memory
error tests were not run with it. The five overload cases that send RNRs (``test_rob_overload_short_leads``,
``test_rob_overload_tick_timeout``, ``test_rob_full_retransmissions``,
``test_rob_overload_drops_1`` and ``test_rob_overload_drops_10``) ran the ``STAT[17]`` bound
with RNRs and held it; that run came before the bounds were written to the results. A later run
of ``test_rob_overload_short_leads`` alone read 99 at b within 37 to 786, with ``STAT[17]`` and
``STAT[20]`` at 786 together, so the bound with RNRs is loose. In the 20 readings that were kept (recovery, silence and the cases by
reasoning), ``STAT[17]`` was exact every time (none with an RNR) and ``STAT[26]`` 10 times; the
others lay inside bounds such as 32 to 64 (read 32, ``test_timeout_recovery``), 16 to 24 (read
16, silence) and 10 to 62 (read 21, ``test_markers_hold_ports``). Counting a NAKed packet at U
only when its timer could have run out made the three NAK recovery readings of a exact (0
within 0 to 8, 0 to 12 and 0 to 8 before). Earlier, in the memory
error tests, ``STAT[26]`` was exact at 0 in the cases without loss. The wheel cases read 1, 1, 1 and 3, the
low end of bounds whose high ends lie between 73 and 91, because with ``BASE_TIMEOUT`` 300
many acknowledgments arrive after the timer could have run out. The receive context cases read
126 and 129 within 91 to 375 and 95 to 394, and ``test_stream_clear_under_traffic`` 235 within
170 to 501, both with ``BASE_TIMEOUT`` 64, below the round trip. An upper bound that also
required the expiry to fall within 64 cycles before such an acknowledgment (the recovery target)
would be tighter, but a wheel error delays expiries by its sweep, and it was not tried.

The timer could have run out when ``BASE_TIMEOUT`` less 64 cycles had passed since the later
of the last acknowledgment that moved U and the acceptance of the last copy of the packet at U,
which closed no earlier. The 64 cycles allow for the latency from the link port to the timer
and the 8-cycle slots of the wheel, which the specification leaves free. The bound of 26
therefore becomes exact only when no NAK explains a retransmission and no acknowledgment or
first send came close to a timeout. Which arrival of a packet a receiver refused for room, and
which of its retransmissions followed an expiry when a NAK also named it, is not visible at the
link ports, so these counters are bounded rather than exact in the runs with RNRs or NAKs.

The specification now gives the admission, timer and control intake latencies (Reorder buffer
and release, Retransmission, Receive path), but each only while nothing else waits, with no
upper bound under load, so the record keeps its bounds. An exact ``STAT[17]`` and ``STAT[20]``
with RNRs needs an upper bound on the decision latency of a data packet (t + 10 holds only
while the receive contexts have no other work). An exact ``STAT[26]`` needs upper bounds on
the latency from an acknowledgment to the timer (t + 7 or t + 8 while nothing waits) and on the
wheel's compare (at least 5 cycles after its slot), and the close time of a packet, which sets
the deadline when U = N but is not seen at the ports. An exact ``STAT[43]`` needs the same
compare bound and an upper bound on the latency of an RNR (t + 5 while the control channel is
idle). The earliest latencies would narrow the 64-cycle allowance from one side only. The record
was not changed, because no run of every top-level test could be made with such a change.

Tests
-----

The tests run in ``make test`` through pytest. Each cocotb module is built once per build size
and its tests run in one simulation with a reset between them. The suite runs at the full size
(32 cores, 64 endpoints, 2,048 streams). ``test_top_basic_layout`` and ``test_top_reset_layout``
run the basic and reset modules again at the layout size (8 cores, 32 endpoints). The test
files of one size share one build folder, and the first worker to reach it builds while the
others wait. Seeds are fixed in each test.

================================== ========================================== ==================
Test                               Stimulus                                   Covers
================================== ========================================== ==================
test_unicast_multicast             Random valid at 0.3, 60 events per         Exactly once,
                                   group per instance: to the peer, to the    multicast, own
                                   own endpoint and to both                   endpoint
test_all_cores                     Every core offers 30 events to both        Concentrator and
                                   endpoints at once                          translation at load
test_many_streams                  Every core, every group, 1 to 8 ticks      Many streams
                                   ahead
test_ticks_ahead                   Events 1 to 63 ticks ahead, ticks every    Reorder window
                                   150 cycles
test_delivery_backpressure         TREADY low for 60% of the cycles in        Backpressure
                                   runs of 1 to 40
test_minimum_credits               Router advertises 8 and 5 credits and      Credits at their
                                   drains at half rate                        minimum
test_tick_wrap                     Ticks from 65,530 through zero             Tick wrap
test_top_random_init               test_unicast_multicast with flops          Reset from random
                                   started from random values                 state
test_reset_mid_traffic             Both instances reset under traffic, an     Reset in
                                   APB access on both and an event offer in   mid-traffic, first
                                   the first cycle after reset, new epoch     cycle after reset
test_apb_access_held_across_reset  Resets of 1 to 6 cycles falling in the     APB access held
                                   first access cycle of a read of STATUS on  across a reset
                                   a and a write of LOCAL_EP on b, under
                                   traffic, with the access held by the
                                   master
test_r2_tick_with_64_open_packets  All 32 cores of both instances offer one   Review finding R2
                                   event to both endpoints for the next
                                   tick, 6 to 40 cycles before the pulse
                                   (64 open packets)
test_r1_multicast_full_rate        Every core of a offers 300 events to both  Review finding R1
                                   endpoints, link of a must carry at least
                                   0.9 flits per cycle
test_throughput                    Every core of both instances offers 300    Link and delivery
                                   events to the peer; table of rates         rates
test_goodput_lossy_short           As test_goodput_lossy, 20,000-cycle        Goodput target
                                   window
test_nak_recovery_light            Every core of a offers to b and of b to a  NAK recovery
                                   at 0.02 per cycle; one data packet from a  target, light
                                   to b dropped, eight times                  traffic
test_nak_recovery_control          As above, with b offering at 0.3, a        NAK recovery
                                   acknowledging every packet and a tick      target, review
                                   pulse placed at each NAK; 12 times         finding R4
test_nak_recovery_new_data         As test_nak_recovery_control, with every   NAK recovery
                                   core of a offering every cycle; eight      target, new data
                                   times                                      waiting
test_timeout_recovery              ``BASE_TIMEOUT`` 400; three full packets   Timeout recovery
                                   on a fresh stream, the last one dropped;   target
                                   once for each of cores 0 to 31 of a
test_tick_close_behind_closes      Bursts of 4 to 100 events per core of a    Protocol model
                                   to both endpoints, tick pulse 8 to 60      rule, tick-close
                                   cycles into the burst; eight times         reads behind closes
test_stale_tick_close              Control packets from b to a dropped for    Protocol model
                                   60 ticks from tick 65,530 through the      rule, newest
                                   wrap, tick periods 64 and 500 cycles,      tick-close re-sent
                                   ``TC_RESEND`` 200, then recovery
test_duplicate_after_release       SACKs from b to a dropped until the copy   Acknowledgment lost
                                   sent on expiry has left a                  after delivery
test_sequence_wrap_gap             Stream preloaded at sequence 65,530, ten   Sequence wrap with
                                   packets, 65,534 dropped                    a gap across it
test_rob_overload_rnr              TREADY of b high in 10% of the cycles for  Reorder overload,
                                   8,000 cycles, every core of a sending      RNR obeyed
                                   1 to 63 ticks ahead
test_rob_full_retransmissions      As test_rob_overload_rnr, with 3% of the   Full reorder buffer
                                   data packets from a dropped                while
                                                                              retransmissions
                                                                              arrive
test_rob_overload_drops_1          As test_rob_overload_rnr, with 1% of the   Overload drain
                                   data packets from a dropped                with loss
test_rob_overload_drops_10         As test_rob_overload_rnr, with 10% of the  Overload drain
                                   data packets from a dropped                with loss
test_rob_overload_short_leads      As test_rob_overload_rnr, with delivery 1  Overload inside
                                   to 3 ticks ahead                           the sizing rule
test_rob_overload_tick_timeout     As test_rob_overload_rnr, with             Outcome beyond the
                                   ``TICK_TIMEOUT`` 1,000 at b, then traffic  sizing rule, and
                                   1 to 3 ticks ahead at the reset value      recovery
test_timeout_release_after_stall   ``TICK_TIMEOUT`` 3,000 at a, b and a model Release after a
                                   sender that obeys RNRs each offer 0.3      peer failure
                                   events per cycle to a, 1 to 3 ticks        beyond the sizing
                                   ahead, ticks every 260 cycles, TREADY of   rule
                                   a low for 14,000 cycles. Each bin within
                                   ``TICK_TIMEOUT`` + 64 cycles of the later
                                   of its pulse and the release before it,
                                   and within 64 cycles of each failure and
                                   of the last beat of the bin before it; one
                                   failure a bin at most
test_timeout_release_long_stall    As test_timeout_release_after_stall,       Count start of
                                   TREADY low for 20,000 cycles, offers for   the peer timeout
                                   8,000 more; expected to fail
test_tick_close_as_of_marker       Every core of a sends to b in every cycle  Tick-close read
                                   for 3,000 cycles, ticks every 300 cycles   (review finding
                                                                              L5)
test_markers_hold_ports            Link of a held, ingress full, one event    Event ports held
                                   stamped per tick on cores 21 to 30         by owed tick-closes
test_tick_close_two_markers        Every core of a to b in every cycle,       Tick-close read
                                   pulses 64 cycles apart, a SACK for every   across two markers
                                   packet
test_rebuild_left_sub_mask         Endpoint without an instance leaves        Rebuild for a
                                   ``SUB_MASK`` of a around its rebuild       departed endpoint
test_acks_during_tick_close_builds A SACK for every packet, pulses 400 and    Acknowledgments
                                   128 cycles apart                           during builds
test_resync_software_held          ``RESYNC`` of a for b and for a in         Held software
                                   back-to-back writes under traffic          request
test_tick_not_held_by_later_close  Data delayed 600 cycles, every copy of a   A tick judged by
                                   packet of tick t + 1 from a dropped for    its own
                                   1,200 cycles after the pulse of t + 2      tick-close
test_slow_ticks_far_ahead          ``make test-long``. Ticks every 3,000      Ticks every few
                                   cycles, events up to 63 ticks ahead        thousand cycles
test_goodput_lossy                 ``make test-long``. Every core of both     Goodput target
                                   instances offers above the link rate,
                                   round trip 540 cycles, one flit in 1,000
                                   corrupted, 100,000-cycle window
test_goodput_lossless              ``make test-long``. As                     Goodput target
                                   test_goodput_lossy without corruption
test_goodput_backpressure          ``make test-long``. As                     Review finding
                                   test_goodput_lossy, TREADY of b high in    R10: refusals,
                                   60% of the cycles                          RNR, no retry in a
                                                                              pause
================================== ========================================== ==================

The full-size suite runs the offers of the layout-size suite with two changes. The throughput
tests offer 300 events per port instead of 1,200, which keeps every port offering through the
measurement window and the total offer as it was at the layout size. The timeout test runs once
for each of the 32 cores.

The network model and the reference model have tests of their own in the network test
directory that run without a simulator.

The throughput tests append their tables to ``build/results/throughput.txt``.

Goodput
~~~~~~~

The goodput runs hold every event port of both instances valid in every cycle, the instance a
sending to b and b to a, with delivery ticks 1 or 2 ahead of the current tick. The tick period is
1,000 cycles and the network delays every packet by 270 cycles each way, a round trip of 540
cycles. In the lossy runs every flit is hit with a probability of 1 in 1,000, and a packet with
a hit flit arrives with one bit flipped. The window starts 2,000 cycles after the first tick.
After the window the offers stop, every accepted event must be delivered exactly once in its
bin, within the cycle watchdog, and the counters are checked. The target is 1.4 delivered
events per cycle into each instance.

The report is written to ``build/results/goodput_NAME.txt`` and gives for each direction:

==================================== ===========================================================
Row                                  Meaning
==================================== ===========================================================
delivered events/cycle               Unique events delivered into the receiving instance
flits/cycle new data                 Flits of data packets with a new sequence on the link
flits/cycle retransmission           Flits of data packets with a sequence sent before
flits/cycle SACK, NAK, RNR, TCLOSE,  Flits of each control type on the link (rows that stay zero
TC_ACK, RS_REQ, ... SKIP_ACK         are left out)
flits/cycle idle                     One less the flits above
events per data packet               Events in new data packets over their number
NAKs, RNRs                           Sent by the receiving instance
expiries, expiries while paused,     ``STAT[26]``, ``STAT[43]`` and ``STAT[37]`` of the sending
stream failures                      instance
refusals                             ``STAT[20]`` of the receiving instance
corrupted packets in                 Packets the network corrupted on the way to the receiver
==================================== ===========================================================

``test_goodput_backpressure`` runs the lossy conditions with TREADY of b high in 60% of the
cycles, so that the delivery port of b carries at most 1.2 events per cycle, less than a offers.
It has no goodput target. It checks review finding R10 under load:

* b refuses packets (``STAT[20]`` of b) and sends RNRs during the window;
* no stream fails in either direction (``STAT[37]``);
* no expiry of a counts as a retry inside a pause: ``STAT[26]`` of a is read every 200
  cycles, and it must not rise between two reads that both lie in a span from 64 cycles after
  an RNR reaches a to ``BASE_TIMEOUT`` (1,024) cycles after its pause ends;
* every RNR from b carries as T a release tick of b, checked as in the overload tests;
* after the window every event is delivered exactly once in its bin and the counters match,
  as in the other goodput runs.

The report adds the RNRs into a, the cycles covered by pauses and their tails, and the
expiries of a counted as retries and as paused. Packets sent again at the end of a pause
appear in the retransmission row, because the wire cannot tell them from retransmissions.

Every goodput run also carries an occupancy probe. About every 250 cycles (every 200 with
backpressure) it reads ``FREE`` (free reorder blocks), ``RELEASE_TICK`` and ``STAT[19]``,
``STAT[20]``, ``STAT[35]`` and ``STAT[36]`` of both instances. Beside them it counts, from the
wire, the events of each data packet from its first intact arrival until its tick is delivered,
per bin, and rounds each bin up to whole blocks of 16 events. While packets are refused this is
an upper bound, because a refused packet counts from its first try. The probe also times the
first tick-close for each tick from the pulse that ends the tick to its arrival, and the loss
recovery of each packet sent more than once, from its first transmission to its first intact
arrival less the one-way delay. The report gives the samples and, per receiving instance, the
blocks that the traffic needs:

  1.75 events per cycle x (delivery lead less half a tick + tick-close latency + one-way delay
  + loss recovery) / 16 + one block per live bin

with the ingress budget of 1.75 events per cycle and the mean delivery lead of 1.5 ticks.
The need is to be compared with the 352 blocks free above ``RNR_THRESHOLD`` and the 388 that a
packet emitted at or after ``R`` may use outside ``ROB_RESERVE`` (register defaults).

Recovery tests
~~~~~~~~~~~~~~

The four recovery tests form ``test_top_recovery`` in ``make test`` and write their tables to
``build/results/recovery.txt``. They time packets at the link ports of a. A flit from a is
timed at the clock edge at which the router takes it, and a flit to a at the edge at which a
takes it, which is the edge after the router drives it. The specification's targets are 32
cycles for NAK recovery and 64 cycles for timeout recovery.

The NAK tests drop the next new data packet of one stream from a to b in the network model,
on the next core in each repetition. The next packet of the stream makes b send a NAK.
The figure is the
number of cycles from the edge at which a takes the last flit of the first NAK from b that
names the dropped sequence to the edge at which the header of the same stream and sequence
leaves a again. A retransmission before any NAK fails the test. In
``test_nak_recovery_control`` and ``test_nak_recovery_new_data`` the tick period is 1,000
cycles and the testbench moves the next tick pulse to 0 to 22 cycles after the NAK leaves b,
which is about five cycles before it reaches a, so that a builds its tick-closes while the
retransmission waits. In these two tests ``ACK_CTRL`` of a is set to ``ACK_COUNT`` 1 and
``ACK_AGE`` 16, so that a sends a SACK for every packet of b.

The timeout test sets ``BASE_TIMEOUT`` of a to 400. For each core of a it offers 42 events to
b just after a tick pulse, which a sends as three full packets with sequences 0 to 2 on a
fresh stream, and the network model drops sequence 2. No later packet exists on the stream,
and the test fails if a NAK for sequence 2 reaches a. The expiry is not visible at the ports.
The timer restarts when the oldest unacknowledged sequence advances, here when the
acknowledgment with cumulative sequence 2 (a SACK or a piggybacked acknowledgment) arrives.
The reference point is the later of two edges, the edge at which the first transmission of
sequence 2 left a and the edge at which a took the last flit of that acknowledgment, plus
``BASE_TIMEOUT``. The test fails unless the acknowledgment is the later edge. The timer
cannot restart before a has taken the acknowledgment, so the cycles that a needs to process
it, which are not visible at the ports, can only make the figure larger than the true
recovery time. The timer wheel resolves the expiry to slots of 8 cycles, so the expiry
carries an uncertainty of one slot either way. The figure is checked against 64 cycles plus
this slot, 72 cycles.

The recovery tests check delivery through the scoreboard and compare the counters at the end
of each test.

Protocol model cases
~~~~~~~~~~~~~~~~~~~~

The two model-case tests form ``test_top_model_cases`` in ``make test`` and write their tables
to ``build/results/tick_close_latency.txt`` and ``build/results/stale_tick_close.txt``. They turn
the two tick-close rules that the protocol model settled into directed cases, and they time
tick-close headers at the link ports in the same way as the recovery tests. The ended tick of
an instance at an edge is the number of its last tick pulse before that edge, minus one.

``test_tick_close_behind_closes`` offers a burst from every core of a to both endpoints, so
that every send stream of a has an open packet and the ingress queue fills, and moves the tick
pulse into the burst. The figure is the number of cycles from the pulse to the header of the
first tick-close for the ended tick to each endpoint. The bound is the sum of these terms:

==================== ================================================================ ==== ======
Term                 Reason                                                           Full Layout
==================== ================================================================ ==== ======
Copies ahead         The marker follows at most the 64 queue entries and one event    96   72
                     per port register, each copied once per subscribed endpoint,
                     two copies per cycle.
Closes ahead         Every open packet closes (one per stream, at most 64), and the   78   27
                     copies ahead fill at most one packet per 14 of them, one close
                     per cycle.
Next-sequence reads  One read per local core and subscribed endpoint.                 64   16
Flits ahead          A data packet of 8 flits in progress and the tick-close to the   13   10
                     other endpoint.
Pipeline allowance   Register stages between the units and control packets ahead,     16   16
                     which the specification does not fix.
Total                                                                                 267  141
==================== ================================================================ ==== ======

``test_stale_tick_close`` sets ``TC_RESEND`` of both instances to 200 and ``BASE_TIMEOUT`` of a
to 30,000, so that no retransmission holds a tick-close back. The network model drops every
control packet from b to a while 60 ticks pass, in rounds of eight ticks 64 cycles apart and
two ticks 500 cycles apart, from tick 65,530 through the wrap. In each tick two cores of a
offer three events each to b. No acknowledgment from b reaches a, and no tick-close from b
reaches a. Every tick-close on the wire, first or re-sent, must name a tick no older than any
tick-close sent before it to the same endpoint, no newer than the newest ended tick, and no
older than the tick that had ended 267 cycles before it (the bound above at full size). In every 500-cycle
tick each instance must re-send a tick-close to the other. The control link then recovers, a
offers four more events per core to b, and the scoreboard and the counters must show every
event delivered exactly once.

Corner cases
~~~~~~~~~~~~

These tests form ``test_top_corner`` in ``make test`` and write their tables to
``build/results``.

``test_duplicate_after_release`` sets ``BASE_TIMEOUT`` of a to 3,000 and drops every SACK from
b to a. One event from core 3 of a to b is sent, b delivers its tick and acknowledges the
packet, and the acknowledgment is lost. The expiry sends the packet again after the tick was
delivered, the drop of SACKs ends, and b must drop the copy as a duplicate (``STAT[17]`` of b is
exactly 1), deliver nothing twice and acknowledge at once. ``FREE`` of a must read 255 free
retransmit slots before that acknowledgment arrives and 256 100 cycles after it.

``test_sequence_wrap_gap`` reaches the sequence wrap without a product switch. It first sends
three full packets on core 1 of a to b, waits until the link is idle with the tick pulses held,
and reads the send context of that stream in a and the receive context in b through the memory
models of the testbench. Their words must be SECDED code words that hold the known N, U, E and
requirement of 3 at the positions the send and receive designs give, which fixes the word
layout. It then writes the send context of core 0 of a to b with N = U = 65,530, and the receive
context of (a, core 0) in b with E and the requirement at 65,530, an empty bitmap and every
other field zero. Ten full packets follow, sequences 65,530 to 65,535 and 0 to 3. The network
drops 65,534, the next packet brings a NAK, and the copy must leave a within the NAK target of
32 cycles. Every event must be delivered exactly once.

``test_rob_overload_rnr`` holds TREADY of b high in 10% of the cycles for 8,000 cycles while
every core of a sends to b with delivery ticks 1 to 63 ahead, ticks every 300 cycles. The
reorder buffer of b must refuse packets and b must send RNRs, or the case fails as not reached.
A pause is taken to start 64 cycles after its RNR reaches a and to end when its stated
length has passed from that edge; RNRs that arrive inside a pause extend it. The specification
gives no time from the link port to the send side, so the 64 cycles are an allowance of the
testbench. A packet already handed to the scheduler may still leave during the pause, and under
overload the new-data queue holds up to the backlog bound of 540 flits, so data keeps leaving
for hundreds of cycles after an RNR. The wire does not show when a packet closed, so the test
fails only on a data packet that leaves inside a pause, holds an event accepted at a after
the pause began, which cannot have been queued before it, and is not exempt. The scoreboard
also requires the first transmissions of each stream in sequence order. Afterwards TREADY is
held high, every event must be delivered and no stream may fail.

The testbench follows the release tick T that a keeps from the RNRs of b as they reach its
link port: a T before the kept one leaves it unchanged, and it is forgotten 1,024 cycles
(``BASE_TIMEOUT``) after the pause ends. A packet whose emit tick lies before the kept T is
exempt and may leave inside a pause, and so may the oldest unacknowledged packet of a stream,
taken from the acknowledgments that reached a up to 64 cycles earlier. For each RNR that raises the kept T (or sets it when none
is kept), every packet emitted between the old and the new T that left a before the RNR and
was not acknowledged within 64 cycles after it must leave again before the pause in force
ends, or be acknowledged by then. Every RNR from b must carry as T a release tick that b held
within 64 cycles before the RNR left: every tick whose delivery began by then lies before T,
and tick T had not begun. ``test_goodput_backpressure`` checks T in the same way. The order
of a resend and the resend of exempt packets not yet sent are not checked.

``test_rob_full_retransmissions`` repeats this with 3% of the data packets from a dropped by
the network during the overload, so that NAKed packets are sent again while b refuses. It reads
``STAT[20]`` of b every 200 cycles and fails unless a retransmission reaches b in an interval in
which the count rose.

Cases found by reasoning
~~~~~~~~~~~~~~~~~~~~~~~~

These tests form ``test_top_reasoned`` in ``make test``, one simulation each, and write their
tables to ``build/results``. Each takes a weakness that the known issues list as found by
reasoning and checks it from the ports.

``test_markers_hold_ports`` keeps every flit of a in the router, so a gets no credit back, its
backlog reaches the bound of 540 flits, the assembler opens no packet and the ingress queue
fills while 21 cores of a offer 100 events each to b. Once no port has taken an event for 300
cycles, cores 21 to 30 each offer one event in turn, one per tick, which their empty input
registers take and stamp, and a tick pulse follows each of them about 100 cycles apart. Every
tick that ends after the last transfer thus has an event stamped in it and owes a tick-close
(a tick in which nothing was stamped owes none, Ticks section of the specification). Core 31
offers nothing, so its input register stays empty. Counting the pulses after the last
transfer, its ready must be high before the first and low from the sixth or the seventh on
until the link resumes: the Ingress section of the specification says six markers pending,
its Ticks section seven tick-closes owed, so both are taken. Core 31 then offers one event, the
router takes the flits of a again, and every event must be delivered once, in its bin.

``test_tick_close_two_markers`` sends from every core of a to b in every cycle for 3,000
cycles with tick pulses 64 cycles apart, the shortest period allowed, and ``ACK_COUNT`` of b at
1, so that b sends a SACK for every packet and the reads of a build span two or more later
markers. For every first tick-close from a to b, each listed core must carry the sequence after
the last packet of its stream emitted in tick t or before, no earlier and none of a later tick,
taken from the emit ticks on the wire. The case counts as reached when a first tick-close for t
leaves after the pulse that ends tick t + 2.

``test_rebuild_left_sub_mask`` adds endpoint 14, which has no instance and never acknowledges,
to ``SUB_MASK`` of a, with ``TC_RESEND`` 300. It first measures four tick-closes from a to b
with endpoint 14 out of the mask (8 events from 8 cores of a before each pulse). Then, eight
times, endpoint 14 rejoins for one tick, its tick-close leaves, and the next pulse is placed
``TC_RESEND`` plus -60 to 60 cycles after that copy, with endpoint 14 written out of
``SUB_MASK`` just before the pulse, so that its rebuild is due or reading. The tick-close to b
for that pulse must leave no more than 8 cycles later than the best of the four without
endpoint 14. The 8 cycles are an allowance of the testbench, since the specification gives no
latency.

``test_acks_during_tick_close_builds`` sets ``ACK_COUNT`` of b to 1, so b sends a SACK for every
packet from a, and every core of a sends to b for 3,000 cycles with tick pulses 400 apart and
then for 3,000 cycles with pulses 128 apart, so that a builds tick-closes most of the time.
The router must never hold a control packet for a for more than 64 cycles in a row for want of
a credit from a, that is, while the control receive buffer of a is full. Internal stalls are
not visible at the ports, so this is the check that acknowledgments keep flowing; the 64 cycles
are an allowance of the testbench, as the specification gives no rate for taking control
packets. The table gives the longest run, the stalled cycles and the worst SACK delay from b's
port to a's in each phase. With pulses 64 apart the run stops on the design's assertion that
``test_tick_close_two_markers`` reaches.

``test_resync_software_held`` writes ``RESYNC`` of a for b and then for a itself in
back-to-back accesses under traffic, so the second request comes while the first restart is
under way (aimed at the ``software_held`` point of the resync unit). ``STAT[41]`` must read 2
at a and 1 at b, the pair with b must come up at epoch 4, and the traffic after it must be
delivered once. The resync packets on the wire are written to the results. It is an expected
failure (Known issues).

``test_tick_not_held_by_later_close`` runs the network with 600 cycles of delay on the data
channel and the default 4 on the control channel, so that the tick-close of tick t + 1 reaches
b before the packets of tick t. Cores of a send to b through ticks t to t + 2, and every copy
of a data packet of a with emit tick t + 1 is dropped until 1,200 cycles after the pulse of
t + 2, first sends and retransmissions alike. Bin t + 1 of b must be released within 200
cycles of the latest of the pulse of t + 1 and, for each peer of b, the arrival of its first
tick-close for t and of every packet before the sequences that it lists. Bin t + 2 must not be
released before the dropped packets that the tick-close of t + 1 lists have arrived. The 200
cycles are an allowance of the testbench, as the specification gives no latency from these
arrivals to a release. The test first checks that the case formed: the tick-close of t + 1
arrived before the packets of t, and these more than 200 cycles before the last dropped
packet. It is an expected failure until the Ticks rule judges tick t by the tick-close of t
alone (Known issues).

Rules checked at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests form ``test_top_rules`` in ``make test``, one simulation each, and write their
figures to ``build/results/rules_<test>.txt``. Each checks one rule of the specification from
the ports and registers at the full size.

=================================== ============================================= ==========================
Test                                Stimulus                                      Rule checked
=================================== ============================================= ==========================
test_tick_timeout_lowered           Tick-closes from b to a dropped; once the     Peer failure, Concurrent
                                    waiting bin of a has waited 2,645 cycles,     requests
                                    ``TICK_TIMEOUT`` is written with 1,069, first
                                    from its reset value, then from 0
test_apb_read_across_reset          A read of ``STATUS`` on both instances whose  APB4 slave, Reset
                                    first access cycle starts a reset of 6 to 1
                                    cycles; the master holds the access
test_stale_sack_bitmap              Four streams of a to an endpoint without an   Protocol rules settled by
                                    instance, 20 packets unacknowledged, U = 0 or the model check
                                    20; a SACK with A = U - 1 or U - 3 and a
                                    random bitmap over U to N-1
test_empty_map_rate                 Every port of a offers 150 events in a row    Multicast translation
                                    to a group whose table entry is empty
test_backlog_bound_held_credits     No tick pulses, the router keeps the VC0      Retransmission (backlog
                                    flits of a; 1, 2 and 3 ports offer to b       bound)
                                    until the ports stop
test_short_resets_mid_traffic       Every port of both offering; resets of 3, 5,  Assertions hold for legal
                                    2, 4, 1 and 1 cycles half a cycle after an    input; exactly once after
                                    edge, each in mid-traffic, then a drain
test_holdback_at_ports              Bernoulli offers from all 32 ports of a to b  Ingress chapter, Holdback
                                    at p = 0.025 and 0.035, b sending a SACK for  (review finding R11)
                                    every packet
test_holdback_at_ports_high         The same at p = 0.045                         Ingress chapter, Holdback
=================================== ============================================= ==========================

The tick timeout test allows 64 cycles from the end of the write to the first beat of the
flagged bin, and expects one PEER_TIMEOUT record for b with the tick before that bin. The
APB test allows PREADY up to 5 cycles after the release of the reset, the 4 cycles of an
access that starts in the first cycle after reset and one more. The SACK test expects
``FREE`` to rise by the number of marked sequences, and to read 256 after a cumulative SACK of
N on every stream. The backlog test takes the waiting flits as 8 x (256 - ``FREE`` - packets
taken by the router), checks on the link that every one of those packets has 8 flits, and
allows 539 + 8n flits for n streams (540 reached, plus one open packet per stream). That is
stricter than the specification's bound, which leaves out the packet that the transmit side
has read and holds for want of credits, so the case is an expected failure. The empty-map test expects 1.9 events per cycle or more over cycles 300 to 2,100 of the offers,
and ``STAT[3]`` and ``STAT[0]`` equal to the events offered.

The holdback test counts, for every transfer at the event ports of a, the cycles until the
port is ready again. The commonest count is that of an event taken at once, and an event whose
ready comes back later is held. The share of held events is compared with the 32-to-4 figure
E[max(K-4, 0)] / E[K]. The run in ``make test`` lasts 5,000, 4,000 and 3,000 cycles at the
three loads, which holds too few events for a 10% check at the lowest load (about 6), so it
also allows three standard deviations of the count. ``make test-long`` runs it for 320,000,
72,000 and 25,000 cycles, about 400 held events each, against 10% alone. The load of
p = 0.055 is not run at the top level: 32 ports at 0.055 offer 1.76 events per cycle, more than
the 1.75 that one endpoint's link carries in packets of 14 events. A hold for any other cause
(a tick marker, a full queue) also counts in this measure.

Both holdback cases are expected failures. The concentrator takes registers that begin to
wait together at two per cycle (Ingress chapter, Holdback), and at p = 0.045 the 1.44 events
per cycle to 32 streams also lie above what the assembler takes with that many streams in
turn (README, Known issues).

Acknowledgment latency and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests form ``test_top_acks`` (full size) and ``test_top_acks_layout`` in ``make test``,
one simulation each, and write their figures to ``build/results/acks_<case>.txt``. The
registers of a keep their reset values (``ACK_COUNT`` 8, ``ACK_AGE`` 128), the gap between two
tick pulses is drawn from 250 to 400 cycles and the network loses nothing. a offers no events,
so it sends no data and no piggybacked acknowledgment.

Two endpoints send to a. One is b, and the other is a model sender at endpoint 14 with no
instance behind it, which a has in ``SUB_MASK`` and ``PEER_MASK`` and b in neither. The model
sender answers the RS_REQ of a as the silent endpoint does. It keeps the events of a core in one
packet until the packet holds 14 or the tick ends, sends each packet as soon as the window of 32
allows, and sends a tick-close that lists every core at each pulse. It sends again what a NAK
lists and, after 1,024 cycles without progress, its oldest packet, with the wait doubled at each
expiry. It does not obey RNRs. In every cycle each sender takes one event with the probability
of the case, on a random core and for a tick one or two ahead. The scoreboard expects the events
of the model sender at a as it expects those of b.

================================ ============================================ =======================
Test                             Stimulus                                     Rule checked
================================ ============================================ =======================
test_ack_latency_per_core        0.2 events per cycle from each sender for    Receive contexts
                                 4,000 cycles, delivery port always ready
test_ack_latency_heavy           The same at 0.4 events per cycle             Receive contexts
test_release_steady_load         0.4 events per cycle from each sender for    Reorder buffer and
                                 18,000 cycles, delivery port of a ready in   release, Ticks, Peer
                                 60% of cycles                                failure
test_ack_latency_per_core_layout The first case at the layout size (8 cores)  Receive contexts
================================ ============================================ =======================

The latency cases record at the router port of a the cycle of the last flit of the first copy
of every data packet, and every SACK, NAK and piggybacked acknowledgment that leaves a. A packet
is covered by a cumulative value after its sequence or by its bit in a SACK bitmap. Its latency
runs from its last flit to the first acknowledgment that covers it. After the offers the case
waits, for at most 2,000 cycles, until b has sent every copy, every packet is covered and none
has come in for 192 cycles. Every context of both senders must have carried traffic and
received a SACK, every packet must be covered, and the largest latency of each context must be
at most ``ACK_AGE`` + 64 cycles, the bound of the interface specification (Receive contexts).
Both latency loads lie within its conditions, at most 0.32 data packets per cycle. The results
give the
packets, the SACKs and the largest latency of every context, and the first cycle at which a
latency passed the bound.

The release case reads ``RELEASE_TICK`` of a back to back and takes a bin as released by the
first read that shows the release tick past it. Every bin must be released within 1,116 cycles
of the pulse that starts its tick. The bin waits for the tick-close of the tick before it and
for the packets that the tick-close lists, which have closed by that pulse. Ahead of the last of
them at the router port of a are at most the backlog of b and one packet per stream of the model
sender, and the router port takes one flit per cycle. The interface specification
(Retransmission) bounds the backlog of b to 540 flits plus the packets that close at the end of
the tick, one of up to 8 flits per stream. That gives 1,052 cycles, and 64 cycles are allowed
for the tick-close and the two pipelines. ``STAT[20]``, ``STAT[23]`` and ``STAT[34]`` of a must
read zero, PEER_FAIL must be clear, the log must hold no PEER_TIMEOUT record and no bin may
carry the error flag. Every case ends with a drain in which the scoreboard checks that every
event is delivered once in its bin. The release case runs outside the conditions of the
acknowledgment bound, because the delivery port is slow, so its results give the latencies
without a check.

Figures on the RTL of this landing (``make test``), largest latency over the contexts of each
sender, b and the model sender:

================================ =============== ==============================================
Test                             Largest latency Other figures
================================ =============== ==============================================
test_ack_latency_per_core        127 / 135       824 SACKs for 939 packets
test_ack_latency_heavy           171 / 142       963 SACKs for 1,292 packets
test_release_steady_load         221 / 182       release at most 430 cycles after the pulse of
                                                 the bin's tick, mean 272
test_ack_latency_per_core_layout 106 / 110       328 SACKs for 408 packets
================================ =============== ==============================================

Resync tests
~~~~~~~~~~~~

The resync tests are part of ``test_top_fail`` in ``make test``. Every instance has both
endpoints in ``SUB_MASK`` and ``PEER_MASK``, so it runs a handshake with the peer and one with
itself. ``TICK_TIMEOUT`` is 2,000 and ``TC_RESEND`` 256 cycles. An instance is reset in
mid-tick for 20 cycles while both instances offer events to both endpoints, and is then set up
again with a new ``RESET_ID`` and ``EPOCH``.

The scoreboard follows each pair through the handshake:

* At the reset of an instance every pair it belongs to is down. The copies that the reset
  instance held, accepted for it or from it before its reset, may be lost but are never
  delivered twice. Copies accepted later, and every copy between the endpoints of a pair that
  a ``RESYNC`` write restarts, must be delivered once unless a rule below excuses them. The
  send streams of the reset instance start again at sequence 0.
* The send streams of the other instance to the reset one start again at sequence 0 with its
  first resync message to it, because a restart ends before that message leaves. If the
  scoreboard saw an unacknowledged data packet on those streams at that point, the instance
  owes a RESYNC_LOSS record with the reset endpoint as id. Acknowledgments of the old pair
  epoch that reach a sender after the pair went down but before its restart still count. The
  same holds for a ``RESYNC`` write, where the writer restarts at once and the peer at the
  arrival of the new request. The copies accepted and not yet sent at that message are carried
  into the new streams, where a leading part of them may be missing, because the restart also
  frees closed packets that had not left.
* The events of the packets that a restart freed unacknowledged, and the copies not yet sent
  at it, are excused when the pairs are up and the sender's log holds RESYNC_LOSS for the
  receiver, and the test reports how many there were and how many of them were never
  delivered. Without that record they must be delivered. The only other excuse is an
  EP_SILENT record of the sender for the receiver, because the silence failure frees the
  same slots before the restart (``test_resync_own_traffic``, where ``SILENCE_TIMEOUT`` of a is
  500 cycles).
* From a restart until the sender is up, no data may leave on the pair. A data packet fails
  when it carries a pair epoch other than the old one before the sender's first resync
  message after its restart, or when it leaves after that message and before an RS_ACK with
  the sender's own reset id or an RS_CONF has reached the sender. Those arrivals are the
  earliest points at which the requester and the answerer can be up. Later data of the pair
  must carry the epoch of its last RS_ACK or RS_CONF, and every stream of the new run starts
  at sequence 0 with no sequence skipped. Data with the old epoch before the first resync
  message is taken as sent before the restart, because the specification gives no latency
  for the restart.
* A packet that arrives with an epoch other than the pair epoch of the last RS_ACK or RS_CONF
  counts as dropped by the epoch check. The epoch of control packets sent on a pair that is
  down is not checked, because a reset instance sends control packets with pair epoch 0 until
  its request opens.
* A tick-close counts for a release only while the receiver holds it. The tick-closes held by
  a reset instance are cut at its reset, and those held by the other instance at the arrival
  of the new request, which restarts the pair there. A receiver that has never been up with
  the reset instance does not restart, so it keeps them. A tick is checked when its TLAST beat
  is taken, and a tick whose first beat came less than 16 cycles after a cut is judged by the
  ticks of the tick-closes that counted before it. The 16 cycles cover the time from the cut
  to the restart (6 to 7 cycles after the start of the ``RESYNC`` write or the arrival of the
  request) and from a release to its first beat (5 cycles), neither of which the
  specification gives. A bin is judged while the bin before it still drains, so when its
  first beat follows the last beat of that bin within 16 cycles, it is judged by the
  tick-closes that counted at the first beat of that bin. A tick-close is recorded only when
  its epoch is the receiver's pair epoch and the receiver's pair with its sender is up. That
  epoch is 0 after reset, ``EPOCH`` from ``CTRL.ENABLE``, the answer's epoch once the answer
  is sent or reaches the requester, and the old epoch plus one after a ``RESYNC`` write. The
  pair is taken as down at the receiver from its reset, its ``RESYNC`` write or the arrival of
  the new request, until an RS_CONF, or an RS_ACK with its own reset id and the kept bit set,
  arrives there, because
  the receiver acknowledges a tick-close taken while the pair is down and does not keep it
  (Ticks). The tick-closes that a reset instance sent
  before its reset keep their ticks but lose their sequences, because the packets of the old
  run are excused.
* A release without the error flag needs a tick-close of every peer in ``PEER_MASK`` by these
  rules, from the reset on and with no grace time after the pairs come up.
* A release with the error flag is not checked against tick-closes, because releases do not
  wait for a failed peer. Bin t+1 may carry the flag only when a peer may have failed by
  ``TICK_TIMEOUT`` when it is released. That is a peer without a recorded tick-close for t-1
  or later that arrived 64 cycles or more before the pulse of t+1 (so it has not rejoined), or
  any peer when the first beat of the bin comes ``TICK_TIMEOUT`` cycles or more after the pulse
  of t. The 64 cycles cover the time from arrival to applied tick-close, which the
  specification does not give.
* When ``PAIR_UP_LO`` of both instances shows both endpoints, the pair epochs are compared with
  the answer rule of the specification. Copies accepted from then on must be delivered exactly
  once in their tick.
* A tick delivered with the error flag may lack a copy only when its source had not closed the
  tick before it at the receiver 64 cycles before the first beat, that is, when by then no
  tick-close of the source for that tick or later had arrived together with every packet it
  required. A required packet counts from its last arrival before the first acknowledgment
  that covered it, because an arrival refused for room is no acceptance and the ports do not
  show which copy was taken. Releases wait for every peer that has closed, so only a failed
  peer can lose copies as late. In test_resync_own_traffic no copy of a to itself may be lost at all.
* At the end ``STAT[41]`` of each instance must hold its restarts, every RESYNC_LOSS owed
  must be in the error log, and a sender that restarted with every packet to the receiver
  acknowledged must not have logged RESYNC_LOSS for it. The cycle watchdog of the testbench
  (20,000 cycles without a transfer, flit or delivery) and a bound of 30,000 cycles for the
  pairs to come up catch a hang.

==================================== ================================================= ==================
Test                                 Stimulus                                          Pair epochs, restarts
==================================== ================================================= ==================
test_resync_one_side                 b reset with ``EPOCH`` 9, traffic both ways       a-b 4, b-b 9;
                                                                                       a 1, b 0
test_resync_own_traffic              As test_resync_one_side, and a offers events to   As above
                                     itself while b is down. None of a's copies to
                                     itself may be lost, and a must not fail itself
test_resync_lost_ack                 As test_resync_one_side, the first two RS_ACKs    As above; the
                                     between a and b lost                              repeats restart
                                                                                       nothing
test_resync_lost_conf                As test_resync_one_side, the first two RS_CONFs   As above
                                     between a and b lost
test_resync_both_reset               Both reset together, ``EPOCH`` 4 for a and 9 for  a-b 9, a-a 4, b-b 9;
                                     b: the requests cross                             none
test_resync_second_reset             a reset with ``EPOCH`` 9, resync, traffic, then   a-b 4 then 5;
                                     a reset again with a new reset id and             b 2
                                     ``EPOCH`` 5
test_resync_two_resets_half_up       a's RS_CONFs lost from bring-up, so b still       a-b 5, a-a 6, b-b 1;
                                     awaits one on epoch 3 when a is reset and         a 1, b 0
                                     answers on 4; b reset once it is up with a
test_resync_stale_data               b's RS_CONFs lost, so only b is up; b's data to   a-b 4, b-b 3;
                                     a held, b reset with the same ``EPOCH`` 3, the    a 0
                                     held packets sent to a before b's new data
test_resync_stale_data_new_epoch     As test_resync_stale_data, b reset with           a-b 5, b-b 5;
                                     ``EPOCH`` 5                                       a 0
test_resync_software_crossing        ``RESYNC`` written on both instances in the same  a-b 4;
                                     cycle under traffic: software requests cross      a 1, b 1
test_resync_late_request             As test_resync_second_reset, with the first copy  a-b 4 then 5;
                                     of a's first RS_REQ held and sent to b after the  b 2
                                     second handshake, then a copy of the current
                                     RS_REQ: b must answer only the second, once
test_resync_epoch_wrap               b's first data packet held in the link, then      a-b 3 after 16
                                     ``RESYNC`` written on a 16 times. A copy sent in  restarts;
                                     after the 15th restart must be dropped by the     a 16, b 16
                                     epoch check, one after the 16th is shown
test_resync_old_epoch_both_reset     b's first packet on core 7 held, both reset, a    a-b 3, a-a 4, b-b 3;
                                     with ``EPOCH`` 4 and b with 3: the held copy is   none
                                     taken into the new run
test_resync_old_epoch_two_resets     b's RS_CONFs lost and its data of epoch 3 held;   a-b 3, b-b 3;
                                     b reset with ``EPOCH`` 5, then with 3: the held   a 0
                                     packets are taken into the new run
test_resync_old_epoch_resync_write   a's RS_CONFs lost and its data of epoch 3 held;   a-b 3, a-a 3;
                                     b writes ``RESYNC`` while a is in reset, a comes  b 0
                                     back with ``EPOCH`` 3: the held packets are
                                     taken into the new run
==================================== ================================================= ==================

The two stale data tests must find every held packet dropped by the epoch check (``STAT[18]``
of a) and none of its events delivered. In the first, a still awaits b's RS_CONF on epoch 3 when
b's new request arrives, so it answers on epoch 4. The specification still lets an old packet
into the new run when its epoch comes round again after both sides were reset, after two or
more resets of its sender, or after a ``RESYNC`` write while a confirmation was awaited. These
cases lie outside the handshake's guarantee, and the three old-epoch tests check that the
answer rule gives the old epoch in each and that the held packets are then accepted, not
dropped: ``STAT[18]`` of the receiver does not rise and ``STAT[21]`` rises by the number of
distinct held packets. In the two-reset case a answers b's second request on its ``EPOCH``
because the confirmation it awaits is on epoch 5. In the ``RESYNC`` case b's own request is
open when a's arrives, so the rule that answers on the pair epoch plus one does not apply,
and b defers nothing because a has the lower id. The new run then uses only the cores that
carried no held packet, because the held packets moved the expected sequence of theirs. In the
both-reset case b's first packet of the new run on core 7 is dropped as a duplicate and its
events are lost, as in ``test_resync_epoch_wrap``.

``test_resync_epoch_wrap`` brings the pair epoch round by 16 restarts, which the specification
also leaves to the rule that no packet stays in the network longer than the time between two
``RESYNC`` writes for the pair. It holds every copy of b's first packet on core 7 (sequence 0,
ten events 50 ticks ahead) during the first run, so none of its events is delivered there, and
b frees it with a RESYNC_LOSS record at the first restart. The test checks that a copy sent in
after 15 restarts is dropped by the epoch check (``STAT[18]`` of a rises, a acknowledges
nothing of the stream) and that one sent in after the 16th is not. In the last run the 16
restarts took 3,238 cycles. a took the copy as sequence 0 of the new run and acknowledged it,
delivered its ten events in their tick although b had given them up, and then dropped b's own
first packet of the new run on that core as a duplicate, so its ten events were lost. Both
effects lie outside the guarantee of the specification, so the test reports them and does
not fail on them.

With the wire check of a restarted pair and the excuse narrowed to RESYNC_LOSS and EP_SILENT,
the 16 resync tests of ``dv/tests/top`` (``-k resync``, Verilator, full size, RTL of 0e3af3a)
gave 14 passes and two expected failures, test_resync_software_crossing and
test_resync_software_held (Known issues). The team simulator gave the same, with the same
failing packets at the same cycles, on the RTL of 4c60cef (the timer wheel change of the send
branch merged). test_resync_own_traffic failed under the RESYNC_LOSS
rule alone: 82 copies from a to b were never delivered, and a's log held EP_SILENT for b and no
RESYNC_LOSS, because the silence failure (``SILENCE_TIMEOUT`` 500) had freed the slots before
the restart. With the EP_SILENT excuse it passes. Of the other top-level tests only
test_stale_sack_after_reset, test_stream_failure, test_silent_endpoint_subscribed and
test_stream_clear_under_traffic ran with the changed scoreboard (Verilator, RTL of 4c60cef),
and they passed.

Before these checks, on the design at the full size, Verilator only, 14 of the 15 resync tests
passed and test_resync_own_traffic failed as expected (``make test``). Every pair came up at the epoch
that the answer rule gives, with the restart counts of the table. A RESYNC_LOSS record was owed
and found in the one-side, lost RS_ACK, lost RS_CONF, second reset, late request and epoch wrap
cases, and on both sides in the software crossing. After the last resync 560 to 2,080 copies
per endpoint were accepted and delivered exactly once (640 or 560 to the receiver and none to
the sender in the stale data and old-epoch cases with one sender). Of these tests only
test_resync_software_crossing was run on the team simulator since the last merges, and it
passes there with the same simulated time as on Verilator.

In the CI run of 14ccaaf, after the send-side silence timer and the other changes were merged,
test_resync_own_traffic and the three silent-endpoint tests passed on both simulators, and
test_resync_epoch_wrap failed on both: a released tick 1002 without a tick-close for 1001
from b. On the team simulator
test_resync_software_crossing passed its checks, but the tick tracker's request handshake check
fired when a restart of the walked peer withdrew its request. The withdrawal is part of the
restart, so the check now allows it.

A probe of the tick tracker of a showed the cause of the epoch wrap failure. a applied b's
tick-close for 1001 at cycle 6,356 and released bin 1002 at cycle 6,384. The test started its
fifth ``RESYNC`` write at cycle 6,385, where the scoreboard cut the tick-closes of b, and the
restart reached the tick tracker at cycle 6,392. The first beat of tick 1002 came at cycle
6,389, after the cut, so the scoreboard judged it by the empty record of the new run. The
release came before the write, so the fault was in the scoreboard. Which of the merges moved
the write and the release against each other was not bisected. A cut now counts for first beats up to 16 cycles later (see above), and the test
passes on both simulators: the 16 restarts took 3,492 cycles, the copy sent in after the 15th
was dropped by the epoch check, and the one after the 16th was acknowledged and its ten events
delivered. With the change every test of ``test_top_fail.py`` passed on Verilator (26 passed,
``python3 -m pytest -n 2 dv/tests/top/test_top_fail.py``) and on the team simulator (the same
command with ``THR_SIM=team``).
With the tick-close builder's cut of superseded rebuilds, the narrower excuse of losses in
flagged ticks and the shared set-up of the failure and silence tests, the transmit unit test
and ``test_top_fail.py`` passed again on both simulators (27 passed on each). No test lost a
copy in a tick delivered with the error flag, so the excuse itself was not exercised.

test_resync_software_crossing was an expected failure after the last merges: b released tick
1001 without a tick-close for 1000 from a. A probe of the wire showed that b took that
tick-close (epoch 3) at cycle 5,919 and began to deliver tick 1001 at cycle 6,147, before the
``RESYNC`` writes at cycle 6,166, and that its TLAST beat came after them. The scoreboard judged
the tick when its last beat was taken, against the tick-closes left after the cut, so the fault
was in the scoreboard. A tick is now judged by the tick-closes that counted when its first
beat came, and the test passes.

The old-epoch tests with one sender keep the tick-closes that the receiver holds from the
sender's earlier runs. The receiver has never been up there, so the sender's new request
restarts nothing at the receiver and clears none of its tick-close state.

Endpoint silence
~~~~~~~~~~~~~~~~

The silence tests form ``test_top_silent`` in ``make test``, one simulation per test at the full
size. The network model gives endpoint 14 a silent endpoint without an instance. The router
takes its packets and returns their credits, and it never sends a SACK, NAK, RNR, tick-close,
TC_ACK or SKIP_ACK. In the first two tests it answers each RS_REQ with an RS_ACK by the answer
rule of an endpoint that has never been up and has no request of its own (kept bit set,
``EPOCH`` 3), so the pair comes up at a and b. In the third it answers nothing.

Both instances have endpoint 14 in ``SUB_MASK``, and two multicast groups more, one to 14 and one
to all three endpoints. ``SILENCE_TIMEOUT`` and ``LOW_MARK`` must read their reset values (16,384
and 32), and ``SILENCE_TIMEOUT`` is then set to 4,096 on both to keep the test short. a and b
each offer up to 0.32 events per cycle to the other and to both, while cores 0 to 7 of a and 8
to 15 of b offer six events each to all three endpoints. The offer stays below the link rate
because a probe with 20 events per core offered whenever fewer than 400 waited saturated the
link, and its releases stalled for up to 2,832 cycles with nothing sent to the silent
endpoint. The exchange goes on until STREAM_FAIL is pending at both, for at most 10,096
cycles. Then each failed core offers four events to endpoint 14 alone, which must be dropped,
and the test drains.

The silence model takes the data packets to the silent endpoint from the wire. A spell of
silence starts with a packet of a stream that has not failed and ends ``SILENCE_TIMEOUT`` cycles
later, when every stream that sent in it fails. A stream that failed sends nothing more. A new
stream's first packet within 300 cycles of the end of a spell fails the test as a stimulus error,
because the wire shows a packet after its slot was taken. The checks are these:

* Neither instance goes 2,000 cycles without a release while the endpoint is silent, which is
  the ``TICK_TIMEOUT`` of the resync tests.
* Each instance logs one EP_SILENT with id 14 per spell.
* The cores that send SKIPs to endpoint 14 are exactly the cores of the spells.
* ``STAT[44]`` counts the spells, ``STAT[37]`` the streams of the spells, and ``STAT[38]`` the
  copies on those streams that never reached endpoint 14. Every other counter and ``FREE`` are checked as
  in the other tests, so every slot must be free at the end.

``test_silent_endpoint_peer`` has endpoint 14 in ``PEER_MASK`` as well, with ``TICK_TIMEOUT``
2,000 on both, and starts the exchange once each instance has released its first bin, which
waits ``TICK_TIMEOUT`` for the silent peer. Each instance must log exactly one PEER_TIMEOUT with
id 14 and have PEER_FAIL and TICK_ERROR pending. Every tick it releases carries the error flag,
because the silent peer closes none, and no bin after the first may come 1,800 cycles or more
after its pulse. ``STAT[34]`` must equal the ticks delivered with the flag.

``test_silent_endpoint_never_up`` runs the first test with an endpoint that answers no request.
By the specification the pair is never up, the silence count stays at zero while the pair is
down, and the held packets to the endpoint keep their slots, so no stream fails and ``FREE``
stays below 256. The test is an expected failure for that reason. The silence model starts a
spell at the acceptance of the first copy for the endpoint as well as at its first packet on
the wire, so it expects the held packets to fail, as the specification at 724c28b has it,
where the count runs while a pair is down.

Memory errors, error log and failed streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in ``test_top_fail`` and ``test_top_ecc`` in ``make test``, one simulation per
test at the full size.

``test_policer`` gives three cores of a a traffic contract: core 0 a peak rate of 1/4, a
sustained rate of 1/16 and a burst of 16, core 1 a peak depth of 4, a peak rate of 1/2, a
sustained rate of 1/32 and a burst of 40, and core 2 the reset rates, so that every event
conforms. Cores 0, 2 and 5 offer at random and core 1 in six bursts of 60 events, 900 to 2,400
cycles apart. Cores 0 and 1 must have police drops and core 5 none, and ``CORE_FLAGS``,
``CORE_DROP`` of every core and every counter must match the buckets of the reference model.

``test_log_overflow_and_masks`` offers 20 events with an empty bitmap from core 2 of a, 40
cycles apart, so that no two reports share a cycle. The log must hold the first 16 as
EMPTY_MAP with their {core, neuron group}, ``LOG_STATUS`` must show 16 entries and an overflow
count of 4, and ERROR_LOGGED and LOG_OVERFLOW must be pending. The test then checks ``irq_o``
after writes of ``INT_ENABLE`` and ``INT_STATUS``. An APB write returns to the test before the
clock edge that ends its access phase, and a signal read after a clock edge shows its value
from before that edge, so ``irq_o`` is read in the ReadOnly phase of the second edge after the
write returns. That is the end of the cycle in which the specification has ``irq_o`` follow the
register.

Each double-bit test arms two flips through ``ECC_INJECT`` in one memory of the instance that
holds it while a offers to b from every core and b to a. It waits until ``ARMED`` clears, and
then until ``irq_o`` rises with ECC_UNCORR enabled, which marks the first read of the damaged
word. A word that is written again before it is read loses the flips unseen, which the
specification allows, so the flips are armed again, up to three times. The test then checks
the outcome below, offers eight more events per core each way, drains and compares the
counters. ``STAT[25]`` must be at least 1 (exact where the table gives a number) and
``STAT[34]`` must equal the ticks delivered with the error flag at each instance. When a
stream has failed under traffic from every core, ``STAT[37]`` must be 1, ``STAT[4]`` is bounded
below by the new data packets on the wire, and ``STAT[38]`` must lie between the copies of the
stream accepted from the cycle at which the failure was seen (``irq_o``) and the copies of the
stream that never left. Packets that were closed but never sent, and those still open at the
failure, are not visible on the wire, so neither is exact there.

Each test runs its cases in one simulation, one case for each seed or hit point. The tests
under traffic from every core run two seeds each (71 and 131, 77 and 137, 79 and 139, 81 and
141, 83 and 143, 87 and 145), except ``test_ecc_double_bit_retx_desc`` (73),
``test_ecc_double_bit_send_ctx`` (75) and ``test_ecc_double_bit_rob_data`` (85), whose memories
the single-stream and row cases cover at further seeds. The second multicast case damages the entry of a
core chosen by its seed. Between two
cases both instances are reset, configured again and their pairs brought up, so a case starts
from the state after reset. The seeds choose the traffic, the core and, where the case does,
the table entry. The hit point is set through the ports and registers: the flips are armed
after a known part of a packet or bin has been written, and ``ARMED`` must still read 1 then,
so the next word written is the one the case aims at.

The single-stream cases fail a stream with known packets, so ``STAT[4]`` and ``STAT[38]`` are
exact. a closes packets only when they hold 14 events or at a tick marker (``LOW_MARK`` 0,
so none closes by age) and only one of its cores offers. The stream first sends one to three
whole packets, which b acknowledges. The flips are armed, and the packet that takes them is
offered in one tick. After the failure the core offers 19 more copies in one tick, which close
as one packet of 14 and one of 5 and are dropped. ``STAT[38]`` must be 19 and ``STAT[4]`` must
be the new data packets on the wire, plus the packet that never left intact, plus those two.
The reading that a packet closed on a failed stream counts in ``STAT[4]`` is the test's, since
the specification calls it closed but does not name the counter. Every SKIP of the failed
stream must carry N, the sequence after the damaged packet, or after a context error the
middle of the next quarter of the sequence space (24,576 here, since N is small).

=================================== ========= ========================================================
Test                                Memory    Outcome checked
=================================== ========= ========================================================
test_ecc_double_bit_mcast           MCAST     The flips are armed before a table write of (core 5,
                                              group to b). Six events of that entry, 40 cycles apart,
                                              are dropped, counted in ``STAT[3]`` and logged as
                                              TABLE_ECC with the index. A ``TBL_CMD`` read returns zero
                                              and is not logged, and ``STAT[25]`` is exactly 7. After
                                              the entry is written again its events are delivered.
test_ecc_double_bit_retx_data       RETX_DATA The packet leaves as read and b drops it by its CRC
                                              (``STAT[11]``). One RETX_ECC names the stream, which
                                              fails.
test_ecc_double_bit_retx_desc       RETX_DESC No flit of the packet leaves. One RETX_ECC per
                                              uncorrectable read names the stream, which fails
                                              (STREAM_FAIL, ``STAT[37]``), and b applies its SKIP
                                              (STREAM_SKIP). No tick is flagged more than 64 ticks
                                              after the first flagged one.
test_ecc_double_bit_send_ctx        SEND_CTX  The stream of the damaged word fails with one CTX_ECC
                                              that names it, and every SKIP of it carries 24,576
                                              (N stays below 2^14 in the test).
test_ecc_double_bit_wheel_head,     WHEEL_HD, ``BASE_TIMEOUT`` 300, and 3% of the data packets of a
test_ecc_double_bit_wheel_link      WHEEL_NX  are dropped until 400 cycles after the read, so that
                                              delivery depends on the timers. No stream fails, nothing
                                              is lost and no tick is flagged. One log entry is
                                              written per uncorrectable read.
test_ecc_double_bit_rx_ctx          RX_CTX    ``BASE_TIMEOUT`` 64 on a, ``ACK_COUNT`` 1 and ``ACK_AGE``
                                              16 on b. One CTX_ECC names the context {a, core}. The
                                              same stream of a fails by RETRY_LIMIT, b applies its SKIP
                                              (STREAM_SKIP with the context), and every tick that b
                                              releases from the loss until 400 cycles after the SKIP
                                              carries the error flag.
test_ecc_double_bit_tick_req        TICK_REQ  ``TC_RESEND`` 256 on a. One CTX_ECC names peer a,
                                              ``STAT[25]`` is 1, nothing is lost and no tick is
                                              flagged.
test_ecc_double_bit_rob_data        ROB_DATA  b drains, then every core of a sends two events for one
                                              tick, so the first row written belongs to that bin.
                                              Exactly one delivered word differs from an accepted copy,
                                              in bits 1:0, in a flagged beat. Only that tick is
                                              flagged, one ROB_ECC names a row (bit 15 clear),
                                              ``STAT[25]`` is 1 and TICK_ERROR is pending.
test_ecc_double_bit_rob_link        ROB_LINK  As above, with 64 events in the bin, so that the first
                                              link written is one of its links. The tick ends early
                                              with the flag and loses copies, only that tick is
                                              flagged, one ROB_ECC names 0x8000 + block, and ``FREE``
                                              shows 512 free reorder blocks after the sweep.
test_ecc_double_bit_retx_data_rows  RETX_DATA Single stream, flips armed after 0, 4 and 12 copies of
                                              the packet were taken (its first, second and last row
                                              of four), seeds 101, 103 and 105. The packet leaves with
                                              a bad CRC (``STAT[11]`` of b), one RETX_ECC names the
                                              stream, which fails, and its SKIP carries N.
test_ecc_double_bit_send_words      RETX_DESC Single stream, flips armed before the packet, seeds 107
                                    SEND_CTX  and 111 for RETX_DESC and 109 and 113 for SEND_CTX. The
                                              descriptor case sends no flit of the packet. The
                                              context case fails with CTX_ECC at the next operation
                                              on the stream, and its SKIP carries 24,576.
test_ecc_double_bit_rob_rows        ROB_DATA  The bin of a tick holds 0, 6 or 14 copies from one core
                                              of a when the flips are armed, and the next packet
                                              (4, 4 and 2 copies) writes the first row of a block, a
                                              row in its middle or its last row; seeds 121, 123 and
                                              125. Checks as in the ROB_DATA row above.
test_ecc_double_bit_rob_free_list   ROB_LINK  A bin of 20 copies (two blocks) is filled and the flips
                                              are armed while nothing arrives at b. ``ARMED`` must
                                              clear only after the bin's delivery began, so the link
                                              written is on the free list. Traffic from every core of
                                              a then takes free blocks until the link is read: one
                                              ROB_ECC names 0x8000 + block, no tick is flagged,
                                              nothing is lost, and ``FREE`` shows 512 free blocks
                                              after the sweep. Seeds 127 and 129.
test_ecc_double_bit_rx_ctx_stream   RX_CTX    Single stream, settings as in the RX_CTX row above. The
                                              flips are armed after the stream's packets were
                                              acknowledged, so the next packet writes the word. Every
                                              later arrival of the stream up to the SKIP is dropped,
                                              and ``STAT[18]`` of b must equal their number. One
                                              CTX_ECC names the context, the stream fails at the
                                              retry limit, and ``STAT[4]`` and ``STAT[38]`` are exact.
                                              Seed 147.
=================================== ========= ========================================================

The memory tests read the delivery port through their own frame handler. A tick's error flag is
taken from its TLAST beat. The flag may rise inside a tick, but it must then stay set up to
TLAST. A word in a flagged beat that differs from an accepted copy in bits 1:0 is taken as that
copy, damaged. A failed stream may lose the copies that never left a and, after a lost receive
context, those whose packet first arrived from the loss up to the SKIP. A data packet that skips
sequences is accepted only on the failed stream. A SKIP counts every sequence before its own as
received, because a failed stream can have many more packets parked than the 64 sequences that
the scoreboard counts.

``test_stream_clear_under_traffic`` sets ``BASE_TIMEOUT`` of a to 64 and drops every data packet
of the stream (core 6, b) until the stream fails at the retry limit. Core 6 offers one event
every 60 cycles throughout, and the other cores of a and every core of b offer as well. After
the failure the drop ends, core 6 goes on offering for 1,500 cycles and the SKIP_ACK of the
failure's SKIP must arrive. The stream number {core, endpoint} is then written to
``STREAM_CLEAR`` while every core offers, and core 6 offers for 3,000 more cycles. The checks
are these:

* The log of a holds one RETRY_LIMIT naming the stream.
* The SKIP after the clear carries the N of the failure's SKIP.
* The first new packet of the stream has sequence N and leaves a after that SKIP's SKIP_ACK
  has reached a.
* Every copy accepted 200 cycles or more after the clear is delivered exactly once, in its bin.
* No copy accepted from 200 cycles after the failure to 200 cycles before the clear leaves a.
* ``STAT[38]`` lies between the number of copies accepted in that window and the number that
  never left.

The 200-cycle margins cover the packets that are open at the failure and at the clear, because
the moment a packet closes is not visible at the ports.

Results
-------

The table gives the status of the last run of each test. The full-size build ran every test,
and the layout-size build the basic and reset modules, which pass there as well. After the last
merge of the design, ``test_r2_tick_with_64_open_packets``, ``test_all_cores``,
``test_ticks_ahead``, ``test_nak_recovery_light``, ``test_timeout_recovery`` and the corner
cases ran again with the results below; the other rows are from the run before it. The rows
from ``test_policer`` to ``test_stream_clear_under_traffic`` ran on the current design on
Verilator and on the team simulator, and the resync and silence rows after them on Verilator
only. The memory error rows from ``test_ecc_double_bit_mcast`` on ran last on the RTL of
2570ff5 with the seeds and cases given above, on both simulators.

================================== ========== =========================================================
Test                               Status     Note
================================== ========== =========================================================
network and model tests            pass       22 tests, no simulator
test_unicast_multicast             pass
test_all_cores                     pass
test_many_streams                  pass
test_ticks_ahead                   pass
test_delivery_backpressure         pass
test_minimum_credits               pass
test_tick_wrap                     pass       ticks from 65,530 through zero
test_top_random_init               pass
test_reset_mid_traffic             pass
test_r2_tick_with_64_open_packets  pass
test_r1_multicast_full_rate        pass       link of a 0.922 flits per cycle against 0.9, 1.127
                                              copies per cycle against R1's 2, which the test does
                                              not check (team simulator, 14ccaaf)
test_throughput                    pass       measurement only
test_goodput_lossy_short           pass       1.405 into b and 1.459 into a, target 1.4, 12.4 and
                                              12.0 events per data packet, no refusal or RNR (CI
                                              run of 14ccaaf, both simulators)
test_nak_recovery_light            pass       worst 21 cycles (14ccaaf)
test_nak_recovery_control          pass       worst 22 cycles (14ccaaf)
test_nak_recovery_new_data         pass       worst 27 cycles (14ccaaf)
test_timeout_recovery              pass       worst 32 cycles after the expiry (18b1213); the
                                              reference counts from the acknowledgment that moves
                                              U, also when packet 2 leaves after it, as it did on
                                              14ccaaf
test_tick_close_behind_closes      fails,     283 to 529 cycles against a bound of 267 (team
                                   expected   simulator, RTL of this landing; 286 to 569 on
                                              2570ff5)
test_stale_tick_close              pass       no stale tick-close, 14 and 24 re-sends (516ae0c), 19
                                              and 24 before rebuilds were cut
test_duplicate_after_release       pass       copy sent 2,793 cycles after its tick was delivered
test_sequence_wrap_gap             pass       NAK recovery across the wrap in 18 cycles
test_rob_overload_rnr              fails      passed at the last landing; on 14ccaaf the drain
                                              stops with 8,133 events waiting at b for later
                                              ticks, on both simulators; traffic beyond the
                                              sizing rule (README known issues)
test_rob_overload_short_leads      pass       363 refusals, 6 RNRs, every event delivered
                                              (c78c511, both simulators)
test_markers_hold_ports            see below
test_tick_close_two_markers        fails,     stops on ``read_lists_no_later_tick`` on 91763ae
                                   expected   (README known issues); on main at 2d29150 it passed,
                                              31 of 39 first tick-closes after two later pulses,
                                              every listing right
test_rebuild_left_sub_mask         pass       37 cycles to b in all eight trials and without the
                                              endpoint; the rebuild still left at or after the
                                              pulse at four of the offsets
test_acks_during_tick_close_builds pass       no stall, worst SACK 6 cycles, at 400 and 128; at 64
                                              it stops on the assertion above
test_resync_software_held          fails,     a sends data with the new pair epoch before its
                                   expected   RS_REQ (Known issues); before that check it
                                              passed with STAT[41] 2 and 1 and RESYNC_LOSS
                                              logged for every restart that freed packets
test_tick_not_held_by_later_close  fails,     bin t + 1 released 8,944 cycles after what tick t
                                   expected   needs had arrived, 20 cycles after the last
                                              dropped packet of t + 1 (Known issues)
test_rob_overload_tick_timeout     pass       6 ticks of b flagged, 30 events lost in them
                                              and counted in STAT[23], then no flag (27096bb,
                                              Verilator)
test_rob_full_retransmissions      pass       with the held packet at U released at once and
                                              no resend repeated (sender commit dc4a9cb): 396
                                              refusals, 11 RNRs, 622 retransmissions into b,
                                              500 while it refused, 959 data packets inside
                                              pauses, 909 of them exempt, every event
                                              delivered; not run on the team simulator
test_rob_overload_drops_1          pass       165 refusals, 6 RNRs, 154 retransmissions into b,
                                              74 while it refused, 379 data packets inside
                                              pauses, 246 exempt, every event delivered (45e00ae)
test_rob_overload_drops_10         pass       every event delivered (14ccaaf, both simulators);
                                              on 45e00ae the drain stopped with 2,348 events
                                              waiting
test_tick_close_as_of_marker       pass       no first tick-close lists a packet of a later tick
                                              (14ccaaf); on 45e00ae 5 of the streams listed in 18
                                              first tick-closes did
test_policer                       pass
test_log_overflow_and_masks        pass       ``irq_o`` read at the end of the cycle after each write
test_ecc_single_bit                pass
test_ecc_double_bit_retx_data      pass
test_ecc_double_bit_mcast          pass       six lookups logged, ``STAT[25]`` 7
test_ecc_double_bit_retx_desc      pass       one RETX_ECC entry per read, ``STAT[25]`` counts one
test_ecc_double_bit_send_ctx       pass       stream (12, 9) failed with CTX_ECC, SKIP with sequence
                                              24,576
test_ecc_double_bit_wheel_head     pass       one WHEEL_ECC record per read, with the slot
test_ecc_double_bit_wheel_link     pass       one WHEEL_ECC record per read, 0x8000 plus the stream
test_ecc_double_bit_rx_ctx         pass       context (a, 30) lost, SKIP at b 16,364 cycles later
test_ecc_double_bit_tick_req       pass
test_ecc_double_bit_rob_data       pass
test_ecc_double_bit_rob_link       pass       tick 1,010 ended early with 48 copies lost
test_ecc_double_bit_retx_data_rows pass       three rows, each SKIP carries N, ``STAT[4]`` and
                                              ``STAT[38]`` (19) exact
test_ecc_double_bit_send_words     pass       SKIPs carry 2 and 4 (descriptor) and 24,576 (context),
                                              ``STAT[4]`` and ``STAT[38]`` (19) exact
test_ecc_double_bit_rob_rows       pass       ROB_ECC rows 0x20, 0x21 and 0x1f, the last of its block
test_ecc_double_bit_rob_free_list  pass       links 0x8008 and 0x8007 read 150 cycles after their
                                              write, ``FREE`` 512 after the sweep
test_ecc_double_bit_rx_ctx_stream  pass       9 arrivals dropped as epoch errors up to the SKIP,
                                              ``STAT[17]`` of b exact at 7
test_stream_clear_under_traffic    pass       SKIP acknowledged 36 cycles after the clear, first new
                                              packet 307 cycles after the clear
test_resync_software_crossing      fails,     data with the new pair epoch before the first RS_REQ
                                   expected   (Known issues)
test_resync_old_epoch_both_reset   pass       held copy accepted, ``STAT[21]`` of a rose by 1
test_resync_old_epoch_two_resets   pass       4 held packets accepted at pair epoch 3
test_resync_old_epoch_resync_write pass
test_silent_endpoint_subscribed    pass       14ccaaf, both simulators; on 724c28b STREAM_FAIL at
                                              both about 5,040 cycles after the first copies for
                                              endpoint 14, ``STAT[37]`` 8, ``STAT[38]`` 32,
                                              ``STAT[44]`` 1 on each
test_silent_endpoint_peer          pass       14ccaaf, both simulators
test_silent_endpoint_never_up      pass       14ccaaf, both simulators, with the silence count
                                              running while the pair is down
test_slow_ticks_far_ahead          pass       ``make test-long``
test_goodput_lossy                 pass       ``make test-long``, 1.536 and 1.512 events per cycle,
                                              61 refusals and 2 RNRs at a, drain complete
                                              (31220c1); 0.724 and 0.780 with a drain that
                                              stopped before a later tick-close waited (18b1213)
test_goodput_lossless              pass       ``make test-long``, 1.539 and 1.542 events per cycle
                                              (18b1213)
test_goodput_backpressure          pass       ``make test-long``, 0.931 and 1.531 events per cycle,
                                              R10 checks pass (1,399 refusals at b, 79 RNRs into
                                              a, no retry inside a pause), drain complete
                                              (31220c1); on 45e00ae the drain stopped with 6,783
                                              events waiting at a and 544 at b
================================== ========== =========================================================

Measured rates at the full size, from ``test_r1_multicast_full_rate`` and ``test_throughput``
(``make test``), over 2,400 cycles after 600 cycles of warm-up, with 300 offers per port:

================================== ================ ================ ==============
Traffic                            Link flits/cycle Events in/cycle  Copies/cycle
================================== ================ ================ ==============
Multicast to both, all cores of a  0.998            0.253            0.506
Unicast both ways, all cores       0.998 and 0.996  1.187 and 1.185  1.187 and 1.185
================================== ================ ================ ==============

The link bound is 1 flit per cycle and the ingress to assembler budget is 1.75 events per
cycle. At the full size 64 streams (multicast) or 32 streams (unicast) share the link, and
packets close by age (64 cycles) long before they hold 14 events, so headers take a large share
of the link. The layout-size figures were 0.975 flits and 1.393 copies per cycle for multicast
and 0.972 flits and 1.743 events per cycle for unicast.

Goodput at the full size (``build/results/goodput_NAME.txt``), per direction, over the window.
The runs were made on main at 9700361 with the sender's exemption of packets emitted before the
release tick T of the newest RNR (commit 4f172b1) merged, before the exemption of the packet at
U. The first two columns are the lossy short run on main at 9700361 without that commit.
``test_goodput_lossy_short`` is part of ``make test``, and the lossless, lossy and backpressure runs are
those of ``make test-long``, each run on its own.

=============================== =========== =========== =========== =========== =========== =========== =========== ===========
Row                             Short,      Short,      Lossy short Lossy short Lossy       Lossy       Back-       Back-
                                no exempt.  no exempt.                                                  pressure    pressure
                                a to b      b to a      a to b      b to a      a to b      b to a      a to b      b to a
=============================== =========== =========== =========== =========== =========== =========== =========== ===========
Delivered events/cycle          1.057       0.790       1.124       1.017       1.016       1.185       0.379       0.968
Flits/cycle new data            0.794       0.631       0.870       0.716       0.664       0.774       0.277       0.633
Flits/cycle retransmission      0.029       0.085       0.009       0.074       0.084       0.050       0.224       0.116
Flits/cycle SACK                0.074       0.096       0.086       0.110       0.091       0.074       0.068       0.023
Flits/cycle NAK                 0.003       0.004       0.007       0.001       0.001       0.003       0.002       0.004
Flits/cycle RNR                 0.001       0.000       0.000       0.000       0.000       0.000       0.001       0.001
Flits/cycle TCLOSE              0.006       0.005       0.006       0.006       0.006       0.006       0.005       0.006
Flits/cycle TC_ACK              0.002       0.002       0.002       0.002       0.002       0.002       0.002       0.002
Flits/cycle idle                0.092       0.177       0.020       0.091       0.151       0.091       0.422       0.216
Events per data packet          8.24        8.36        8.22        8.38        8.57        8.14        7.47        8.04
NAKs                            77          67          28          142         345         145         377         244
Expiries                        13          23          14          40          176         74          129         179
Expiries while paused           87          193         0           136         810         420         2,317       986
RNRs                            6           12          2           6           43          21          121         51
Refusals                        238         392         5           183         1,252       808         4,558       2,020
Stream failures                 0           0           0           0           0           0           0           0
Corrupted packets in            26          20          21          19          84          86          60          86
=============================== =========== =========== =========== =========== =========== =========== =========== ===========

Every run misses the target of 1.4 events per cycle. The short run covers 20,016 cycles and
the others 100,016 (100,168 with backpressure). The short and lossy runs drained with every
event delivered once and the counters matched. The backpressure run kept its window checks (no
stream failure, no expiry of a counted as a retry inside a pause or its ``BASE_TIMEOUT`` tail,
which covered 84,607 of the 100,168 cycles, 120 RNRs into a) and failed in the drain with 4,843
events from a never delivered at b, as the overload tests do.

Refusals now appear in the short run as well, although both delivery ports are always ready:
238 and 392 on main at 9700361, against none in the run recorded before the last merges (1.248
and 1.257 events per cycle then). The exemption cut them to 5 and 183 and raised the goodput
into b from 1.057 to 1.124 and into a from 0.790 to 1.017. Over 100,000 cycles with loss it
gave 1.016 and 1.185, against 0.826 and 0.924 before the last merges. With the packet at U
exempt as well (sender commit 383a213), the short run gave 1.194 and 0.986 events per cycle,
with no refusal at b and 208 at a. What drives the refusals under loss with ready delivery
ports is not known.

The short run was repeated on the design of 45e00ae with the occupancy probe (testbench of
4316d6f, ``make test``, 20,042 cycles in the window):

=============================== =========== ===========
Row                             a to b      b to a
=============================== =========== ===========
Delivered events/cycle          1.295       1.222
Flits/cycle new data            0.893       0.891
Flits/cycle retransmission      0.009       0.008
Flits/cycle SACK                0.061       0.064
Flits/cycle NAK                 0.001       0.001
Flits/cycle TCLOSE              0.006       0.006
Flits/cycle TC_ACK              0.002       0.002
Flits/cycle idle                0.028       0.028
Events per data packet          8.05        8.15
NAKs                            23          21
Expiries                        9           9
Expiries while paused           0           0
RNRs                            0           0
Refusals                        0           0
Stream failures                 0           0
Corrupted packets in            19          22
Free reorder blocks, min / mean 272 / 343   207 / 335
Blocks held (wire), mean / max  200 / 306   206 / 328
Tick-close latency, mean / max  473 / 523   426 / 457
Loss recovery, mean / max       916 / 1,460 916 / 1,460
Blocks needed                   295         291
=============================== =========== ===========

The occupancy rows are those of the receiving instance (b for a to b). The loss recovery is
taken over the packets of both directions. Without refusals the buffers hold what the traffic
needs, about 290 blocks against the 352 above ``RNR_THRESHOLD``, and the lowest sample left 47
blocks above it. The margin is small: the loss recovery alone takes 916 cycles on average,
longer than one round trip, because a lost packet is found by a NAK only when the next packet
of its stream arrives, and by the timer otherwise. A recovery of 1,460 cycles, the longest
seen, raises the need to about 354 blocks, at the RNR threshold, and above 388 blocks a packet
emitted at or after ``R`` is refused. Longer recoveries or tick-close latencies would explain
the refusals with both delivery ports ready in the earlier 100,000-cycle lossy run, which had
no probe. The events per packet (about 8 of 14) leave headers a ninth of the link.

``test_goodput_lossy`` (``make test-long``) was run on its own on the same design and testbench,
100,050 cycles in the window:

=============================== =========== ===========
Row                             a to b      b to a
=============================== =========== ===========
Delivered events/cycle          0.609       0.742
Flits/cycle new data            0.430       0.516
Flits/cycle retransmission      0.323       0.293
Flits/cycle SACK                0.059       0.059
Flits/cycle NAK                 0.004       0.003
Flits/cycle RNR                 0.001       0.001
Flits/cycle TCLOSE              0.006       0.006
Flits/cycle TC_ACK              0.002       0.002
Flits/cycle idle                0.176       0.120
Events per data packet          7.03        7.65
NAKs                            282         411
Expiries                        39          65
Expiries while paused           1,066       928
RNRs                            97          80
Refusals                        4,827       3,691
Stream failures                 0           0
Corrupted packets in            94          91
Free reorder blocks, min / mean 178 / 241   180 / 240
Blocks held (wire), mean / max  322 / 446   320 / 450
Tick-close latency, mean / max  931 / 5,111 932 / 4,507
Loss recovery, mean / max       591 / 3,935 591 / 3,935
Blocks needed                   340         330
=============================== =========== ===========

It failed in its drain as well as on goodput: 7,004 events from b waited at a for later ticks,
and accepted copies on more than 20 streams of b to a were never sent, the stop of the overload
tests without any backpressure. With their delivery ports always ready, b refused packets from
about cycle 30,000 on and a from about 45,000, and the first refusals came with 187 and 191
free blocks in the nearest samples, above ``RNR_THRESHOLD`` (160). With 64 blocks never
promised and ``ROB_RESERVE`` at 124, a packet emitted at or after ``R`` is admitted only while
the events held fit in 324 blocks, which is reached with about 188 blocks free. By this
arithmetic the RNR for low space cannot come before the first refusal at the register
defaults. The need rises to 330 and 340 blocks because the tick-close latency grows to 931
cycles on average once pauses start, and retransmissions and resends at the end of pauses
(which the wire does not tell apart) take about 30% of each link.

Without loss (``test_goodput_lossless``, ``make test-long``, same design, 100,016 cycles) each
direction delivers 1.326 events per cycle with the link saturated (1.1% idle), no refusal and
no expiry. Each data packet carries 7.76 events in one header flit and 3.9 payload flits on
average, so headers take 17% of the link, and SACKs another 12% (0.119 flits per cycle, about
0.7 SACK for every data packet). The 32 streams into one endpoint each send a packet about
every 190 cycles, longer than ``ACK_AGE`` (128 cycles), and a data packet carries the
acknowledgment of one stream only, so most packets are acknowledged by a SACK of their own.
With 0.7 SACK flits per packet the link carries 1.4 events per cycle only with about 9.5
events or more in each packet (by arithmetic, not run).

The recovery tests give these figures at the full size (``test_top_recovery``, ``make test``),
in cycles:

================================== ==== ===== ===== ========= ==========================
Measurement                        Reps Worst Mean  Limit     Conditions met
================================== ==== ===== ===== ========= ==========================
NAK, light traffic                 8    22    20.1  32
NAK, tick-closes and SACKs         12   24    20.0  32        tick pulse near the NAK in
                                                              all 12
NAK, new data waiting              8    25    21.2  32        tick pulse near the NAK in
                                                              all 8
NAK across the sequence wrap       1    18    18    32        ``test_sequence_wrap_gap``
Timeout, lost final packet         32   32    26.8  64 + 8    acknowledgment 14 to 88
                                                              cycles after the first
                                                              transmission
================================== ==== ===== ===== ========= ==========================

The recovery rows come from ``test_top_recovery`` run on its own on main at 9700361 with the
sender's exemption of packets emitted before T (commit 4f172b1) merged; the sequence-wrap row
is from the last full ``make test`` run before the last merges. An earlier
version of the send-side pause took the bring-up of a pair for the end of a pause, so the
first timeout repetition waited 840 cycles; that was fixed, and every repetition now leaves
within 32 cycles of its expiry.

A tick pulse counts as near the NAK when it falls between 32 cycles before the NAK reaches a
and the retransmission.

Tick-close latency at the full size from ``test_tick_close_behind_closes`` (``make test``), in
cycles from the tick pulse to the first tick-close header out of a, against the case's own
bound of 267 (the specification sets none), on the team simulator with the RTL of this landing
(2570ff5 in parentheses). Packets of the tick counts the data packets from a with the ended
tick as emit tick, and after pulse those of them whose header left a after the pulse.

========== ===== =========== =========== ========== ===========
Burst/core Lead  To a        To b        Packets of After pulse
                                         the tick
========== ===== =========== =========== ========== ===========
4          8     286 (286)   348 (364)   80         80
4          30    368 (369)   432 (449)   230        129
13         8     283 (290)   345 (372)   120        80
13         30    427 (447)   491 (543)   435        152
40         10    304 (319)   368 (401)   452        110
40         40    386 (351)   450 (445)   663        139
100        20    302 (355)   366 (441)   516        95
100        60    465 (473)   529 (569)   339        186
========== ===== =========== =========== ========== ===========

A probe of a on Verilator ran the same eight bursts (its own runs, so its latencies differ by
up to 50 cycles from the table) and recorded the cycles after the pulse at which the marker
entered the assembler and the send contexts, and what the issue stage of the send contexts
did from the marker's pulse to the last of the 64 sequence reads.

========== ===== ========= ========= ============= ==== =============== ======
Burst/core Lead  Marker    Marker    Closes        Last Reads, acks,    To b
                 into the  into the  between the   read closes after
                 assembler contexts  two markers        the marker
========== ===== ========= ========= ============= ==== =============== ======
4          8     87        229       71            336  64, 23, 14      348
4          30    220       335       57            460  64, 27, 30      472
13         8     88        237       70            364  64, 25, 13      376
13         30    240       375       73            491  64, 28, 3       503
40         10    103       262       70            394  64, 28, 25      406
40         40    197       315       55            438  64, 41, 11      450
100        20    142       280       71            406  64, 33, 16      418
100        60    262       406       68            529  64, 31, 16      542
========== ===== ========= ========= ============= ==== =============== ======

The bound gives 96 cycles to the copies ahead of the marker, 78 to the closes ahead of it and
64 to the reads. The terms for the copies and the closes are below what the interface
specification allows (Packets and sequences): the retransmit buffer takes one row every other
cycle, and a packet closes only after its rows are written (transmit front end chapter, Close
reasons). The bursts reach all 64 streams of a in turn, so at the marker each of the 64 open
packets holds a partial row, and its close waits for that row. The probe sees the 55 to 73
closes between the marker's entry into the assembler and into the send contexts take 115 to 159
cycles, one every other cycle, while the send contexts refused a close in at most 34 of them.
With 128 cycles for the 64 partial rows, the shortest case (96 + 128 = 224 cycles to the
marker against the 229 measured) already exceeds the 174 that the bound allows, and the copies
ahead took up to 262 cycles when the pulse came 30 to 60 cycles into the burst, because full
rows of the copies then compete for the same row port. A bound built from the specification's
row rate would be at least 96 + 128 + 64 + 13 + 16 = 317 cycles.

The 64 reads take 101 to 124 cycles after the marker although they now go ahead of everything
but acknowledgments and alternate with closes only when a close waits, because the send
contexts issue one operation per cycle: the 23 to 41 acknowledgments, 3 to 30 closes and up to
21 timer checks of the same window take the other slots. Reads at one per cycle need a second read of
the context words, which the context RAM does not have.

In ``test_stale_tick_close`` (``make test``) the control link from b to a was cut for 9,572
cycles and 273 control packets were dropped. Each instance sent 60 tick-closes to the other for
the first time, a re-sent 19 and b 24, for ticks 65,530 to 53, and no tick-close left later than
the end of a newer tick plus the allowance.

Simulation times of the top-level tests (``make test``, four workers), measured on a shared
8-core machine under a load average of about 30, so an idle runner takes less. Builds are not
included: the full-size build took 20 minutes under that load and about three minutes on an
idle machine, and the layout-size build somewhat less.

================================== ============ ============================================
pytest test                        Seconds      Contents
================================== ============ ============================================
test_top_basic                     332          basic module, full size
test_top_basic_layout              312          basic module, layout size
test_top_recovery                  268          four recovery tests
test_top_perf                      250          two rate tests
test_top_corner                    194          four corner cases (the overload cases stop
                                                early on their failure)
test_top_model_cases               184          two model cases
test_top_goodput                   172          20,000-cycle goodput run
test_top_reset                     69           full size
test_top_reset_layout              53           layout size
test_top_full_size                 47           review finding R2
test_top_random_init               46           full size
================================== ============ ============================================

The tests added to ``test_top_corner`` for the drain and the tick-close read took, as simulation
time after the build on the same machine under a load average of about 28: 89 seconds
(``test_rob_overload_drops_1``), 129 (``test_rob_overload_drops_10``, stopped by the cycle
watchdog in its drain) and 28 (``test_tick_close_as_of_marker``). The whole module with its
seven tests took 605 seconds in one simulation. ``test_goodput_lossy_short``
took 103 seconds with the occupancy probe and 205 in an earlier run without it, a spread that
comes from the shared machine, so the cost of the probe was not measured.

After the merge of main at 2d29150 the five tests ran again on Verilator with the same outcomes,
but for ``test_tick_close_two_markers``, which passed. The five tests of ``test_top_reasoned``
took, as real time reported by the simulation, 65
seconds (``test_markers_hold_ports``), 49 (``test_tick_close_two_markers``, which stops on the
assertion), 265 (``test_rebuild_left_sub_mask``), 208 (``test_acks_during_tick_close_builds``)
and 70 (``test_resync_software_held``), two at a time on the shared machine under a load average
of 30 to 40; the two longest ran under the heaviest load. Their cost on an idle runner was not
measured. ``test_rebuild_left_sub_mask`` and ``test_acks_during_tick_close_builds`` also passed
on the team simulator, in 113 seconds together with compilation.

``test_top_ecc`` now runs 15 simulations with 30 cases. With the build done it took 1,330
seconds on two workers on Verilator (2,578 seconds of simulations), and 760 seconds on the team
simulator with two workers for the 14 tests before ``test_ecc_double_bit_rx_ctx_stream``, on
the shared machine. Before the added seeds and cases it took 778 seconds on one worker on
Verilator. The times of each test, Verilator in the full run and the team simulator as above,
were these.

=================================== ========= ============== ==============
Test                                Cases     Verilator (s)  Team (s)
=================================== ========= ============== ==============
test_ecc_double_bit_mcast           2         114            88
test_ecc_double_bit_retx_desc       1         110            66
test_ecc_double_bit_send_ctx        1         98             69
test_ecc_double_bit_wheel_head      2         135            71
test_ecc_double_bit_wheel_link      2         126            83
test_ecc_double_bit_rx_ctx          2         418            240
test_ecc_double_bit_tick_req        2         120            85
test_ecc_double_bit_rob_data        1         95             46
test_ecc_double_bit_rob_link        2         206            102
test_ecc_double_bit_retx_data_rows  3         256            136
test_ecc_double_bit_send_words      4         310            180
test_ecc_double_bit_rob_rows        3         182            120
test_ecc_double_bit_rob_free_list   2         156            113
test_ecc_double_bit_rx_ctx_stream   1         152            37 (alone)
test_stream_clear_under_traffic     1         99             91
=================================== ========= ============== ==============

The second seed of ``test_ecc_double_bit_rx_ctx`` is the most costly case (its stream reaches
the retry limit at ``BASE_TIMEOUT`` 64, about 16,000 cycles).

``test_top_fail`` with the silence tests (26 simulations) took 1,096 seconds on two workers
with the build done, under a load average of about 28. Of the new tests,
``test_silent_endpoint_subscribed`` took 61 seconds, ``test_silent_endpoint_peer`` 66,
``test_silent_endpoint_never_up`` 80, ``test_resync_old_epoch_two_resets`` 71,
``test_resync_old_epoch_resync_write`` 53 and ``test_resync_old_epoch_both_reset`` 51, for
12,000 to 22,000 simulated cycles each. The silence tests stop early on this line, because the silence
timer is not built. With it they run to the end of the drain, which was not measured.

The top-level folder without the failure tests took 32 minutes of wall time on four workers
under that load, 20 of them waiting for the full-size build. In the last ``make test-long``
the long runs took 271 seconds (slow ticks), 634 (lossy, stopped on a failure since fixed), 565
(lossless) and 51 (backpressure, likewise stopped), under a load average of about 30.

Known issues
------------

* The goodput target of 1.4 events per cycle into each instance is missed at the full size:
  1.25 in ``test_goodput_lossy_short``, 1.32 in ``test_goodput_lossless`` and 0.83 and 0.92 in
  ``test_goodput_lossy``. Without refusals the link is saturated, and headers of packets with
  7.7 to 8 events and about 0.7 SACK for each data packet take close to 30% of it. The three
  runs are marked as expected failures.
* Under 1 flit in 1,000 corrupted, the reorder buffers refused packets after the first 20,000
  cycles although both delivery ports were always ready, and the RNR pauses left the link idle
  a fifth of the time in ``test_goodput_lossy``. The cause was a tick-close for a later tick
  applied while the judged tick was still open, whose requirements made each release wait for
  the losses of the later ticks as well. Since a later tick-close waits (interface
  specification, Ticks), that run meets the target with 61 refusals and a complete drain
  (31220c1).
* ``test_goodput_backpressure`` passes on 31220c1 (0.931 events per cycle into b, which has no
  target, 1,399 refusals at b). On 45e00ae its drain stopped with 6,783 events waiting at a and
  544 at b, with and without the occupancy probe, and with TREADY of b high in 60% of the
  cycles, goodput into b was 0.32 events per cycle and retransmissions took 47% of the link
  from a (1,709 expiries of a while paused). A failure report of an earlier run read
  ``STAT[22]`` of b as 27,181 against 27,171 events seen by the scoreboard. The report reads at
  any cycle, and the scoreboard counts a tick only once its TLAST beat is taken, so a tick in
  delivery explains the difference. In a later run with a monitor on the delivery port, the
  counter, the beats and the scoreboard all read 33,801 at the report.
* ``test_rob_full_retransmissions`` passes since a held packet that becomes the packet at U
  leaves at once and a resend cut short by the end of its pause is dropped. Before that, after
  the overload, with 3% of the data packets from a lost and TREADY of b held high, b kept
  refusing packets and the drain left 3,623 events undelivered, and 27 copies accepted at a
  on 19 streams to b were never sent. Without loss (``test_rob_overload_rnr``) the drain
  completes once the packet at U of every stream is exempt from the pause. Before that, a
  probe of ``test_rob_overload_rnr`` (internal signals read from a copy of the test, 25,000
  cycles of drain) found b between 134 and 175 free blocks of 512, near or under
  ``RNR_THRESHOLD`` (160), a paused towards b in 95% of the drain cycles with gaps of 4 or
  about 50 cycles between pauses, and no refusal of a packet emitted before the release tick
  R. The release waited for contexts of a whose packet at E had an emit tick of R or later and
  had not arrived since E last moved, because a context with no refused head stays blocked
  behind the newest tick-close requirement. The exemption of packets emitted before T alone
  left 5,766 events undelivered (6,187 before it). The lossy case was not probed.
* ``test_rob_overload_drops_10`` fails and is marked as an expected failure: with 10% of the data
  packets from a lost, the drain stops with 2,348 events waiting at b and 64 accepted copies on
  21 streams of a never sent. With 1% (``test_rob_overload_drops_1``) the drain completes. The
  drain model of the protocol model chapter does not show this stop.
* ``test_tick_close_as_of_marker`` fails and is marked as an expected failure (review finding
  L5): the first tick-close for a tick can list next sequences that count packets emitted in the
  next tick. The test checks only first tick-closes, because a re-sent one is built from current
  state, and it reads the emit ticks of the packets that were sent, so a listed stream whose
  packets never left is not checked.
* The occupancy probe of the goodput runs counts events per bin from the wire, so it counts a
  refused packet from its first try and a packet still in the receive path as held.
* The pause check cannot see when a packet closed. A packet whose events were all accepted
  before a pause but which closed during it, and then left inside the pause, is not caught.
* ``test_tick_close_behind_closes`` fails and is marked as an expected failure. At the full
  size the first tick-close leaves a 286 to 569 cycles after the pulse against the case's own
  bound of 267, which the specification does not set (team simulator, 2570ff5). At the layout
  size the worst was 187 against 141 on an earlier revision.
* The record of link port times bounds ``STAT[17]``, ``STAT[20]``, ``STAT[26]`` and ``STAT[43]``
  in every top-level test (Statistics counters). Once an RNR has reached an instance its
  ``STAT[26]`` and ``STAT[43]`` keep only the lower bound of their sum, because the resends of a
  pause cannot be told from retransmissions at the link port, and once a receiver has sent an
  RNR its ``STAT[17]`` and ``STAT[20]`` are bounded, not exact. After a pair restart or a reset
  of one side none of the four is bounded. The timer bound takes the latency from the link port
  to the timer, with the wheel's slots, as at most 64 cycles. The specification gives neither
  this latency nor the block accounting and latency of admission, so these counters cannot be
  exact where those matter.
* ``test_tick_close_two_markers`` stopped on the design's assertion ``read_lists_no_later_tick``
  on the RTL of 91763ae and is marked as an expected failure (not strict) in its pytest file,
  because the assertion ends the simulation. On the RTL of main at 2d29150 it passed at the same
  seed, and without the SACK load of b it passed on both.
* ``test_resync_software_held`` and ``test_resync_software_crossing`` are expected failures
  (not strict). The scoreboard fails a data packet that leaves on a pair after its restart and
  before the sender is up (Resync tests). In both tests a sends b a data packet with the new
  pair epoch 4 and an old-run sequence before its first RS_REQ, at cycle 6,740 (sequence 4 of
  core 17) and at cycle 6,742 (13 cycles after the writes began, sequence 6 of core 24), on
  both simulators. An earlier wire trace of the first test also showed b sending seven
  data packets to a with epoch 4 and old-run sequences during its own restart, before its
  RS_ACK. The other 14 resync tests pass with the check.
* ``test_tick_not_held_by_later_close`` is an expected failure (not strict) until the Ticks rule
  judges a tick by its own tick-close. On Verilator the pulse of t + 1 came at cycle 6,319, the
  packets of t that b needed by cycle 6,973, the tick-close of t + 1 at 6,819, and bin t + 1 was
  released at 15,917, 20 cycles after the last dropped packet of t + 1 arrived (15,897), on
  the RTL of 0e3af3a and of 4c60cef alike. With the release bound left out in a local copy of
  the test, its other checks (the case formed, bin t + 2 after the dropped packets, the drain
  and the counters) passed on the RTL of 4c60cef.
* ``test_markers_hold_ports``, ``test_rebuild_left_sub_mask`` and
  ``test_acks_during_tick_close_builds`` take allowances of the testbench where the
  specification gives no figure (4 cycles from a pulse to a ready change, 8 cycles of tick-close
  latency, 64 cycles of a full control buffer), and the first accepts six or seven owed
  tick-closes, as the specification names both.
* The sequence-wrap case depends on the word layouts of the send and receive contexts and on
  the names of the macro instances below them. It checks both on a known stream first and fails
  if they have changed, as it did once when the send context grew to 62 data bits. The known
  widths are listed in the test.
* ``test_stale_tick_close`` starts the tick numbers near the wrap but runs 60 ticks, so a
  re-sent tick-close that lags by half the tick space is not reached.
* The top-level folder takes 32 minutes on four workers on a loaded shared machine, 20 of them
  for the full-size build, and the whole ``make test`` more, so the 30-minute bound of CI is met
  only on a runner with less load. It was not measured on an idle machine.
* Packet closing by age (64 cycles) and by the 64-open limit is not checked from the wire.
* While a peer is reset, the instance that kept its state sends nothing to itself until it
  restarts the pair. In ``test_resync_one_side`` a built no tick-close for ten ticks, failed
  itself by ``TICK_TIMEOUT`` and dropped 108 of its own events as late, in ticks delivered with
  the error flag. The other resync tests accept such losses in flagged ticks, from a source
  that had not closed the tick before.
  ``test_resync_own_traffic`` does not, and is marked as an expected failure until the endpoint
  silence timer is built. It sets ``SILENCE_TIMEOUT`` of a to 500, a quarter of its
  ``TICK_TIMEOUT`` as for the reset values. In its last run b was reset at cycle 6,164, both
  pairs were seen up at cycle 11,034, a sent itself four tick-closes in between with a longest
  gap of 3,750 cycles, logged PEER_TIMEOUT with its own endpoint on tick 1005, and 79 of its own
  events arrived after their tick was released. This is the hold-back by a peer that stops
  acknowledging, listed in the README. Traffic to a third endpoint while a peer is reset is not
  tested.
* The policer is tested at the top level only by ``test_policer``; the other top-level tests
  run with it disabled.
* Under traffic from every core, a memory is hit wherever the next write lands, at one or two
  seeds. Set hit points are reached only for the retransmit rows, the descriptor, the send
  context and the receive context of a single stream, the reorder rows and the reorder links
  (in a bin and on the free list). The tick-close record, timer wheel and multicast cases have
  no set hit point, and the multicast cases hit one lane pair of one entry each. The receive
  context case waits two ticks after the stream's packets were acknowledged and keeps b from
  sending data while the flips are armed, because other activity also writes the context word.
  In a first version without the wait, the aimed packet was itself dropped as from a lost
  context. A probe of that version found ``ARMED`` clear 28 cycles before the packet arrived,
  with no data sent by b since the flips were armed, so another write took them, most likely
  the requirement of a tick-close; the outcome then follows the specification. The row cases aim at a
  row by the number of copies written before the flips are armed, which assumes that the
  retransmit buffer writes a row of four as it fills and that the reorder buffer writes the
  rows of a packet as it arrives; the delivered damaged copy confirms the bin but not the row.
* The SKIP after a send context error is checked against 24,576 only, because every case keeps
  N below 2^14. The majority of the five copies of the top two bits of N is not tested with N in
  the other quarters.
* Context ids in CTX_ECC entries of the receive contexts are read as {source endpoint, source
  core}, which the specification does not spell out.
* ``STAT[4]`` and ``STAT[38]`` are exact in the single-stream failure cases only. Under traffic
  from every core ``STAT[38]`` is checked between bounds, which were 12 to 13, 13 to 15, 8 to 141
  and 1 to 134 in the last runs (the upper bound also counts the copies of packets that closed
  before the failure and never left, such as those parked by the window), and ``STAT[4]`` only
  from below.
* While a receive context is lost, its own stream is left out of the release check; every tick
  released from the loss until 400 cycles after the SKIP must carry the error flag instead.
* The release check uses the arrival of a packet at the port, not its acceptance, so a tick
  released between the two is caught only through the bin check.
* A NAK is not checked against acknowledgments already sent, because a NAK may be queued
  behind a newer piggybacked acknowledgment.

Coverage
--------

``make test`` builds every Verilator testbench, unit, receive-path and top-level, with line,
branch and user coverage (``--coverage-line --coverage-user``; toggle coverage is off), so one
run of the suite gives both the test results and the coverage. Each simulation writes its own
data file to ``build/coverage/data``, and the run writes its exit status beside them.
``make coverage-report`` reads that folder: ``dv/coverage/report.py`` merges the files with
``verilator_coverage``, writes the annotated sources to ``build/coverage/report/annotated`` and
every cover point with its hits to ``build/coverage/report/covers.txt``, and prints the table
of lines and branches per file and unit to ``build/coverage/summary.txt``. It fails when lines
or branches are below 90% in total, when an RTL file that is not excluded has no data, and when
the exit status is missing or not zero; the figures of a failed run are printed and refused.
``make coverage`` is ``make test`` followed by ``make coverage-report``. Points are merged by
source line, so a line or branch counts as hit when any testbench or parameter set reached it.
Lines are those on which Verilator places a statement block, not every line of the file.

The figures below come from one ``make test`` (seed 1, two workers, ``THR_BUILD_JOBS=2``) at
c2902e0, reported by ``make coverage-report`` at c82816f, on a base where eight unit tests fail because their benches pack the configuration
structure by hand and two register fields were added to it (the send, reorder, receive, register
and multicast unit tests; their owners have fixed the benches on their own branches). All
top-level and receive-path tests passed. The report therefore printed these figures and failed,
as it must for a failed run, and they are not an accepted result. ``make coverage-report`` took
3 s.

============ ========== ============ ========== ===============
Unit         Lines      Hit          Branches   Hit
============ ========== ============ ========== ===============
assembler    350        98.0%        104        99.0%
common       38         100.0%       48         100.0%
ingress      135        100.0%       60         100.0%
mcast        81         100.0%       54         100.0%
regs         255        99.6%        58         100.0%
reorder      241        96.7%        152        97.4%
resync       112        100.0%       72         97.2%
rx           438        99.1%        388        97.7%
send         518        99.2%        290        97.6%
package      10         80.0%        0          none
top          75         100.0%       2          100.0%
tx           262        99.6%        142        100.0%
total        2515       98.9%        1370       98.3%
============ ========== ============ ========== ===============

The lowest files are the send context (90.3% of branches), the reorder store (90.6% of lines)
and the piggyback offer of the receive unit (91.2% of lines). The misses are marked in the
annotated sources, which were not examined further.

Of the 119 cover points in the RTL, 109 were hit. The list with every point's hits is in
``build/coverage/report/covers.txt``. The reasons below for those not hit come from the unit
chapters and the unit tests; the cover conditions in the RTL were not read.

=========================================== ====================== ==========================================
Cover point                                 Unit                   Reason
=========================================== ====================== ==========================================
``evicted``                                 assembler              Age closes come first at the tested
                                                                   sizes, so no open packet is evicted.
``row_write_waits_for_block``               reorder store          Admission keeps room for every event it
                                                                   takes, so a row never finds the free
                                                                   stack empty.
``software_held``                           resync                 No test holds a ``RESYNC`` request
                                                                   while the peer's handshake is open.
                                                                   ``test_resync_software_held`` aims at
                                                                   it; no coverage run was made with it.
``restart_while_working``                   tick tracker           A restart while the tracker works on the
                                                                   peer is not tested (receive chapter).
``half_flit``, ``discard_long_packet``      receive data, input    Not established. The receive unit tests
(receive data, input buffer),               buffer, tick tracker   failed in this run, so whether a passing
``same_peer_after_last_row``                                       run hits these is not known.
(tick tracker)
``read_tags_full``                          tick-close builder     The tx bench answers sequence reads
                                                                   before eight are outstanding, and no
                                                                   other test reached eight in this run.
                                                                   ``test_tick_close_two_markers`` aims at
                                                                   it; no coverage run was made with it.
``new_queue_full``, ``retx_queue_full``     transmit scheduler     Each queue holds ``NUM_SLOTS`` entries and
                                                                   a slot is queued at most once, so these
                                                                   are not reachable.
=========================================== ====================== ==========================================

This run hit ``tclose_locked``, ``replaced_pending``, ``replaced_while_picked``, ``ack_dropped``
and ``tag_queue_full``, which the unit-only run of d19136e had not; which testbench hit them is
not recorded, because the points are merged. The cost of
the instrumentation was measured on the send unit only: its build and one short case took 135 s
with coverage and 122 s without, both at once under a load of about 30. The top-level builds
and simulations were not measured without coverage in the same conditions, and their times in
the table of simulation times above come from other runs at other loads, so they do not give
the cost.

Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its reason:

* The behavioural models of the memory macros (``rtl/macros``), which the macros replace in
  layout.
* The constant functions ``step_matrix`` (CRC step), ``best_macro`` and ``tiles`` (the tiling
  include of the RAM wrappers) and
  ``secded_columns`` (ECC package, used by the SECDED encoder and decoder), which run during
  elaboration only, so Verilator reports them as never reached. A file whose only code is
  such a function (the ECC package) counts as present in the data.
* The send-side package (``thr_send_pkg``) and the register package (``thr_regs_pkg``), which
  hold types and constants only, and the transmit wrapper (``thr_tx``), which holds instances
  and one continuous assignment that only feeds lint. Verilator places no coverage point in
  them.

Repeated code
-------------

The ``duplicates`` command lists places that share six or more lines, the same or of the same
shape. On ``dv/`` it listed 100 pairs in 104 files before the merge below, 91 of them of the
same shape only, and 99 pairs in 105 files after it (90 by shape); the suite has grown since,
and it now lists 107 pairs in 110 files (94 by shape). The per-memory steps of the memory
error tests were merged: the
set-up, register writes, traffic and injection of the send context, retransmit descriptor,
receive context and tick-close record cases are one step (``inject_case``), and the two reorder
cases share their injection and first checks (``rob_case``).

In the RTL two searches were merged. The macro tiling arithmetic of the two RAM wrappers moved
to one include, which shortened the longest run the wrappers share from 33 to 23 lines. The
free and sweep candidates of the assembler, two copies of the same search for the two lowest
entries of a set with their registers, are now one generate block used for both sets, and the
pairs that ``duplicates`` finds inside ``thr_asm_pick`` went from nine runs to five, all in
the eviction search. Both merges keep every register and its next-state logic. ``make lint``
and ``make elab`` are clean on them, the common unit tests (19 passed), the assembler unit test
and ``test_top_basic`` passed, and a yosys proof of the form used for the mutants (Mutation
testing, Running) showed the new ``thr_asm_pick`` equal to the old one at both sizes. On
``rtl/common`` and ``rtl/assembler`` the command still lists 6 and 17 pairs, most of them of
the same shape only. What remains is listed below with the reason it stays.

=========================================== =====================================================
Pairs                                       Reason
=========================================== =====================================================
Rules of the Murphi models                  rumur has no include, so each model declares its own
(``dv/murphi``)                             types and message rules, and the rules of one model
                                            repeat per message type with other fields.
Port lists and instances of the             Each testbench top wraps another unit or adds its
SystemVerilog testbench tops, the formal    own ports; the lines match in shape (``.name(name)``
property files and the performance monitor  connections, declarations) but not in names.
Force and release blocks for error          The same four lines force the flip mask of a
injection (``tb_reorder``, ``tb_rxpath``,   different memory instance in each bench.
``tb_ecc_ram``)
The pytest wrappers of the unit tests       Each builds its own top with its own sources,
(``test_*.py``)                             defines, parameters and build folder through the
                                            shared runner; only the call shape is common.
Directed cocotb cases inside one unit test  Consecutive cases set different rates, ranges,
module (reorder, send, timer wheel, tx,     seeds and lengths and then run, drain and check in
mcast, regs, resync, rx, rxpath, the        the same three lines. A table would hide which
top-level failure tests)                    setting each case exists for.
Idle drive of the receive-path ports        The receive unit bench and the receive-path bench
(``rx_bench.py``, ``rxpath_env.py``)        drive the same link ports of different tops, and the
                                            receive-path top has more inputs to hold.
Field table of the register test            Rows of one table (port, register, offset, mask),
(``cocotb_regs.py``)                        one per configuration field.
Import lists (memory error, failure,        The lists name the same constants of the codec and
performance and reset tests, the codec      the failure tests; the imports are not code.
and the scoreboard)
The two RAM wrappers                        The macro tiling arithmetic is shared: the area
(``thr_ram_1p``, ``thr_ram_1r1w``)          search, the flop limit, the halo and the macro grid
                                            stand once in ``rtl/common/thr_ram_tiling.svh``,
                                            which each wrapper includes after its own macro
                                            table. What remains alike are the declarations of
                                            the macro grid, the address split and the unused
                                            rows of the read mux, and the macro instance
                                            blocks. The first group follows the port set (one
                                            address or a read and a write address). The
                                            instance blocks name a different macro in each case
                                            item, because SystemVerilog cannot choose a module
                                            by parameter.
Eviction search of the assembler            The pairwise compares of the oldest-entry search
(``thr_asm_pick``)                          stand twice, 64 entries down to 8 finalists and then
                                            8 down to one, on either side of a pipeline
                                            register. The arrays differ in size, and a shared
                                            function would have to take the wider one in both.
Port lists of the assembler modules         Decisions and candidates pass from one module to
(``thr_asm_decide``, ``thr_asm_store``,     the next, so their port lists and the declarations
``thr_asm_close``, ``thr_asm_pick``)        of ``thr_assembler`` share shape and names.
File headers of the common RTL              Module headers with ``import`` and parameter lines
(``thr_fifo``, the SECDED pair)             of the same shape.
=========================================== =====================================================

CI
--

``.ci/run`` runs on a clean clone. It installs the system and Python packages, checks that
Verilator, ``verilator_coverage``, slang, SymbiYosys and yosys are present, and then runs the
steps below. Every step's exit status is checked; a step that fails stops the run. Each step
prints its start time in seconds from the end of the installs.

On a machine with 8 cores or more, ``make test`` starts first with six workers, because the
full-size top-level build and the top-level tests that wait for it are the longest chain. Lint,
elaboration and the proofs (three tasks at a time, ``FORMAL_JOBS``) run beside it, then ``make
test-team`` (two workers) and ``make mutants`` (two at a time) start beside the rest of the test
run, and ``make coverage-report`` follows the test run. On a smaller machine lint,
elaboration, the proofs, the test run and the coverage report run one after another, with as
many workers or proof tasks as cores, and neither the mutants nor the team simulator are run,
because with them a two-core run passed the 120-minute limit of CI.

On Verilator the long test modules (the basic, corner and model-case modules of the top level
at both sizes, and the send, resync, receive-path, reorder and receive-context units) run as
one pytest item per cocotb test, given by ``split_tests`` in ``dv/common/runner.py``. Every
cocotb test seeds its random generators from the run seed and its own name, and each one
begins with the start-up of its bench, so a test run alone gets the same stimulus as in the
whole module.
The items of one build wait for its first item to build it. The team simulator compiles for
every item, so there each module stays one item. The recovery and throughput modules stay
whole on both simulators, because each writes one results table for all of its tests.

Pytest gets the tests in the order of ``dv/tests/conftest.py`` and hands them to the workers
one at a time (``--maxschedchunk 1``). A short full-size top-level test comes first and a
layout-size one third, with a short unit test behind each, so that xdist's first batch of two
tests per worker starts the two top-level builds on different workers at once. The unit tests
run while they build, the first item of each unit build ahead of the rest so that the units
build side by side, and the top-level tests follow, longest first by the times in the
conftest. ``make test`` and ``make test-team`` write per-test times to
``build/test-report.xml`` and ``build/test-team-report.xml``.

The models' per-cycle code is compiled at ``-O1`` for the units, because most of the time of
the resync unit went to its build, and at ``-O2`` for the top level and the holdback unit,
whose tests run far longer than their builds. Line and cover-point coverage stay on for every Verilator test, as do
``--x-assign unique`` and ``--x-initial unique``. The measurements behind these choices were
taken one pair at a time on the shared 8-core machine, with both runs of a pair started
together:

===================================================== =========================================
Measurement                                           Result
===================================================== =========================================
Full-size top, ``-Os`` and ``-O2``, build and         1,273 and 1,297 CPU seconds; the test
``test_top_full_size`` (load average 20 to 30)        took 59.8 and 52.9 s (14,051 cycles, 235
                                                      and 266 cycles a second)
Full-size top at ``-O1``, the same run                467 CPU seconds, the test 51.4 s (load
                                                      average 12 to 15)
``test_all_cores``, ``-O1`` against ``-O2`` build     62.3 and 43.3 CPU seconds (load average 15)
``test_all_cores`` at ``-O1``, without and with       57.0 and 67.0 CPU seconds (load average 35
coverage                                              to 40); the build took about 17% more
Resync unit, the whole make at ``-O1`` and ``-O2``    103 and 392 CPU seconds
Resync unit, one item at ``-Os`` against twelve at    595 and 622 s (load average 22 to 30);
``-O2``, one worker                                   the first item with the build 568 s
Python share of ``test_unicast_multicast``, full      7.5 of 47 CPU seconds (cProfile through
size (10,076 cycles)                                  ``COCOTB_ENABLE_PROFILING``)
Bring-up of the full-size pair alone (``bring_up``)   5,519 cycles, 19.8 s (load average 33)
``test_top_reset_layout`` in a CI run, layout size    10,502 cycles in 190 s, 55 cycles a second
                                                      (load average 25 to 40)
``test_knockout`` at ``-O1`` and ``-O2``, build and   42.9 and 42.7 CPU seconds, the test 3.7
test                                                  and 2.8 s (load average 38)
===================================================== =========================================

The model, not the Python testbench, takes most of the time of a top-level test: about 84%
of ``test_unicast_multicast``, of which the cycle loop of the pair bench (``_run``, the router
model and the link inputs) is the largest Python part. Every top-level test begins with the
bring-up of the pair (reset, configuration, the wait until both pairs are up and the first
tick), which is more than half of the cycles of a short test such as
``test_unicast_multicast``; a test split off its module keeps the bring-up it had. The build of
a unit is mostly the compile of its model's per-cycle code, which is why units build at
``-O1``.

Two-core run
~~~~~~~~~~~~

The whole of ``.ci/run`` at 2570ff5 ran on a clean clone with an empty ``HOME`` and
``CI=true`` on two cores kept free of other work (``taskset -c 6,7``, so ``nproc`` gave 2),
while the other six cores of the machine ran other jobs at a load average of 30 to 38. The
step times come from the run's log.

=================================== ============ ==========================================
Step                                Wall time    Result
=================================== ============ ==========================================
Packages (apt and pip, present)     about 10 s   nothing to install
``make lint``, ``elab``, ``formal`` 75 s         clean, every proof passed
``make test``, two workers          3,348 s      111 passed, 1 skipped (``test_top_long``)
``make coverage-report``            about 5 s    99.6% of lines, 99.1% of branches, 121 of
                                                 126 cover points
``make mutants``, two at a time     1,146 s      30 passed: 27 killed, m04 and m29
                                                 equivalent, m17 waived
``make test-team``, subset, two     328 s        66 passed
workers
Whole run                           4,908 s      passed, 81.8 minutes against the 120-minute
                                                 limit
=================================== ============ ==========================================

The ten longest tests of that test run, with the build of their top in the first two:

============================================ ======= =========================================
Test                                         Seconds Contents
============================================ ======= =========================================
``test_top_full_size``                       1,048   full-size build, then review finding R2
``test_top_reset_layout``                    850     layout-size build, then the reset test
``test_top_corner``                          366     corner cases
``test_send``                                259     send unit, build and cases
``test_resync``                              236     resync unit, build and cases
``test_top_basic``                           175     basic module, full size
``test_top_recovery``                        165     recovery tests
``test_rxpath``                              164     receive path, build and cases
``test_holdback``                            145     concentrator holdback, build and runs
``test_top_model_cases``                     117     protocol model cases
============================================ ======= =========================================

The two builds ran at once on the two cores. The run ends 38 minutes inside the limit, so the
small-machine branch of ``.ci/run`` was left as it was: the team simulator's subset, the mutant
jobs and the lengths of the tests are unchanged. The ten proof tasks of the reorder buffer,
ingress queue and assembler window, not yet in this run, took 176 s on a loaded machine
(table below), well inside that margin. On 8 cores the proofs run before the team simulator
and the mutants start, so they delay both by their time.

Eight-core run
~~~~~~~~~~~~~~

The CI machine's run of 18b1213 took 1,601 s on 8 cores with four test workers. An 8-core
run was not made here: the shared machine has no eight free cores. The critical path of
``make test`` is the full-size build followed by the full-size top-level tests, which wait for
it. With four workers, three of them run the layout-size build and the unit tests meanwhile,
and the full-size tests then share all four.

``python3 dv/common/schedule.py REPORT -n N`` replays the per-test times of a junit report on
N workers with xdist's load scheduling (two tests per worker at the start, one more each time
a worker finishes one, the later tests of a build waiting for it) in the order of the conftest.
It is a model, not a measurement. On the times of the two-core run it gives 3,344 s for two
workers against the 3,348 s measured, and on those of the loaded two-worker run of c2902e0
3,982 s against 3,979 s. In the two-core run both builds shared the two cores, so the table
also gives the replay with shorter builds (``--build top_pair_full=S``), as on a machine with
cores to spare.

================================ ============ ============ ============ ============
Full-size / layout build (s)     4 workers    5 workers    6 workers    8 workers
================================ ============ ============ ============ ============
1,048 / 850 (as measured)        1,722 s      1,601 s      1,518 s      1,458 s
600 / 500                        1,473 s      1,228 s      1,070 s      1,010 s
300 / 250                        1,330 s      1,084 s      906 s        733 s
================================ ============ ============ ============ ============

Six workers shorten the replayed test run by 12% to 32% against four, so ``.ci/run`` now gives
``make test`` six workers on 8 cores. The order of the tests changes little: spreading the long
top-level tests between short ones, tried on the replay, moved the result by at most 6% in
either direction and was taken back. Beside six workers the 8-core machine also runs the team
simulator and the mutants, so the replay leaves out their load; the run of 18b1213 had them
too, with four workers. Whether the change keeps the 8-core run well under 30 minutes will be
shown by the next CI run on that machine.

A lower priority (``nice``) for the steps beside the test run was tried in ``.ci/run`` and
taken back before any run. The 8-core machine is busy through the whole test run, so the team
simulator would then run mostly after it, on two workers, and leave most cores idle at the end.
Of the CPU time of the two-core run (``make test`` 6,700 core-seconds, the mutants 2,300, the
team simulator's subset 660), eight such cores need at least 20 minutes with no idle core;
the whole team suite on 8 cores adds more.

Other parts measured on the shared 8-core machine:

============================================ ============ ===================================
Part                                         Wall time    Conditions
============================================ ============ ===================================
``make lint``                                114 s        load 17 to 23, beside the coverage
                                                          build of the full-size top level
``make elab``                                17 s         load 28
``make formal``                              263 s        load 29 to 34
``make formal`` with the ten reorder,        548 s        load about 29, measured on the branch
ingress and assembler window tasks                        that adds them (176 s in the new
                                                          tasks, 313 s in ``err_log:records``)
Judge of mutant m04 (tx test and proof)      196 s        ``taskset -c 0-5``, load 30 to 36
Proof of mutant m29, both sizes              240 to 437 s load about 30
``make coverage-report``                     3 s          load about 20
============================================ ============ ===================================
