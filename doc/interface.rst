Thrips-AER interface specification
====================================

Thrips-AER carries spike events from the local cores of one chip quadrant
to the endpoints subscribed to them and delivers the events that other
endpoints send it. Every event reaches every subscribed endpoint exactly
once, in the bin of its delivery tick, or a loss is reported. One instance
serves one quadrant, so an endpoint is a (chip, quadrant) pair and a board
of 16 chips has 64 endpoints.

The block has one clock (``clk_i``, 360 MHz) and one active-low
asynchronous reset (``rst_ni``). Everything on this page is seen at the
ports of ``thr_top`` and in its registers.

Sizes
-----

The sizes are fixed at build time. The full size is the product; the
layout size is built for place and route.

========================= ============================ ============================
Parameter                 Full size                    Layout size
========================= ============================ ============================
Local cores (event ports) 32                           8
Endpoints                 64                           32
Send streams              2,048                        256
Receive contexts          2,048                        256
Multicast table entries   4,096                        1,024
Retransmit buffer         2,048 flits, 256 slots of 8  same
Reorder buffer            8,192 events, 512 blocks     same
Timer wheel               1,024 slots of 8 cycles      same
========================= ============================ ============================

A send stream is a (local core, destination endpoint) pair and a receive
context a (source endpoint, source core) pair. Every instance of a system
is built with the same number of cores.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

========== === ===== ===========================================
Port       Dir Width Description
========== === ===== ===========================================
clk_i      in  1     Clock
rst_ni     in  1     Asynchronous reset, active low
========== === ===== ===========================================

Event ports
~~~~~~~~~~~

=========== === ======== ====================================================
Port        Dir Width    Description
=========== === ======== ====================================================
ev_valid_i  in  cores    One valid per core
ev_ready_o  out cores    One ready per core
ev_data_i   in  64/core  Event of core c in bits [64c+63:64c]
=========== === ======== ====================================================

A transfer happens on a rising edge with valid and ready both high. Valid
must be held, and the data stable, until ready. A port is ready only after
the init sweep has ended and the first tick pulse has been seen, and only
while its one-event input register is empty.

The event ports and the tick inputs are registered at the pins, and the
ingress sees each transfer and each tick pulse one cycle after it, so
their order is kept. Ready is driven by a register and is computed a cycle
ahead. A port is therefore never ready in the cycle after a transfer, its
ready rises two cycles after the concentrator takes its event, and the
ports stop being ready while six or more tick markers are pending
(Ingress).

Delivery port (AXI4-Stream master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== === ===== ==========================================================
Port            Dir Width Description
=============== === ===== ==========================================================
m_axis_tvalid_o out 1     Beat valid
m_axis_tready_i in  1     Beat accepted
m_axis_tdata_o  out 128   Event 0 in bits [63:0], event 1 in bits [127:64]
m_axis_tkeep_o  out 16    16'hffff two events, 16'h00ff one event, 16'h0000 empty tick
m_axis_tlast_o  out 1     Last beat of a tick
m_axis_tuser_o  out 17    Bit 16 error flag, bits [15:0] tick number
=============== === ===== ==========================================================

Every tick from the first release on is delivered as one or more beats,
in tick order, and the last beat of a tick has TLAST. A tick without
events is one beat with TKEEP clear. The tick number in TUSER is the same
on every beat of a tick. The error flag marks a tick that may be
incomplete or damaged: it was released while a failed peer had not closed
the tick before it, a SKIP was applied while it was not yet released, or
its stored data or block list had an uncorrectable error. It is valid on
the TLAST beat. For a peer failure or a SKIP it is set on every beat of
the tick, and for a memory error from the beat that carries the damaged
word on. The order of events inside a tick is free. TVALID is low in reset
and during the init sweep.

The outputs are driven by registers at the port, and no output depends
combinationally on ``m_axis_tready_i``. A beat can leave in every cycle.
TDATA lanes that TKEEP marks empty are zero.

APB4 slave
~~~~~~~~~~

========== === ===== =================================================
Port       Dir Width Description
========== === ===== =================================================
psel_i     in  1     Select
penable_i  in  1     Enable
pwrite_i   in  1     Write
paddr_i    in  12    Byte address, word aligned
pwdata_i   in  32    Write data
pstrb_i    in  4     Byte strobes (a write with any strobe clear is refused)
pprot_i    in  3     Ignored
prdata_o   out 32    Read data
pready_o   out 1     Ready
pslverr_o  out 1     Error
========== === ===== =================================================

The APB inputs and outputs are registered at the pins, so the register
block sees each access one cycle late. Its setup phase is the first cycle
of the access phase at the pins, its access phase begins in the second,
and PREADY rises one cycle after the register block completes. A register
access therefore completes in the third cycle of its access phase (two
wait states), from the first cycle after reset. Where this specification
times an access by its setup or access phase, the phases of the register
block are meant. Multicast table commands hold PREADY low until
the table has answered, which is never before the init sweep ends. An
access to an unmapped address, a write to a read-only register and a
write with a partial strobe end with PSLVERR and change nothing. A read
returns the register as it stood at the end of the setup phase. An
address with bits 1:0 not zero is unmapped.

Tick and interrupt
~~~~~~~~~~~~~~~~~~

========== === ===== ==============================================================
Port       Dir Width Description
========== === ===== ==============================================================
tick_i     in  1     One-cycle pulse from the timestep synchronizer
tick_num_i in  16    Number of the tick that begins, valid with the pulse
irq_o      out 1     OR of the enabled interrupt status bits, level
========== === ===== ==============================================================

Tick numbers must be consecutive modulo 2^16. Pulses must be at least 64
cycles apart.

Router port
~~~~~~~~~~~

================= === ===== ============================================================
Port              Dir Width Description
================= === ===== ============================================================
link_down_o       out 1     High in reset and during the init sweep
link_tx_valid_o   out 1     Flit valid
link_tx_vc_o      out 1     Virtual channel of the flit (0 data, 1 control)
link_tx_last_o    out 1     Last flit of a packet
link_tx_flit_o    out 128   Flit
link_tx_credit_i  in  2     Bit v returns one credit of VC v
link_rx_valid_i   in  1     Flit valid
link_rx_vc_i      in  1     Virtual channel of the flit
link_rx_last_i    in  1     Last flit of a packet
link_rx_flit_i    in  128   Flit
link_rx_credit_o  out 2     Bit v returns one credit of VC v
================= === ===== ============================================================

Flits of the two virtual channels may interleave on the link in either
direction; the flits of one packet stay in order on their channel. Flow
control is by credits, one per flit, per virtual channel. There is
no ready signal: a flit may be sent only against a credit. The block's
receive buffers hold 32 flits on VC0 and 16 on VC1.

The link restarts with the block. While ``link_down_o`` is high the router
must not send to the block, must discard any packet the block had only
partly sent, and must forget its credits for the block. When
``link_down_o`` falls, each side advertises its whole buffer by credit
pulses: the block returns 32 credits on VC0 and 16 on VC1, at most one
per channel per cycle, and the router returns its own. The block's
transmit credit counters are zero after reset. A router that advertises
fewer credits is allowed; a data packet needs up to 8 credits and a
control packet up to 5, so a router must advertise at least that many.

Events
------

An event is 64 bits.

====== ======= =======================================================
Bits   Field   Description
====== ======= =======================================================
63:60  chip    Source chip
59:53  core    Source core (bits 6:5 quadrant, bits 4:0 local port)
52:39  neuron  Neuron
38:23  tick    Delivery tick
22:15  payload Graded payload
14:0   flags   Flags and destination axon group, carried unchanged
====== ======= =======================================================

The block overwrites chip and core with its own chip (``LOCAL_EP`` bits
5:2) and the port's core number, so the fields seen at delivery name the
true source. All other fields are delivered as sent.

Packets
-------

Flits and byte order
~~~~~~~~~~~~~~~~~~~~

A flit is 128 bits. Byte k of a flit is bits [8k+7:8k]. Data packets
travel on VC0 and control packets on VC1. A packet is a header flit
followed by its payload flits, and ``last`` is set on its final flit.

Data packet
~~~~~~~~~~~

A data packet is one header flit and 1 to 7 payload flits. Payload flit k
holds events 2k (bits 63:0) and 2k+1 (bits 127:64); the upper half of a
last flit with one event is zero. The number of payload flits is
ceil(events / 2).

======== ========= ==========================================================
Bits     Field     Description
======== ========= ==========================================================
3:0      type      1 (data)
9:4      dst       Destination endpoint
15:10    src       Source endpoint
19:16    epoch     Pair epoch
24:20    core      Source core (local port number of the sender)
40:25    seq       Stream sequence
43:41    nflits    Payload flits, 1 to 7
47:44    nevents   Events, 1 to 14, nflits = ceil(nevents / 2)
63:48    emit_tick Tick in which the packet's events were accepted
64       ack_valid Piggybacked acknowledgment present
69:65    ack_core  Core of the acknowledged stream at the destination
85:70    ack_seq   Cumulative acknowledgment (next sequence expected)
95:86    reserved  Zero
127:96   crc       CRC-32
======== ========= ==========================================================

The piggybacked acknowledgment is for the stream (``ack_core``, ``src``
as seen from the destination), that is, the stream that the destination's
core ``ack_core`` sends to this packet's source.

Control packets
~~~~~~~~~~~~~~~

Every control packet starts with this header flit.

======== ============ ============================================================
Bits     Field        Description
======== ============ ============================================================
3:0      type         2 to 11, see below
9:4      dst          Destination endpoint
15:10    src          Source endpoint
19:16    epoch        Pair epoch
20       tc_ack_valid A tick-close from dst has been applied
36:21    tc_ack_tick  Newest tick-close tick applied from dst (its acknowledgment)
95:37    body         Type-specific
127:96   crc          CRC-32
======== ============ ============================================================

===== ========= ======= ==============================================================
Type  Name      Flits   Body (bit positions in the header flit)
===== ========= ======= ==============================================================
2     SACK      1       41:37 core, 57:42 cumulative sequence A, 89:58 bitmap
3     NAK       1       41:37 core, 57:42 first missing sequence F, 89:58 missing bitmap
4     RNR       1       52:37 pause in cycles, 68:53 release tick T
5     TCLOSE    1 to 5  52:37 tick, 84:53 core mask, 87:85 payload flits
6     TC_ACK    1       none (carries only the tc_ack fields)
7     RS_REQ    1       44:37 reset id, 48:45 epoch, 49 state kept
8     RS_ACK    1       as RS_REQ
9     RS_CONF   1       as RS_REQ
10    SKIP      1       41:37 core, 57:42 next sequence
11    SKIP_ACK  1       as SKIP
===== ========= ======= ==============================================================

Body bits not listed are reserved and zero. In a SACK, bit i of the
bitmap means that sequence A+1+i has been received. In a NAK, bit i means
that sequence F+1+i is missing too. A SACK or NAK names the stream (core,
dst) of the destination. A TCLOSE lists the cores set in its mask; its
payload holds their next sequences in ascending core order, eight per
flit, sequence j of a flit in bits [16j+15:16j], unused ones zero, and
nflits = ceil(listed cores / 8).

CRC
~~~

The CRC field holds zlib's CRC-32 of the payload flits in wire order (16
bytes each) followed by bytes 0 to 11 of the header flit, that is, of the
header without its CRC field. In Python::

    crc = zlib.crc32(b"".join(payload_flits) + header[0:12])

A one-flit packet's CRC covers its 12 header bytes only. This order lets
the payload part be computed once while the packet is assembled, although
the header changes on every transmission.

Transmit path
-------------

Ingress
~~~~~~~

An event accepted at port c is checked in this order, and the first
failing check drops it:

1. Disabled: ``CTRL.ENABLE`` or bit c of ``CORE_ENABLE`` is clear.
2. Tick range: its delivery tick is not 1 to 63 ticks after the current
   tick, modulo 2^16.
3. Policer: the core's traffic contract is exceeded.

A dropped event is consumed, counted per core and cause, and sets the
core's bit in ``CORE_FLAGS``. An event that passes is stamped with the
current tick (its emit tick) and waits in the port register until the
concentrator takes it. An event accepted in the cycle of a tick pulse is
stamped with the tick that ends.

The policer keeps two token buckets per core, for the peak rate and for
the sustained rate and maximum burst size of the traffic contract
("Broadband and flexible switching systems", section 5.4). Levels have 16
fractional bits. An event conforms when both buckets hold at least one
token. Every cycle each level becomes min(level - take + rate, cap), where
take is one token when a conforming event was stored, rate is
``PEAK_RATE``/65536 or ``SUSTAINED_RATE``/65536 tokens and cap is
``PEAK_DEPTH`` or ``BURST`` tokens. A level above a lowered cap is cut to
it, and raising a cap adds no tokens. A rate counts from the cycle after
it is written. Buckets are full after reset. With
the core's ``ENABLE`` clear every event conforms and the buckets are held
full.

A 32-to-4 knockout concentrator ("Broadband and flexible switching
systems", sections 2.1.2 and 2.1.3) takes up to four waiting registers per
cycle and a shifter writes them into four FIFOs that act as one queue of
64 events. The waiting registers form a set in every cycle. Two registers
of a set are decided in the cycle it enters and two more of its losers in
the next, and a register offered in one set sits out the next, so
registers that begin to wait in the same cycle are taken at two per cycle
(eight of them over four cycles). Offers that are not taken wait in their
registers and are never lost.
The even and odd cycles each keep their own round robin, and in the
cycles of each parity in which a waiting port is offered it is taken
before any other port is taken twice. While the queue is full a waiting
port is offered in every cycle, so it is taken after at most 62 other
grants, whichever cycles the read side frees entries in. While the read
side takes two entries per cycle a waiting port is taken within 32
cycles.

Each tick pulse after the first owes a tick marker, which enters the
queue behind the events stamped with the tick that ended. A marker is
pending from its pulse until it has entered the queue, and up to eight
can be pending. While the queue is held back, a pulse adds no marker when
nothing was stamped in the tick of the newest pending marker (which is not
the oldest) or in the tick that ends, and the newest marker then takes the
ending tick. The event ports are not ready while six or more markers are
pending, and a pulse counts from the second cycle after it at the pins.
With the queue held back and one event stamped in each tick, an idle port
is therefore not ready from the second cycle after the sixth pulse that
follows the first, and it is ready again once fewer than six markers are
pending.

Multicast translation
~~~~~~~~~~~~~~~~~~~~~

The multicast table maps (local core, neuron bits 13:7) to an endpoint
bitmap, an indirect translation of the kind described in "Broadband and
flexible switching systems", section 3.3. The bitmap is masked with
``SUB_MASK``. The event is copied once for each remaining endpoint, lowest
endpoint first. An event whose masked bitmap is empty is dropped, counted
in ``STAT[3]`` and logged as EMPTY_MAP. Two events are translated and two
copies produced per cycle. Dropped events count toward that rate, so up to two are
dropped per cycle. When two are dropped in one cycle the older is logged and the other is
passed to the error log as a lost report.

The table is kept as SECDED code words, in two copies (one per lookup
lane) that are checked on their own. A single-bit error in an entry is
corrected on every lookup and read, and counted in ``STAT[24]``. An entry
with an uncorrectable error is treated as empty: each event that looks it
up is dropped, counted in ``STAT[3]`` and logged as TABLE_ECC with the
table index, and the lookup counts in ``STAT[25]`` and sets
``ECC_UNCORR``. The stored word keeps its error, so the entry stays bad
for every later lookup until software writes it again through
``TBL_CMD``, which stores a clean word in both copies. A ``TBL_CMD`` read
of such an entry returns zero in ``TBL_DATA`` and counts in ``STAT[25]``
but is not logged.

Packets and sequences
~~~~~~~~~~~~~~~~~~~~~

Copies for one stream are packed into a data packet. A packet closes when
it holds 14 events, 64 cycles after it opened, at the end of a tick, or
when a copy for a new stream finds 64 packets open (the oldest closes).
When more than 64 streams are active at once, packets therefore close
early by eviction. At full load with 128 streams a packet carries 1.3 to
1.5 events (measured outside the test suite).
All events of a packet have the same emit tick. Events keep their order
within a stream.

Copies are packed at two per cycle, up to the write rate of the
retransmit buffer, which takes one row of four events every other cycle
(1.75 copies per cycle in packets of 14 events). The rate holds while the
copies of successive events go to up to ten streams in turn. With more
such streams the rows of all their packets complete within a few cycles
of each other and wait in an eight-row write queue, so fewer copies are
taken, 1.2 per cycle at 24 streams (``make test``, assembler).

A packet that has reached its 64 cycles closes by age only when it could
leave at once: its endpoint is not paused, its stream is inside its window
(the close would not be parked), and the new data that can be sent now,
header flits included, is below ``LOW_MARK`` flits. No packet closes by
age while fewer than 32 retransmit slots are free. A packet held open in
this way keeps taking events until it holds 14, a tick marker closes it or
it is evicted, and it closes by age as soon as the conditions hold. On an
idle link every packet therefore closes 64 cycles after it opened. A
packet closed while the link is busy would not leave sooner, and the wait
lets it fill, so the link carries fuller packets under load.

A packet takes the stream's next sequence when it closes. Sequences are
16 bits and wrap. A stream may have 32 packets unacknowledged; a later
packet waits until the window moves. A retransmit slot is held until an
acknowledgment covers the packet:

* a cumulative acknowledgment A, piggybacked or in a SACK, covers every
  sequence before A (it is taken only when it lies after the oldest
  unacknowledged sequence U and not after the next sequence N, modulo
  2^16, and ignored otherwise);
* a SACK bitmap covers the sequences it marks.

A slot acknowledged while a transmission of it is queued or being read is
freed only when that transmission ends or is discarded. The discarded
transmission sends nothing.

Retransmission
~~~~~~~~~~~~~~

Each stream with unacknowledged packets has a timer. It starts at
``BASE_TIMEOUT`` cycles and restarts whenever U advances. When it expires,
the packet at U is sent again and the timeout doubles. A NAK sends again
every listed packet that is still unacknowledged. A retransmission goes
before new data, but while new data waits at most three of any four data
packets started are retransmissions. New data waits while a closed packet
that is neither parked nor held waits for its first transmission.

A NAKed packet leaves again within 32 cycles of the NAK's arrival, and a
lost final packet within 64 cycles after its timeout expires; these are
the specification's recovery targets.

The timer is a deadline on a cycle count that is zero in the cycle after
the first cycle with ``link_down_o`` low and counts every cycle. The
deadline is set ``BASE_TIMEOUT`` cycles ahead when a packet closes on a
stream with nothing unacknowledged (U = N), before the packet is queued or
sent, and when an acknowledgment moves U, in the cycle in which the
acknowledgment is applied. While the control
channel and the send contexts have nothing else waiting, a SACK or NAK
whose last flit is transferred at the router port in cycle t is applied in
cycle t + 7, and an acknowledgment carried by a data packet in cycle t + 8.
An expiry sets the deadline the doubled timeout ahead.

Deadlines are checked on a wheel of 8-cycle slots. A stream is put on the
wheel for its deadline, or for ``BASE_TIMEOUT`` cycles ahead when the
deadline is further away, and that time is rounded up to a multiple of 8
of the cycle count. The check of a slot starts when the count reaches it.
The send contexts take the first stream of the slot 3 cycles later and
each further one at least a cycle after the one before, later when the
walk is still on an earlier slot, the wheel port is busy with an
insertion, or acknowledgments and tick-close reads are waiting, and they
compare the deadline with the count 2 cycles
after they took the stream. A check that finds the deadline ahead puts
the stream back on the wheel in the same way. The timer therefore expires
at the first check of its stream that is compared at or after the
deadline, which is the check of the slot that the deadline rounds up to,
at least 5 cycles after the slot's count. An acknowledgment applied
before that compare moves the deadline, and one applied later does not
prevent the expiry.

An RNR from endpoint p pauses every stream to p for the number of cycles
it states, counted from the cycle after the RNR reaches the send side. An
RNR whose last flit is transferred at the router port in cycle t reaches
the send side in cycle t + 5 while the control channel has nothing else
waiting, so a pause of P cycles holds the streams to p in cycles t + 6 to
t + 5 + P. An RNR whose pause would end earlier than the one in force
leaves the pause unchanged, so the later end wins. An RNR also carries the
release tick T of the receiver that sent it. The send side keeps the T of
the newest RNR from p. An RNR whose T lies before the kept one (kept T - T
modulo 2^16 in 1 to 32,767) leaves it unchanged, so a late RNR never
lowers it. The kept T is forgotten when p stops being quiet, that is,
``BASE_TIMEOUT`` cycles after its pause ended, and the next RNR from p
sets it afresh.

While p is paused, a packet to p is exempt when it is the packet at U of
its stream, or when its emit tick e lies before the kept T (T - e modulo
2^16 in 1 to 32,767). These are the packets the receiver needs. It can
judge a context only after it has seen the packet at its expected
sequence, accepted or refused, and only packets emitted before its
release tick may use its reserve and hold back its next release.

The pause holds every packet to p that is not exempt: its new data waits,
and an expiry or a NAK of it sends nothing. An exempt packet is never
held. Its new data leaves, a NAK sends it again, and an expiry sends the
packet at U again (see below). A held packet that becomes exempt leaves
at once, whether an RNR raised the kept T or an acknowledgment made it the
packet at U. A packet already handed to the scheduler, and a
retransmission chosen before the RNR, still goes out. Packets to other
endpoints are not delayed.

Every RNR from p that leaves p paused also sends again the packet at U of
every stream to p that was sent and is still unacknowledged. Such an RNR
that also raises the kept T from T_old to T_new sends again, in the same
order as at the end of a pause, the packets emitted at or after T_old and
before T_new that were sent and are still unacknowledged, and when no T
was kept every exempt one. An RNR that leaves p unpaused sends nothing
again. Packets emitted before T_old were exempt already, and a loss
among them is repaired by NAK and expiry, so chained RNRs do not send the
same packets again and again.

When the pause ends, the packets of every stream to p that are held, or
that were sent and are still unacknowledged, are sent again once, stream
after stream and in sequence order within each stream. The first stream
is that of the core after the last one whose packets were sent again by
an earlier resend to p (at the end of a pause or at an RNR), core 0 after
reset, and the cores follow in rising order with a wrap from 31 to 0, so
a resend that a new pause cuts short is continued by the next one. A
resend that has not finished when a pause of p ends, begun at an RNR or at
the end of an earlier pause, is abandoned there, because the resend at
the end of the pause covers every stream. A packet is therefore never
sent twice by two resends of one pause end. The packets sent again leave
as new data, are not counted as retransmissions, and change neither the
retry count nor the timeout. A packet that is parked by the window stays
parked.

Refusals at the receiver are not losses. An expiry of a stream to p while
p is paused, or less than ``BASE_TIMEOUT`` cycles after its pause ended,
leaves the retry count and the timeout unchanged, restarts the timer at
``BASE_TIMEOUT`` and counts in STAT[43] instead of STAT[26]. It sends the
packet at U again, which is exempt. The state of p is taken in the cycle
before the check's compare, so with the pause above an expiry compared
up to cycle t + 6 + P + ``BASE_TIMEOUT`` counts in STAT[43]. The packets
sent again at the end of a pause, or at an RNR, count in STAT[5] only.

Packets that are closed and have not yet been sent, queued or parked by
the window, are bounded to 540 flits, header flits included, in total
over all endpoints, which is one round trip of link time. Packets of an
endpoint that is paused or whose pair is down do not count. While the
bound is reached no new packet is opened, so further events wait at the
event ports. Packets already open still close when full or at the end of
a tick, so the backlog can exceed the bound by their flits, but they do
not close by age (see Packets and sequences). A packet stops counting once
the transmit side has read it, so a packet held at the router port for
want of credits adds its flits, and a rise of the backlog other than by a
close reaches the bound four cycles later, so packets opened in those
cycles can also close above it. Nothing is dropped.

Scheduling
~~~~~~~~~~

A packet starts only when its channel holds credits for all its flits, so
a packet never stops part way and data never blocks control. Control
packets go before data at packet boundaries, except that while a
retransmission waits, at most one one-flit control packet goes before it
and tick-closes wait. Neither rule holds control back while the waiting
packet lacks the credits to start.

Receive path
------------

Checks
~~~~~~

A packet is held until its last flit and checked. A packet that fails is
dropped whole, its cause is counted and it is logged; nothing else
changes. A packet that fails several checks is counted and logged under
the first of them in the order of the table. The checks are:

============ ==================================================================
Cause        Condition
============ ==================================================================
CRC          CRC field differs from the CRC of the packet
Length       Flit count differs from 1 + nflits, nflits or nevents out of range,
             a one-flit control type with payload, or a TCLOSE whose nflits
             differs from ceil(listed cores / 8)
Type         Unknown type, data on VC1, control on VC0
Field        Reserved bits set, core not below the number of cores, an
             event's delivery tick not 1 to 63 after the emit tick, a nonzero
             upper half of a last flit with one event, or a nonzero unused
             sequence slot of a TCLOSE
Destination  dst differs from ``LOCAL_EP``
Source       src not an endpoint of the system; data, TCLOSE or SKIP from an
             endpoint not in ``PEER_MASK``; SACK, NAK, RNR, TC_ACK or SKIP_ACK
             from an endpoint not in ``SUB_MASK``; RS_REQ, RS_ACK or RS_CONF
             from an endpoint in neither mask
============ ==================================================================

Credits are returned as the flits leave the receive buffer, also for a
dropped packet.

Each peer has a pair epoch and an up flag, which the resync handshake
sets. After reset every pair is down and its pair epoch is 0 until the
request to the peer opens, when ``EPOCH`` is loaded (see Resync and stream
failure).

Control packets that pass the checks are taken in arrival order. When a
control packet other than RS_REQ, RS_ACK and RS_CONF is taken, its epoch
is compared with the pair epoch of its source. If they differ it is
dropped whole and counted as an epoch error (not logged), and its
``tc_ack`` fields are ignored. The comparison is made when the packet is
taken, not when it arrived, so an acknowledgment that waited in the
receive buffer across a restart of the pair frees nothing. RS_REQ, RS_ACK
and RS_CONF are passed to the resync handshake whatever their epoch, and
their ``tc_ack`` fields are ignored. The other control packets act as
follows.

The control channel is read at one flit per cycle, and a packet is taken
when its header is read. With nothing ahead of it, the header of a
control packet whose last flit is transferred at the router port in cycle
t is read in cycle t + 3. Its SACK, NAK or SKIP_ACK reaches the send side
and its ``tc_ack`` fields the transmit side in cycle t + 4, and its RNR the
send side in cycle t + 5. The read waits only while the register that
the header needs is full: the acknowledgment register until the send side
takes it, the stream-skip register until the receive contexts take it, the
epoch error register until the drop count takes it, and a tick-close
while the tick tracker loads a record of the same peer (at most six cycles
for a record of four rows). The send side takes one acknowledgment per
cycle while its two-entry queue has room, the acknowledgments of control
packets and of data headers take turns when both wait, and the send
contexts give acknowledgments at least every other issue slot.

========= =====================================================================
Type      Action
========= =====================================================================
SACK, NAK Acknowledgment of the local stream (core, src)
RNR       Pause of new data and retransmissions to src, counted
TCLOSE    Tick-close record of src, see Ticks
TC_ACK    Only its ``tc_ack`` fields
SKIP      Stream-skip for receive context (src, core), see below, counted
SKIP_ACK  Ends the stream-skip of the local stream (core, src)
========= =====================================================================

Receive contexts
~~~~~~~~~~~~~~~~

Each receive context keeps the expected sequence E (the first one not yet
received) and a bitmap R (bit i: sequence E+1+i received). For a data
packet with sequence s let d = s - E modulo 2^16. Before any state
changes the packet is classed, in this order:

1. Wrong epoch: its epoch differs from the pair epoch, the pair is not
   up, or the context is lost (see Memory errors below). Dropped, counted.
2. Outside the window: d is 32 or more and s is not behind E. Dropped,
   counted.
3. Duplicate: 1 <= d <= 31 with R bit d-1 set, or E - s modulo 2^16 in 1
   to 32,768. Dropped, counted, and a SACK is sent at once, which covers
   an acknowledgment lost after delivery.
4. No room: the reorder buffer refuses it, for space or because an event
   lies beyond its window. Dropped unacknowledged, counted, and an RNR is
   raised for the sender.
5. Accepted: its events enter the reorder buffer and E and R are updated.

A context sends a SACK (cumulative E and bitmap R) after ``ACK_COUNT``
packets accepted since its last SACK or since a data packet last carried
its whole state (see below), or by age, whichever is first. The age is
kept in phases of ``ACK_AGE`` / 8 cycles, rounded down and at least one.
A SACK is due by age at the end of the fourth phase after the one in
which the oldest packet not covered by an acknowledgment since was
accepted, that is, ``ACK_AGE`` / 2 to 5 x ``ACK_AGE`` / 8 cycles after it
(4 to 5 cycles while ``ACK_AGE`` is below 16). A new ``ACK_AGE`` applies from the end of the phase in progress. An
``ACK_COUNT`` or ``ACK_AGE`` of 0 makes a SACK due for every packet
accepted.

The rest of ``ACK_AGE`` is left for building the SACKs that became due
together. Every accepted packet is covered by an acknowledgment whose
first flit is sent on the link within ``ACK_AGE`` + 64 cycles of the
packet's last flit at the router port. This holds on a link without loss
while data packets arrive at no more than one per three cycles, the
delivery port takes the events as fast as they arrive, and the block's
control packets are not held back by its own data packets or by missing
credits. Outside these conditions a SACK can come later, because its
build shares the issue slots of the receive contexts with the data
packets and the requirement writes of tick-closes, and waits while the
events of accepted packets are handed to the reorder buffer before a
release.

The acknowledgment of a context is pending from the first packet it
accepts after a data packet last carried it, or after reset or a restart
of the pair. Each peer keeps up to two
contexts of that peer whose acknowledgment is pending, in the order in
which they became pending. A context that becomes pending while two are
kept is not kept and is acknowledged by its SACK. Every data packet to the
peer carries, as its piggybacked acknowledgment, the current E of the
first context kept, or, when none is kept, the acknowledgment carried
last. When a data packet leaves carrying the E that the first context
still holds, that context is no longer kept and the next one becomes
first. If its R is empty as well, the packets it has accepted are
covered, so the context is no longer pending, sends no SACK for them by
``ACK_AGE``, and counts the packets of the ``ACK_COUNT`` rule again from
zero. A SACK that was already due is still sent, and so is
the SACK after a duplicate. A restart of the pair forgets the contexts
kept and the acknowledgment carried last, so data of the new run carries
none until a context of the new run is pending.

When a packet arrives beyond a gap, a NAK for the gap (first missing
sequence E and the missing bitmap) is sent once, and the same E is not
NAKed again within ``NAK_HOLDOFF`` cycles.

An RNR carries ``RNR_PAUSE`` as its pause and, as T, the value of
``RELEASE_TICK`` in the cycle the RNR is built. A peer is sent at most one RNR
per ``RNR_PAUSE`` cycles. A cause seen within that time is kept and
answered by an RNR when the time ends, so every refused packet is
followed by an RNR to its sender, however long the pause.

Stream-skip at the receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A SKIP (core, next sequence S) from src is for receive context (src,
core). Let d = S - E modulo 2^16. When d is 1 to 32,767 the SKIP is
applied:

* the context is logged as STREAM_SKIP (id = context),
* the error flag is set on ticks R to R + 63 (R the release tick),
* E becomes S, and the bitmap, the refused head and any pending NAK are
  cleared.

Otherwise the context is not changed. Every SKIP that passes the checks
and the epoch check is counted and answered by a SKIP_ACK that echoes its
core and S, applied or not. A requirement of a tick-close at or before
the new E is met, so the skipped packets hold back no tick.

Restart of a pair
~~~~~~~~~~~~~~~~~

When the resync handshake restarts the pair with peer p, every receive
context (p, c) is set to E = 0 with an empty bitmap, no requirement, no
refused head and no pending SACK or NAK, and the tick-close state of p
(applied tick, requirements, tick-close not yet applied) is cleared. The next
tick therefore neither waits for a sequence of the old epoch nor is
released early. The contexts are reset one per cycle. A SACK, NAK, SKIP_ACK,
RNR or TC_ACK to p that was built before the restart or while it runs is
dropped unsent, and a refusal from p seen before the restart ends is not
answered by an RNR.

Memory errors in the receive contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A context word read with a single-bit error is corrected and counted. A
word read with a double-bit error is counted, logged as CTX_ECC with the
context as id, and replaced by a lost context: E = 0, an empty bitmap, no
requirement, no refused head, no pending SACK or NAK. The error flag is
set on ticks R to R + 63. A lost context

* drops every data packet of its stream unacknowledged, counted as an
  epoch error,
* sends no SACK or NAK,
* holds back every tick once a tick-close has set its requirement again,
* applies the next SKIP of its stream whatever its sequence, which ends
  the lost state.

The sender's retransmissions therefore reach the retry limit, the stream
fails, and its SKIP sets E to the sender's next sequence. No packet is
delivered twice, because that sequence follows every packet sent before
the failure, and every tick that could miss an event carries the error
flag. A restart of the pair also ends the lost state.

Reorder buffer and release
~~~~~~~~~~~~~~~~~~~~~~~~~~

Events go into bin (delivery tick mod 64). The release tick R is the next
tick to be delivered; at the first tick pulse after reset it is set to the
tick number plus one. A packet is refused when one of its events lies more
than 63 ticks after R, or when the space left would not hold its events
plus the reserve. The reserve (``ROB_RESERVE`` blocks) may be used only
by packets whose emit tick is at or before R - 1, because only those can
hold back the next release. A released bin is handed to the drain and R
advances by one in the same cycle, so the next bin can be judged while the
released one is still being delivered. An event whose tick is before R
arrives after its tick was released; it is dropped, counted and logged.
The tick tracker reports a tick closed only after the events of every
packet accepted before that moment have entered the reorder buffer. RNR is sent to
the peers that send while fewer than ``RNR_THRESHOLD`` blocks are free.

Room is counted in events, not blocks, and the packets of a bin share its
blocks. The buffer promises at most 7,168 events (16 x (512 - 64)),
because every bin can hold one partly filled block. The promised events
are those of accepted packets that have not yet left: an event leaves when
its beat is taken at the delivery port, when it is dropped as late, or
when its block is returned after a memory error. A packet of n events is
refused for room when the promised events plus n exceed 7,168 - 16 x
``ROB_RESERVE``, or exceed 7,168 when its emit tick is at or before R - 1.
An event is promised from the cycle after its packet's decision, and it
has left for a decision taken two or more cycles after its beat was taken.

Data packets are decided one at a time, in the order in which their last
flits arrived. While the receive contexts have no other work, a data
packet whose last flit is transferred at the router port in cycle t is
decided in cycle t + 10, against the R and the promised events of that
cycle, so the beats taken up to cycle t + 8 count as left. A decision comes
later when other work of the receive contexts takes issue slots (SACK and
NAK builds, requirement writes, rechecks and stream-skips take at most
every other slot while data waits, and a restart of a pair takes every
slot until its last context) or when the packet before it is of the same
stream, because two packets of one stream are decided at least two cycles
apart.

To release bin R the buffer must hold, at that moment, every event emitted
at or before R - 1 for bin R or later. The reserve keeps room for them only
while the traffic fits: summed over all peers, the events emitted and not
yet released, which live for their delivery lead plus the lag of the
release behind the local tick, must stay below 7,168 - 16 x ``ROB_RESERVE``
events. The policers' sustained rates and the tick period are what keep
them there. For example, 525 events per tick with leads spread evenly over
1 to 63 ticks keep about 16,800 events alive, more than the buffer holds,
while leads of 1 to 3 ticks keep about 1,100 plus the lag.

Beyond that bound a packet that the next release needs can be refused for
room while every event in the buffer waits for a later bin. Nothing is
then released until ``TICK_TIMEOUT`` fails the peer (Peer failure), and
the bin is released with the error flag once the events of the packets
already accepted have been handed over. A peer whose tick-closes are
current rejoins as soon as that bin has been released, so each following
bin whose gating packets still find no room waits ``TICK_TIMEOUT`` cycles
again. Every flagged release frees the room of its bin, so the releases go
on at one bin per ``TICK_TIMEOUT`` cycles at worst until the gating
packets fit. The peer's events that arrive after their bin was released
are dropped as late (``STAT[23]``, LATE_EVENT), and its events for later
bins are delivered. With ``TICK_TIMEOUT`` at 0 the release stops for good.

Ticks
-----

At each tick pulse the tick that ends, t, is closed on the transmit side:
every packet open with events of tick t closes, and each closed packet
takes its sequence. Then a tick-close for t goes to every endpoint in
``SUB_MASK``. It lists the local cores whose next sequence to that
endpoint changed since the newest tick-close the endpoint acknowledged,
each with its next sequence as of the end of tick t: the sequence after
the last packet closed with events of tick t or earlier. Packets of later
ticks are not listed, even when they have closed before the tick-close is
built, because the receiver could otherwise need a packet that a pause
holds back before it can close tick t. A tick-close is acknowledged by the
``tc_ack`` fields of every control packet the endpoint sends back (a
TC_ACK packet when it has nothing else to send). A tick-close not
acknowledged within ``TC_RESEND`` cycles is built again from current state
with the same tick and sent again.

Tick-closes are built one at a time, one listed core per sequence read.
First tick-closes to endpoints that acknowledged their last one go first,
then the other first tick-closes, then the builds again. A build again is
started only for an endpoint in ``SUB_MASK``. One that is still reading
when its endpoint leaves ``SUB_MASK``, or when a new tick-close for its
endpoint becomes due, issues at most two more sequence reads (the read of
that cycle and one after it) and is dropped unsent, so it holds back the
tick-closes of the other endpoints by those reads only.

Each endpoint normally gets one tick-close per tick. Because a tick-close
closes every earlier tick at the receiver, two cases send only the newest
one. When ticks end while the ingress queue is held back and nothing was
stamped in them, their tick-closes are left out and the next tick-close,
for the newest ended tick, closes them as well. While six or more tick
markers are pending at the ingress (Ingress), the event ports are not
ready. When a tick ends (its marker reaches the send contexts)
before the tick-close of the tick before it was built for an endpoint,
only the newer one is built.

A receiver judges tick t = R - 1, whose closure releases bin R, against
the tick-close for t. It keeps per peer an applied tick-close and at most
one waiting tick-close. A tick-close that arrives while the pair with its
sender is down is acknowledged and otherwise ignored, because it can
belong to the sender's run before the next handshake, and that handshake
may restart the sender's side alone. Otherwise a tick-close newer than
both is kept. It is
applied at once when the applied one is for a tick before t or there is
none. Otherwise it waits, replacing any tick-close that waits, and is
applied once bin R has been released. A later tick-close therefore holds
back tick t only when the tick-close for t never arrives or a later one
arrives before bin t has been released. A tick-close that is not newer is
acknowledged and otherwise ignored, so a late copy can never lower a
requirement. Applying a tick-close sets the listed cores' requirements,
so a context always holds the requirement of the tick-close applied. The
acknowledgment names the applied tick, so a waiting tick-close is
acknowledged only once it is applied, and applying it makes an
acknowledgment due.

Peer p has closed tick t when its applied tick-close is for t or later
and, for every core of p, either every packet before that core's
requirement has been accepted, or the packet at the core's expected
sequence has arrived and been refused with an emit tick after t. The
requirement of a later tick-close can only be higher than that of the
tick-close for t, so the rule never closes a tick before the packets that
the tick-close for t lists have been accepted. Sequence order guarantees
that in the second case nothing of tick t or earlier is missing, and it
prevents a deadlock when the requirement of a later tick-close includes a
packet whose events lie beyond the reorder window.

Bin t+1 is released when the local tick has reached t+1 and every peer in
``PEER_MASK`` that is not marked failed has closed tick t. With an empty peer mask a bin releases
when the local tick reaches it. No event is delivered before its tick is
released.

Protocol rules settled by the model check
-----------------------------------------

The message, pipeline and drain models of the link protocol (the protocol
model chapter) fixed the rules below. The README lists those that the design
does not meet yet.

* A SACK bitmap is applied to the sequences from U to N-1 even when its
  cumulative value is stale. A cumulative value beyond N is ignored.
* A NAK sends again each listed packet that has been sent and is not
  already queued. A NAK lists E and only the holes below the highest
  sequence received, so it never names a parked packet.
* A timer expiry sends again the packet at U only if it has been sent and
  is not already queued.
* A parked packet is queued as soon as U moves within the window of its
  sequence.
* A refused packet changes neither E nor the bitmap and is not
  acknowledged. If it is the packet at E, its emit tick is kept until E
  advances.
* Every tick-close received, newer or not, makes a tick-close
  acknowledgment due.
* Only the newest tick-close built for an endpoint is sent again.
* The receive pipeline reads a context word from the stage ahead first,
  then the stage after it, then the memory.
* The first tick-close built for tick t lists each core's next sequence
  as it stood at the marker of t, so it requires no packet emitted after
  t. A read that also counted closes of the next tick would make the
  release of bin t+1 wait for packets that the RNR exemption by emit
  tick holds back.
* A resend started by an RNR that reaches a stream after the pause has
  ended sends nothing there, because the end of the pause has already
  sent that stream's packets again.

Resync and stream failure
-------------------------

These rules are part of the specification; the README lists what of them
is built.

Each peer pair has a 4-bit pair epoch that both directions use. Every
header sent to the peer carries it, except RS_REQ, RS_ACK and RS_CONF,
whose epoch field carries the handshake's epoch, as their body does. A pair is up only after a
resync handshake since reset. While it is down, no data is sent to the
peer and data from the peer is dropped. Other control packets are still
sent and are checked against the pair epoch, and tick-closes from the
peer are not applied (Ticks). ``PAIR_UP_LO`` and
``PAIR_UP_HI`` show which pairs are up.

A handshake is a request (RS_REQ), an answer (RS_ACK) and a confirmation
(RS_CONF). All three carry the reset id of the request, an epoch and the
kept bit. In RS_REQ and RS_CONF the kept bit is set when the sender's pair
has been up since the sender's last reset. In RS_ACK it is set when the
sender has no request of its own open to the destination. None of the
three carries a tick-close acknowledgment (``tc_ack_valid`` and
``tc_ack_tick`` are zero). Software writes ``RESET_ID`` and ``EPOCH``
afresh after each reset, before it sets ``CTRL.ENABLE``, and writes a
``RESET_ID`` not used before with the peer before it writes the peer's
number to ``RESYNC``.

An instance opens a request to peer p:

* when ``CTRL.ENABLE`` is first set after reset, for every p in
  ``PEER_MASK`` or ``SUB_MASK``;
* when p is added to either mask later and the pair has not been up since
  reset;
* when software writes p to ``RESYNC``.

RS_REQ carries ``RESET_ID``, the kept bit, and ``EPOCH`` when the pair has
not been up since reset or else the pair epoch. Messages to or from an
endpoint in neither mask are ignored.

A pair that has been up since its last restart (or since reset) is
restarted before it takes part in a new handshake, that is, on a
``RESYNC`` write and when a request with a new reset id arrives. A restart
takes the pair down, frees every retransmit slot of the streams to p
(RESYNC_LOSS, id p, is logged when an unacknowledged packet was freed),
sets those streams and the receive contexts of p to sequence 0, clears the
tick-close state of p, and increments the pair epoch by one modulo 16.
Each restart counts in ``STAT[41]``. A pair that has not been up since
its last restart is not restarted again.

From the restart of a pair until it is up again, no data packet or
retransmission to p leaves. A packet of the run before the restart never
leaves afterwards, with the old or the new pair epoch, also when it had
already been chosen for transmission (queued for the link, being read or
being framed) when the restart began. Such a packet is dropped, and when
it was unacknowledged its events are part of the RESYNC_LOSS of the
restart. Every stream to p starts the new run at sequence 0, and its new
packets leave in sequence order with no sequence skipped. A tick-close to p
whose sequence reads began before the restart is dropped unsent as well,
and it is built again from the new run's sequences ``TC_RESEND`` cycles
later. No tick-close build for p starts while the restart runs, that is,
from the change of the pair epoch until every send and receive context of p
has been rewritten. Control packets follow the same rule: a SACK, NAK, RNR,
SKIP_ACK, SKIP or TC_ACK to p that was built before the restart or while it
runs never leaves afterwards, and neither does a tick-close acknowledgment of
the old run carried by any control packet.

Every RS_REQ is answered with RS_ACK, except a late copy and a deferred
request as below. The receiver keeps, per peer, the reset ids of the last
two requests it answered.

* A request with the reset id of the last one is a repeat. It is answered
  again with the pair epoch and changes nothing, so a late or repeated
  copy never causes a second restart.
* A request with the reset id of the one before is a late copy from before
  the peer's last reset. It is ignored.
* A new request (one with another reset id) from a peer whose
  ``LOCAL_EP`` is higher than the receiver's is deferred while the
  receiver's own request to that peer is open. It is ignored, and the peer
  repeats it after it has answered the receiver's request.
* Any other new request is answered. The pair is taken down and,
  where the rule above says so, restarted. The answer carries the
  receiver's pair epoch if the receiver's kept bit is set (after the
  restart, so the pair epoch plus one when the pair was up), else the
  request's epoch if the request's kept bit is set, else the ``EPOCH`` of
  the endpoint with the higher id, which is the receiver's own if its
  ``LOCAL_EP`` is higher and the request's epoch otherwise. When the
  receiver has no request of its own open, still waits for the RS_CONF of
  an earlier request, and that epoch equals its pair epoch, the answer
  carries the pair epoch plus one instead. The peer may have come up on
  the earlier answer and sent data with that epoch before its reset. The
  receiver takes the epoch of the answer as the pair epoch, sends RS_ACK
  once the restart has ended, and then waits for the RS_CONF of that reset
  id and epoch.

An RS_ACK with the instance's ``RESET_ID`` closes its open request. The
instance takes the answer's epoch as the pair epoch and sends RS_CONF. An
RS_ACK with ``RESET_ID`` and the pair epoch that arrives after the request
has closed is answered with another RS_CONF and changes nothing else, so
a pair that is up stays up. An RS_CONF with the reset id
and epoch of the awaited confirmation ends the wait. Every other resync
message is ignored.

An RS_ACK with the kept bit clear closes the request too, but the answering
peer has a request of its own open. The pair then also waits until the
instance has answered a request from the peer since its own request
opened, so that the peer's reset id is known before data flows and a late
copy of that request is taken as a repeat. When both sides were reset,
the endpoint with the higher id answers first, the other answers once its
own request has closed, and both take the ``EPOCH`` of the endpoint with
the higher id.

The pair is up when no request of its own is open, no RS_CONF is awaited,
no restart is running, the wait for the peer's request (above) is over and
the RS_CONF of the RS_ACK that closed its request has been handed to the
transmit side. The requester is
therefore up from about the time its RS_CONF leaves, and the other side
from its arrival. Data that overtakes RS_CONF is dropped and sent again
after its timeout.

An open request sends RS_REQ at once and then again at the boundaries of
a free-running period of ``TC_RESEND`` cycles, from the second boundary
after the first copy on. The first repeat thus follows the first copy by
``TC_RESEND`` to twice ``TC_RESEND`` cycles, and later ones follow every
``TC_RESEND`` cycles. An awaited confirmation sends its first RS_ACK as
soon as no restart of the pair runs and repeats it at the same boundaries
from the second boundary after the request arrived, so its first repeat
can follow the first copy by less than ``TC_RESEND`` cycles. RS_CONF is not
sent on a timer, because each repeated RS_ACK is answered by another
RS_CONF. A ``TC_RESEND`` of zero turns the repeats off.

Reset ids are 8 bits and the receiver remembers two per peer. A copy of a
request from two or more resets of the peer back, or one sent to the
receiver before the receiver's own last reset, is therefore taken as new
and would restart a pair that is up. A data or control packet sent before
a reset can likewise be taken into the new run when the new pair epoch
equals its epoch. This can still happen when both sides were reset, when
the packet is from two or more resets of its sender back, or when the
receiver opened a request of its own (a ``RESYNC`` write) while it waited
for the confirmation, and ``EPOCH`` is written with a value used before.
The handshake therefore relies on no packet staying in the network for
longer than a reset and the configuration after it take, or than the time
between two ``RESYNC`` writes for the same pair, and on software not
reusing a reset id with the same peer within 256 handshakes.

A stream fails at its eighth expiry without progress, that is, at an
expiry that finds the retry count at 7. That expiry sends nothing again
and does not count in ``STAT[26]``. Expiries that do not count (see
Retransmission) are not expiries here. A stream also fails on an
uncorrectable error in its retransmit data or context. At the failure
every slot of the stream is freed (a packet queued for transmission is
discarded and sends nothing), its oldest unacknowledged sequence becomes
its next sequence N, the failure is logged as RETRY_LIMIT, RETX_ECC or
CTX_ECC with the stream as id, STREAM_FAIL is raised and STAT[37] counts
it. SKIP (core, N) is sent at once and again until a SKIP_ACK with the
same core and sequence arrives. Each repeat follows the copy before it by
``TC_RESEND`` to ``TC_RESEND`` + 16 cycles. A stream that fails other than
at an expiry keeps its place on the timer wheel, so when ``BASE_TIMEOUT``
is the larger its first repeat can come up to ``BASE_TIMEOUT`` + 16
cycles after the first copy. Each SKIP counts in STAT[39]. Every event
of a packet of a failed stream that closes later is dropped and counted
in STAT[38]. Such a packet takes no sequence but counts in ``STAT[4]``. A
receiver applies a SKIP
only when it moves the context's expected sequence forward, as given in
Stream-skip at the receiver. The context then counts as having received
every packet before its new expected sequence, so a requirement at or
below it no longer holds back a release. A SKIP that does not move it forward is only
acknowledged. The stream stays failed until
software writes its number to ``STREAM_CLEAR``, or a resync restarts the
pair. A write of a stream that is not failed has no effect. A cleared
stream sends another SKIP (core, N) in the same way. Its new packets
take sequences from N on but wait, parked, until that SKIP is
acknowledged, and then leave in sequence order.

Memory errors on the send side have these outcomes:

* A single-bit error is corrected and counted.
* An uncorrectable error in a retransmit descriptor ends the read with no
  flits sent. One in a payload row is sent as read, so the receiver's CRC
  check drops the packet. Both are logged as RETX_ECC and fail the
  stream of the slot.
* An uncorrectable error in a send context fails the stream with
  CTX_ECC, also when the operation that meets it takes a newer copy of
  the word from the pipeline. Its slots are freed whatever their
  sequence. N cannot be trusted, so U and N become S, the middle of the
  quarter of the sequence space after the one that holds N:
  S = 2^14 (q + 1) + 2^13 modulo 2^16, where q is the top two bits of N.
  The context keeps four copies of these two bits, and q is the majority
  of the five, so two flipped bits do not change it. S - N modulo 2^16
  then lies in 8,193 to 24,576. A stream has at most 288 sequences from U
  to N (the 256 retransmit slots and the 32 sequences above U that a SACK
  can free), so S lies 1 to 32,767 after every expected sequence the
  receiver can hold. The receiver applies the SKIP (core, S), and its
  expected sequence moves past every packet the stream has sent. A later
  operation that meets the same damaged word before it is rewritten does
  not fail the stream again.
* An uncorrectable error in the timer wheel is counted and logged as
  WHEEL_ECC with tick 0. The id is the wheel slot for a slot head word,
  and 0x8000 plus the stream for a stream's link word. Both words of one
  cycle give one record, that of the head word. The streams of the
  damaged list are found again by a sweep of every context, which puts
  each stream with unacknowledged packets or a SKIP to send back on the
  wheel. No stream is left without a timer and no stream fails.

When a resync restarts a pair, the send side frees every slot of a
stream to the peer, sets the peer's streams to sequence 0 with no
failure, retry or SKIP state, and logs one RESYNC_LOSS with the peer as
id when any unacknowledged packet was freed. Until the pair is up again
no data or retransmission is sent to the peer, exempt packets included,
and acknowledgments from the peer, SKIP_ACK included, are discarded. Expiries
while the pair is down are not retries, and they count in ``STAT[43]``.
When the pair comes up the held packets are sent as at the end of a
pause, and no quiet time of ``BASE_TIMEOUT`` cycles follows. An RNR pause
in force when the pair restarts still holds the new run until it ends.

An RNR from a peer pauses new data and retransmissions to it (see
Retransmission).

Endpoint silence
~~~~~~~~~~~~~~~~

The send side keeps a silence count per endpoint p. Time is taken in
steps of 256 cycles, and each endpoint's count is updated once per step.
Each retransmit slot is looked at once per step, so a packet counts from
the first step in which its slot is looked at after it was held or sent.
The count advances by one at the end of a step in which p had at least
one packet that was held, or sent and not yet acknowledged, was never
paused by an RNR, and had no slot freed by an acknowledgment of its own.
At the end of any other step it restarts from zero. When the
count reaches ``SILENCE_TIMEOUT`` / 256, rounded up, plus one, p is
silent. Its failure thus comes between ``SILENCE_TIMEOUT`` and
``SILENCE_TIMEOUT`` + 768 cycles after the last acknowledgment from p
that freed a slot, after its first packet was sent or held, or after its
last pause ended, as long as nothing restarts the count. A ``SILENCE_TIMEOUT`` of 0 turns the count off.

When p is silent, every stream to p that has unacknowledged or held
packets fails as at the retry limit (slots freed, SKIP sent until
acknowledged, later events dropped and counted in ``STAT[38]``), but
without a RETRY_LIMIT record. The failure is logged once as EP_SILENT with
p as id and tick 0, counts once in ``STAT[44]``, and its streams count in
``STAT[37]`` and raise STREAM_FAIL. The streams then come back as any
failed stream does: a ``STREAM_CLEAR`` write, or a resync of the pair. The
reset value lies well below the peers' ``TICK_TIMEOUT``, so a silent
endpoint is dropped before its slots can hold back the block's
tick-closes to its other peers long enough for them to fail it.

The count does not run while p is paused, so a paused endpoint holds its
held packets, and the retransmit slots they take, for as long as it keeps
sending RNRs and at most the pause of its last RNR (up to 65,535 cycles)
after that. A receiver sends RNRs only to peers that send to it while it
is short of free blocks, so this time is bounded by the drain of its
reorder buffer. The count runs while the pair with p is down, because no
acknowledgment is taken then, so a pair that does not come up within
``SILENCE_TIMEOUT`` of its first held packet has its streams failed and
cannot keep their slots. A stream failed this way stays failed when the
pair then comes up without a restart (its first handshake since reset),
until a ``STREAM_CLEAR`` write.

Peer failure
~~~~~~~~~~~~

A peer in ``PEER_MASK`` that has not closed tick t within
``TICK_TIMEOUT`` cycles is marked failed. The cycles are counted from the
start of local tick t+1, or from the release of bin t when that came
later, and only while bin t+1 waits. Every peer that has not closed tick t
fails in the first cycle in which the count has reached or passed
``TICK_TIMEOUT``. A ``TICK_TIMEOUT`` written below the count therefore
fails such peers in the cycle after the write. A ``TICK_TIMEOUT`` of 0
turns peer failure off, but the count still runs, and it stops at
2^24 - 1. Each failure
is logged as PEER_TIMEOUT (id the peer, tick t) and sets PEER_FAIL in
``INT_STATUS``. Bin t+1 is then released without waiting for the failed
peers.

Releases do not wait for a failed peer. A bin t+1 released while a failed
peer in ``PEER_MASK`` has not closed tick t carries the error flag, counts
in ``STAT[34]`` and sets TICK_ERROR when its TLAST beat is delivered.

A failed peer's packets and tick-closes pass the same checks and are
applied as for any other peer, and its tick-closes are acknowledged.
Events for a tick already released are dropped by the late-event rule,
counted and logged as LATE_EVENT, so nothing enters a released bin. Its
events for later ticks are delivered in their bins. Data packets accepted
from a peer while it is marked failed are counted in ``STAT[42]``. Nothing
is dropped only because a peer is failed.

A failed peer rejoins, and releases wait for it again, when one of these
happens:

* Bin f+1 has been released, where f is the tick it failed on, and its
  applied tick-close is for tick f+1 or later and for tick t-1 or later,
  where bin t+1 is the next bin to be released. Bin t+1 then waits for it,
  and it fails again if it does not close tick t in time.
* A resync restarts the pair (after a handshake or a ``RESYNC`` write).
* Software clears its bit in ``PEER_MASK``.

A restart of the pair clears the peer's tick-close state on the receive
side: the applied and the waiting tick-close, the requirements in
its receive contexts and the failed flag. The next release then waits for
a tick-close from the restarted pair, and no requirement from before the
restart can hold it back.

Memory errors
~~~~~~~~~~~~~

Every RAM is protected by SECDED. A single-bit error is corrected,
counted in ``STAT[24]`` and sets ECC_CORR. A double-bit error is counted
in ``STAT[25]``, sets ECC_UNCORR and is logged. Its outcome in the receive
path is given below. A damaged word never yields an event delivered
without the error flag, and no outcome waits for anything but traffic.

================================ =============================================================
RAM                              Outcome of a double-bit error
================================ =============================================================
Tick-close records               The record is discarded before any requirement is written.
                                 Its tick is not applied, so it is not acknowledged and the
                                 peer sends the tick-close again after ``TC_RESEND`` cycles.
                                 Logged as CTX_ECC with the peer as id.
Reorder data rows                The row is delivered as read, with the error flag from its
                                 beat to the end of the tick. Logged as ROB_ECC with the row.
Reorder block links, read while  The tick's delivery ends after the block that holds the link
a bin is delivered               and its staged events. Rows further down its list are not
                                 delivered and the TLAST beat carries the error flag. The
                                 blocks left on the list are returned to the free blocks by a
                                 sweep over all 512 blocks, which ends within 2,048 cycles of
                                 the end of the tick, also when other lists are cut meanwhile.
                                 Later ticks do not wait for the sweep. Logged as ROB_ECC with
                                 0x8000 + block.
Reorder block links, read from   The rest of the free list is dropped and the free blocks are
the free list                    found again by the same sweep, which ends within 2,048 cycles.
                                 Events are not affected, and delivery goes on at its full rate
                                 while the sweep runs. Logged as ROB_ECC with 0x8000 + block.
================================ =============================================================

Registers
---------

All registers are 32 bits. Fields not listed read as zero and ignore
writes. Access types: RW read and write, RO read only, W1C write one to
clear, WO write only (reads zero).

========== ================ ==== ============================================================
Offset     Name             Type Fields (reset value)
========== ================ ==== ============================================================
0x000      ID               RO   31:0 0x54485241
0x004      CONFIG           RO   7:0 cores, 15:8 endpoints
0x008      CTRL             RW   0 ENABLE (0)
0x00c      STATUS           RO   0 INIT_DONE, 1 TICK_SEEN, 31:16 CUR_TICK
0x010      LOCAL_EP         RW   5:0 endpoint id (0)
0x014      EPOCH            RW   3:0 epoch (0)
0x018      CORE_ENABLE      RW   cores-1:0 (all ones)
0x01c      RESET_ID         RW   7:0 reset id (0)
0x020      SUB_MASK_LO      RW   31:0 endpoints 31 to 0 (0)
0x024      SUB_MASK_HI      RW   31:0 endpoints 63 to 32 (0)
0x028      PEER_MASK_LO     RW   31:0 endpoints 31 to 0 (0)
0x02c      PEER_MASK_HI     RW   31:0 endpoints 63 to 32 (0)
0x030      BASE_TIMEOUT     RW   15:0 cycles (1,024)
0x034      ACK_CTRL         RW   3:0 ACK_COUNT (8), 15:8 ACK_AGE cycles (128)
0x038      NAK_HOLDOFF      RW   15:0 cycles (600)
0x03c      TC_RESEND        RW   15:0 cycles (1,024)
0x040      TICK_TIMEOUT     RW   23:0 cycles (65,536)
0x044      RNR_CTRL         RW   9:0 RNR_THRESHOLD blocks (160), 31:16 RNR_PAUSE cycles (512)
0x048      ROB_RESERVE      RW   9:0 blocks (124)
0x04c      RELEASE_TICK     RO   15:0 next tick to be delivered (1)
0x050      CREDITS          RO   6:0 VC0 transmit credits, 14:8 VC1 transmit credits
0x054      FREE             RO   8:0 free retransmit slots (256), 25:16 free reorder blocks (512)
0x058      PAIR_UP_LO       RO   31:0 pair with endpoint p is up, endpoints 31 to 0
0x05c      PAIR_UP_HI       RO   31:0 pair with endpoint p is up, endpoints 63 to 32
0x060      INT_STATUS       W1C  see below (0)
0x064      INT_ENABLE       RW   see below (0)
0x068      CORE_FLAGS       W1C  cores-1:0 a core had an event dropped (0)
0x070      LOG_STATUS       RO   4:0 entries, 15:8 overflow count
0x074      LOG_DATA0        RO   4:0 cause, 31:16 stream or peer id, of the oldest entry
0x078      LOG_DATA1        RO   15:0 tick of the oldest entry
0x07c      LOG_POP          WO   any write removes the oldest entry, 8 CLEAR_OVERFLOW
0x080      TBL_ADDR         RW   table index (0)
0x084      TBL_DATA_LO      RW   31:0 endpoints 31 to 0 (0)
0x088      TBL_DATA_HI      RW   31:0 endpoints 63 to 32 (0)
0x08c      TBL_CMD          WO   0 write entry TBL_ADDR from TBL_DATA, 1 read it into TBL_DATA
0x090      STREAM_CLEAR     WO   stream number {core, endpoint} of a failed stream to clear
0x094      ECC_INJECT       RW   3:0 MEM, 4 TWO_BITS, 8 ARMED (0), see below
0x098      RESYNC           WO   5:0 peer to restart and resynchronize
0x09c      SILENCE_TIMEOUT  RW   23:0 cycles, 0 turns the timer off (16,384), see Endpoint silence
0x0a0      LOW_MARK         RW   9:0 flits (32), see Packets and sequences
0x100+16c  POLICE_CFG[c]    RW   0 ENABLE (0), 15:8 PEAK_DEPTH (1), 27:16 BURST (16)
0x104+16c  POLICE_PEAK[c]   RW   15:0 PEAK_RATE (65,535)
0x108+16c  POLICE_SUST[c]   RW   15:0 SUSTAINED_RATE (65,535)
0x400+4i   STAT[i]          RO   31:0 counter i, wraps
0x600+8c   CORE_DROP0[c]    RO   15:0 police drops, 31:16 tick-range drops, saturating
0x604+8c   CORE_DROP1[c]    RO   15:0 disabled drops, saturating
========== ================ ==== ============================================================

Writing TBL_CMD with both bits set is refused with PSLVERR. The table
index is {core, neuron bits 13:7}. The endpoint masks, table words and
pair bits use only the bits of existing endpoints; the rest read as zero.

A write to ``STREAM_CLEAR`` or ``RESYNC`` is passed on as one request in
the cycle after the access phase, and back-to-back writes give one
request each. ``STREAM_CLEAR`` uses bits 10:0 at full size and 7:0 at
layout size, and ignores the rest. A write to ``RESYNC`` with a peer that
is not an existing endpoint (32 or above at layout size) is refused with
PSLVERR.

Error injection
~~~~~~~~~~~~~~~

A write to ``ECC_INJECT`` while ``ARMED`` is 0 arms a request that flips
one data bit (``TWO_BITS`` = 0) or two data bits (``TWO_BITS`` = 1) of the
next word written to the memory ``MEM``. Bit 8 of the written value is
ignored then. ``ARMED`` reads as 1 until that write has happened and clears
by itself. While ``ARMED`` is 1, a write with bit 8 clear cancels the
request: ``ARMED`` clears and ``MEM`` and ``TWO_BITS`` keep their values. A
write with bit 8 set is ignored. A cancel takes effect from the cycle after
its access phase, so a memory written in that access cycle still takes the
flip. A write with ``MEM`` above 9 is refused with PSLVERR, a cancel
included. A request stays armed until the memory is written, the request is
cancelled or the block is reset.

=== ========= ==================================================
MEM Memory    Contents
=== ========= ==================================================
0   MCAST     Multicast table (both copies)
1   RETX_DATA Retransmit buffer rows
2   RETX_DESC Packet descriptors
3   SEND_CTX  Send stream contexts
4   WHEEL_HD  Timer wheel slot heads
5   WHEEL_NX  Timer wheel stream links
6   RX_CTX    Receive contexts
7   TICK_REQ  Tick-close requirement rows
8   ROB_DATA  Reorder buffer event rows
9   ROB_LINK  Reorder buffer block links
=== ========= ==================================================

The flip hits data bit 0, or data bits 0 and 1, of the lowest 64-bit
slice of the word, so both flips fall into one SECDED code word. A single
flip is corrected on every read of the word and counted in ``STAT[24]``.
A double flip is detected on every read, counted in ``STAT[25]`` and has
the outcome given for that memory in its unit's chapter (multicast
translation for ``MCAST``). A later write of the word clears the error.

Interrupt status bits:

=== ============ ==========================================================
Bit Name         Set when
=== ============ ==========================================================
0   CORE_FLAG    An event was dropped at ingress
1   ERROR_LOGGED An entry was written to the error log
2   STREAM_FAIL  A stream failed
3   PEER_FAIL    A peer failed to close a tick in time
4   ECC_UNCORR   An uncorrectable memory error was seen
5   ECC_CORR     A correctable memory error was corrected
6   LOG_OVERFLOW An error was not logged (log full, or a lower source in the cycle)
7   TICK_ERROR   A tick was delivered with the error flag
=== ============ ==========================================================

A status bit is set by its event whatever ``INT_ENABLE`` holds, and stays
set until software writes a one to it. A set in the cycle of the clearing
write wins. ``irq_o`` is high while a bit is set in both ``INT_STATUS`` and
``INT_ENABLE``. It is registered and follows a change of either register
one cycle later.

Statistics counters (``STAT[i]``):

=== ====================== === ====================== === ==============================
i   Counter                i   Counter                i   Counter
=== ====================== === ====================== === ==============================
0   events accepted        15  rx destination         30  SACKs sent
1   events dropped         16  rx source              31  tick-closes sent
2   copies                 17  rx duplicate           32  tick-closes received
3   empty bitmaps          18  rx epoch               33  ticks released
4   packets closed         19  rx outside window      34  ticks with error
5   data sent              20  rx no room             35  RNRs sent
6   retransmissions        21  packets accepted       36  RNRs received
7   control sent           22  events delivered       37  stream failures
8   flits sent             23  late events            38  events dropped on failed streams
9   packets received       24  ECC corrected          39  SKIPs sent
10  flits received         25  ECC uncorrectable      40  SKIPs received
11  rx CRC                 26  timeouts               41  pair restarts by resync
12  rx length              27  NAKs received          42  packets from failed peers
13  rx type                28  SACKs received         43  expiries while paused
14  rx field               29  NAKs sent              44  endpoints failed for silence
=== ====================== === ====================== === ==============================

``STAT[0]`` counts every event accepted at the event ports, and
``STAT[1]`` the ones among them that the port checks dropped.
``STAT[5]`` counts every data packet sent, and ``STAT[6]`` the
retransmissions among them. ``STAT[9]`` counts the packets that passed
the parser checks. Those that failed count under their cause in
``STAT[11]`` to ``STAT[16]``.
``STAT[24]`` and ``STAT[25]`` add one for each unit (multicast, send
side, receive side, reorder buffer) and cycle in which the unit read a
word with a corrected or an uncorrectable error. How many times a damaged
word is read is free.

A counter read includes every increment taken by the register block up to
two cycles before the end of the read's setup phase. The register block
takes an event-port transfer two cycles after it happens, so a read of
``STAT[0]`` or ``STAT[1]`` includes every event transferred at least four
cycles before the end of its setup phase (three before the end of the
setup phase at the pins).

Error log
---------

The error log is a 16-entry FIFO of (cause, id, tick). Each unit reports
at most one error per cycle. The log writes at most one report per cycle,
and a report that is not written is lost and counted.

* When several units report in one cycle, the lowest source in the order
  multicast, parser, receive contexts, reorder buffer, send contexts is
  written and the others are lost.
* While the log holds 16 entries every report is lost. The log keeps its
  16 oldest entries and never overwrites one.
* A write to ``LOG_POP`` removes the oldest entry at the end of its access
  phase. The log is full or not full for the whole of that cycle, so a
  report in that cycle is lost when the log held 16 entries before the
  pop, and is written when it held fewer. A pop of an empty log does
  nothing.
* A unit that cannot pass on a report of its own (two in one cycle, or a
  full queue of its own) passes the number of reports it lost in that
  cycle to the log, which counts each of them like the others.
* Every lost report adds one to ``LOG_STATUS.OVERFLOW``, which saturates
  at 255. A ``LOG_POP`` write with bit 8 set also clears the count, and
  the reports lost in that cycle are counted after the clear.

``LOG_STATUS.ENTRIES`` (0 to 16) counts the entries held. ``LOG_DATA0``
and ``LOG_DATA1`` show the oldest entry and read as zero when the log is
empty. ``ERROR_LOGGED`` is set in every cycle in which a report is
written and ``LOG_OVERFLOW`` in every cycle in which one is lost. A
register read returns the state at the end of its setup phase.

=== ================ ================ ========================================= ================================
No. Cause            Logged by        id                                        tick
=== ================ ================ ========================================= ================================
4   EMPTY_MAP        multicast        {core, neuron group}                      emit tick of the event
5   TABLE_ECC        multicast        table index                               emit tick of the event
6   CRC              parser           src field                                 current tick at the report
7   LENGTH           parser           src field                                 current tick at the report
8   TYPE             parser           src field                                 current tick at the report
9   FIELD            parser           src field                                 current tick at the report
10  DEST             parser           src field                                 current tick at the report
11  SOURCE           parser           src field                                 current tick at the report
16  LATE_EVENT       reorder buffer   {event chip, event core}                  delivery tick of the event
17  RETRY_LIMIT      send contexts    stream                                    0
18  RETX_ECC         send contexts    stream                                    emit tick of the packet, as read
19  CTX_ECC          receive contexts context                                   current tick at the report
19  CTX_ECC          tick tracker     peer                                      current tick at the report
19  CTX_ECC          send contexts    stream                                    0
20  PEER_TIMEOUT     tick tracker     peer                                      the tick not closed
21  ROB_ECC          reorder buffer   data row, or 0x8000 + block for a link    tick last handed to the drain
22  RESYNC_LOSS      send contexts    peer                                      0
23  STREAM_SKIP      receive contexts context                                   current tick at the report
25  WHEEL_ECC        send contexts    wheel slot, or 0x8000 + stream for a link 0
26  EP_SILENT        send contexts    endpoint                                  0
=== ================ ================ ========================================= ================================

The current tick is the one that ``STATUS.CUR_TICK`` shows. The id of a
receive context is {source endpoint, source core}, the core in the low
bits.

Causes 1 to 3 (ingress) and 12 to 15 (duplicate, epoch, window, no room)
are counted but not logged.

Reset
-----

The whole block has one reset domain. While ``rst_ni`` is low every
output is inactive: no ready, no valid, no credit. After ``rst_ni`` rises
an init sweep clears every memory (about 2,048 cycles at full size).
During the sweep register accesses work, table commands wait, the event
ports are not ready, the delivery port is not valid, ``link_down_o`` is
high and no credit is returned. Registers return to their reset values.

An APB access that is under way when ``rst_ni`` falls, and that the master
holds as APB4 requires, is carried out again after the reset. Its first
cycle after ``rst_ni`` rises is taken as its setup phase, and it completes
with two wait states as an access that began in that cycle. It ends like
any other access: a read returns the register after the reset, a write
takes effect on the reset values, and PSLVERR is given only by the rules of
the APB4 slave section.

A reset in mid-traffic loses the block's state. The router discards the
block's partly sent packet and both sides set their credits afresh when
``link_down_o`` falls. The peers of a reset block need not be reset with
it: each restarts its pair with the block when the block's RS_REQ with a
new reset id arrives (Resync and stream failure).

Concurrent requests
-------------------

Where two requests meet on one resource the outcome is fixed as follows.

* A table write and a lookup of the same entry: a lookup issued before the
  write's cycle uses the old bitmap, one issued after uses the new one,
  and all copies of one event come from one lookup.
* Two closes, or a close and an acknowledgment, of one stream in adjacent
  cycles: each sees the result of the other in arrival order.
* An acknowledgment for a slot that is queued for transmission or being
  read: the transmission is discarded or completed, and the slot is freed
  afterwards.
* A tick pulse while events wait in port registers: the waiting events
  belong to the ending tick, and the tick's marker follows them.
* A tick pulse in the cycle an event is accepted: the event belongs to the
  ending tick.
* A tick-close read of a stream and a close of the same stream: the read
  follows every close that came before the tick's marker and none that
  came after it.
* A duplicate and a new packet of one context in adjacent cycles: each is
  decided against the state left by the one before.
* An old tick-close after a newer one from the same peer: acknowledged
  and ignored.
* An APB write of a setting while traffic runs: takes effect from the
  next cycle; the order against traffic in flight is free.
