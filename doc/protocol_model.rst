Protocol models
===============

The link protocol of one stream and the pipelines that hold its state are model-checked with
rumur before the context RTL is written. There are five Murphi models in ``dv/murphi``. The
message model (``sr_tick_close.m``) has a sender and a receiver joined by lossy reordering
links. The cycle model (``rx_pipeline.m``) has the receive-context pipeline and the send-side
close queue, clock by clock. The resync model (``resync.m``) has the handshake that sets the
pair epoch after a reset. The RNR model (``rnr_pause.m``) has one stream, the reorder buffer of
its receiver and the receiver-not-ready pause, and the drain model (``rnr_drain.m``) extends it
to two streams with loss, NAK, expiry, the RNR rate limit and the tick-close read. ``make model``
runs all five. It runs outside CI.

Message model
-------------

The sender holds the next sequence ``N``, the oldest unacknowledged sequence ``U``, the current
tick and a pool of retransmit slots. A slot is free, parked, queued, sent or releasing (acknowledged while a
transmission of it is queued). The receiver holds the expected sequence ``E``, the bitmap of
``E+1`` to ``E+3``, the SACK-due and tick-close-acknowledgment-due flags, the newest applied
tick-close, the requirement of the oldest unclosed tick, the last closed tick and the emission
tick of a packet refused at ``E``.

Four links carry messages, each a small unordered set from which any message can be taken,
delivered or lost.

================ ========= ===================================================
Link             Depth     Messages
================ ========= ===================================================
data, forward    2         data packet (sequence, emission tick)
data, reverse    1         piggybacked acknowledgment (cumulative value)
control, forward 2         tick-close (tick, required next sequence)
control, reverse 1         SACK or NAK (base, bitmap, newest tick-close received)
================ ========= ===================================================

No more than three messages are in transit at once over all links. Duplicates come from
retransmission, from tick-close re-sends and from acknowledgments sent again. Timers, the
coalescing of SACKs, the NAK holdoff and a full reorder buffer are nondeterministic. A full
buffer clears only when a tick is closed, which is the case where a refused packet can hold a
tick back.

Every case that a correct peer cannot produce is an ``error`` in the model. The checks are:

* every packet is accepted exactly once, and an accepted packet is the one that the sender holds
  under that sequence (a stale copy taken as new is an error),
* no slot is freed before its packet has been accepted,
* no tick is closed while a packet emitted at or before it has not been accepted,
* the receiver never closes a tick that the sender has not ended,
* the oldest unacknowledged packet is always held, and only packets inside the window are sent,
* from every reachable state, a state can be reached in which every packet is acknowledged and
  every ended tick closed (a rumur ``liveness`` property), and no state is stuck (rumur's
  default deadlock check).

Only the differences of sequences and ticks matter, so each state is stored with ``U`` and the
last closed tick at zero, and values that can no longer change an outcome (a copy behind
``U``, a tick at or before the closed one) are stored in one form. The checker therefore sees
every position of the window in the sequence space, wrap included, and the state count does not
grow with it.

Cycle model
-----------

The receive side has two contexts in a one-read one-write RAM. An operation reads the RAM in
stage 1, is modified in stage 2 and writes in stage 3. A read in the cycle of a write to the same
address returns the old word. The word entering stage 2 is forwarded from stage 2 (which has
priority) or from stage 3 when either holds an older operation of the same context. The
operations are data packet decisions, tick-close requirement writes and SACK builds. A SACK
build is issued only for a context whose SACK-due flag is set and clears the flag when it
issues. A data operation sets the flag when it writes.

The send side has two streams. Closes and the tick marker share a close queue of depth 2 that
feeds the same three-stage pipeline with forwarding. When the marker leaves stage 3, the
tick-close build issues one next-sequence read per stream.

Every operation is also applied, in issue order, to a sequential copy of the contexts. The
model checks that each operation's stage 2 result equals the copy's, that the RAM equals the
copy whenever the pipeline is empty, that a context with an unreported packet always has its
SACK-due flag set or a data operation in the pipeline, and that no tick-close read returns less
than the next sequence after the last close ahead of the marker.

Sizes and results
-----------------

``make model`` runs each check on one thread with a limit of 300 s of wall time, and a run
passes only if the checker finishes and reports no error. The machine is shared, and under a
load of eight parallel jobs a run gets between a tenth and a sixth of a core. The message model
is therefore run in two cut-down forms, each sized to need about 15 s of processor time, so
that it ends within the limit even with a tenth of a core.

============ ============================================================ ============ ========
Run          Size                                                         States       Time
============ ============================================================ ============ ========
window       message model, window 3, four slots, sequence space 16,      140,678      95 s
             no tick-close or refusal
tick_close   message model, window 3, two slots, data link depth 1,       328,130      82 s
             at most two messages in transit, acknowledgments in SACK
             and NAK only (``PIGGYBACK`` 0), ticks modulo 8, at most two
             ticks open
pipelines    cycle model, both sides                                      269,331      132 s
============ ============================================================ ============ ========

The window run covers selective repeat with parking (four slots against a window of three) and
reordering of data packets, with three messages in transit. The tick_close run covers
tick-close loss, re-send and reordering, the refusal rule and the newest-tick rule, with at most
two packets held. Its reverse link still carries SACKs and NAKs, so the piggybacked
acknowledgment, which the window run covers, is left out there.

The earlier sizes, window 4 with five slots and the tick_close run with window 4, three
messages in transit and piggybacked acknowledgments, had 1,448,744 and 3,707,844 states. Run
alone on the loaded machine, the first took 191 s of processor time and 1,296 s of wall time,
and the second had reached 900,000 states after 288 s when it was stopped. Both ran past the limit in
``make model``. Window 3 with four slots takes 13.6 s of processor time, and the tick_close
run 15.4 s (``/usr/bin/time`` on the verifiers built by ``make model``).

The times in the tables of this chapter are wall times from one run of ``make model`` under a
load average of about 40, in which all eight runs passed. The whole target took 15 minutes of
wall time and 3 minutes 23 s of processor time. The three RNR runs were repeated on their own,
with ``dv/murphi/run.sh`` and the runs as arguments, after the packet at ``U`` became part of
the specification's rule and the default of the model.

Resync model
------------

The resync model (``resync.m``) has two instances, side 0 with the lower endpoint id and side 1
with the higher, and one network of three messages shared by both directions. A message can be
delivered in any order, lost or duplicated. Either side can be reset at any point, at most twice
in all, and takes a new ``RESET_ID`` (its last one plus one) and any ``EPOCH``. Boot is a reset of
both sides. Each side holds its ``RESET_ID`` and ``EPOCH``, the pair epoch, whether the pair has
been up since its last reset and since its last restart, its open request, the awaited RS_CONF
(reset id and epoch), the wait for the peer's request after an answer with the kept bit clear,
and the reset ids of the last two requests it answered. The rules are those of the Resync and
stream failure section of the specification. RS_REQ and RS_ACK are re-sent at any time while open,
RS_CONF answers every RS_ACK of the closed request, and a side that is up sends data packets with
its pair epoch. As the specification requires, no resync packet outlives a reset, so every resync
packet in the network is removed at a reset.

Ghost state gives every side a run number, which changes when its sequence state is set to zero
while it was not zero (a restart, or a reset after the pair had been up). Each side records the
peer run it last synchronized with. The checks are:

* when both sides are up, they have one pair epoch and each is synchronized with the other's
  current run,
* a data packet accepted (pair up, matching epoch) was sent by the peer's current run for the
  receiver's current run, so no stale packet is taken as new,
* no side restarts twice for one reset of its peer,
* from every state the pair can come up on both sides (``liveness``), and no state is stuck.

As the specification assumes, no packet outlives a reset and the configuration after it, so the
run ``resync`` removes every message at a reset. Only the relation of the boot values matters, so
side 0 boots with reset id 0 and ``EPOCH`` 0, and side 1 with reset id 0 or 1 and ``EPOCH`` 0 or 1.

The run ``resync_one_side`` (``FLUSH`` set to 2) resets only side 1 after boot and lets a data
packet that side 1 sent for side 0's current run stay in the network across the next reset of
side 1, but not across a later one. It checks that the answer of a side that still awaits a
confirmation never takes the new run onto the epoch of the old one.

================= ============ ====== ========
Run               States       Time   Result
================= ============ ====== ========
resync            771,400      166 s  no error
resync_one_side   114,872      17 s   no error
================= ============ ====== ========

The states and times were measured by ``make model`` (rumur, ``cc -O2 -mcx16``, a 300 s limit
per run) in the run described under Sizes and results. The resync run is the closest to the
limit, at 34 s when the machine was idle.

Counterexamples
~~~~~~~~~~~~~~~

With ``FLUSH`` set to 0, data packets stay in the network across any number of resets, and the
model finds a stale data packet accepted as new after 502,386 states. After boot side 1 is up on
epoch 0 while side 0 still awaits side 1's RS_CONF. Side 1 sends a data packet and is reset twice,
and software writes ``EPOCH`` 0 each time. Side 0 answers the first new request on epoch 1,
because it still awaits a confirmation on epoch 0, and the second on the request's epoch 0, which
the packet from two resets back carries.
That packet is then accepted as the first packet of the new run, and the true first packet is
dropped as a duplicate. This case is the reason why the specification bounds the stay of every
packet in the network, not only of resync packets.

Before the answer rule for a side that awaits a confirmation, ``resync_one_side`` found a stale
packet after 36,672 states: side 0 awaits side 1's RS_CONF on epoch 0 while side 1 is up and
sends data, side 1 is reset with ``EPOCH`` 0, and side 0 answers its new request on epoch 0.

Two earlier forms of the rules failed in this model and were changed in the specification:

* With one remembered reset id per pair, a request of the peer from one reset back was taken as
  new after the next handshake, and an RS_CONF from before the peer's reset then ended the wait
  that it had opened. The pair came up on two epochs.
* With the kept bit of RS_ACK meaning "up since reset", a side whose request had been answered
  but that had not yet been up answered with the kept bit clear. Its peer then waited for a
  request that never came, and the pair stayed half up.

RNR model
---------

The RNR model (``rnr_pause.m``) checks that a receiver cannot be stopped by its own pauses. It
has one stream from a to b. The sender closes two packets, each at its current tick, with its
events either in the next bin or, far ahead, in the bin after that. It sends queued packets in
sequence order, sends the packet at ``U`` again on a timer expiry and takes cumulative
acknowledgments. The receiver accepts packets in sequence order only. Its reorder buffer holds
two blocks, one per packet, with a reserve of one block and an RNR threshold of two free
blocks. A packet is admitted when the free blocks hold it and the reserve, or hold it alone and
the packet was emitted before the release tick ``R``. Bin ``R`` is released when the sender's
tick has reached ``R`` and every packet emitted before ``R`` has been accepted. This stands for
the tick-close exchange, which the message model checks. Every packet is closed by tick 2, and
the ticks go on until every bin is released. Data packets, acknowledgments and RNRs can be
lost. The data link holds one packet, so data packets are not reordered.

The receiver raises an RNR when a data packet arrives while fewer than the threshold of blocks
are free, and when it refuses a packet. The RNR carries ``R``. When it reaches the sender, the
sender is paused, and the kept release tick ``T`` is raised to the RNR's value when that is
later. ``EXEMPT`` selects the rule, and 2 is that of the specification:

====== ====================================================================================
EXEMPT Packets that pass the pause
====== ====================================================================================
0      none (the rule before the exemption)
1      those emitted before ``T``: they leave as new data, an expiry at ``U`` sends them
       again, and an RNR that raises ``T`` sends again at once those that the raise made
       exempt and that were sent and are not acknowledged (all of them at the first RNR)
2      as 1, and the packet at ``U`` as well, which every RNR sends again when it was sent
       and is not acknowledged (the default)
====== ====================================================================================

At the end of a pause every queued packet, and every one sent and not acknowledged, is sent
again. How long a pause lasts is set by ``CHAIN``:

===== ===================================================================================
CHAIN A pause ends
===== ===================================================================================
0     once no RNR is due at the receiver and none is in flight, that is, as soon as
      nothing could renew it. Pauses follow each other without a gap.
1     only when the receiver has at least the threshold of free blocks. The receiver can
      send an RNR at any time while it has fewer, so the chain of pauses need not end.
2     once no RNR is due or in flight and the receiver has at least the threshold of
      free blocks. The receiver sends an RNR only for a cause, as in the design. A lost
      RNR then ends nothing, which is worse than the design, where the pause times out.
===== ===================================================================================

The checks are:

* no packet is acknowledged before it has been accepted,
* no event arrives for a bin that has been released,
* no bin is released while a packet emitted before its tick has not been accepted,
* from every reachable state, a state can be reached in which every tick is released and
  every packet acknowledged (a rumur ``liveness`` property). After that state the run starts
  again, so no state is stuck.

============ ===================================== ============ ========
Run          Rule, pause                           States       Time
============ ===================================== ============ ========
rnr          EXEMPT 2, CHAIN 0                     852,108      21 s
rnr_chain    EXEMPT 2, CHAIN 1                     704,285      16 s
rnr_cause    EXEMPT 2, CHAIN 2                     581,228      11 s
============ ===================================== ============ ========

Without the exemption (``EXEMPT`` 0) and with ``CHAIN`` 1, the liveness property fails after
625,275 states. Packet 0 is emitted in tick 0 with its events in bin 2 and is accepted, so one
block is free and the receiver is below its threshold. Packet 1 is emitted in tick 1 and not yet
sent. Once bin 1 is released, packet 1 holds back bin 2. A copy of packet 0 arrives and its RNR
pauses the sender. Packet 1 now waits for the end of the pause, which needs a free block, which
needs the release of bin 2. This is the stop of the overload drain. It can be run with
``bash dv/murphi/run.sh "rnr_old rnr_pause EXEMPT=0 CHAIN=1"``. With ``CHAIN`` 0 the old rule
passes (791,019 states): when a pause ends, the oldest packet goes first, and that is the one
that holds back the release. In the design a short gap between two pauses lets only a few
packets out and the streams take turns, so the old rule can hold the release for many pauses.
The model has one stream and no gap length, so it shows the stop only for a chain without end.

With ``EXEMPT`` 1, the exemption by ``T`` alone passes with ``CHAIN`` 0 (831,883 states) and
with ``CHAIN`` 1 (684,906 states), but ``T`` can be older than ``R``. A packet emitted in tick ``R`` is refused
while ``R`` is current and is not exempt under the RNR of that time. After the release of ``R``
it holds back the next release, but it is exempt only once an RNR carries the new ``R``. The
receiver of ``rnr_chain`` can send such an RNR at any time. With ``CHAIN`` 2 it needs a cause,
and the model reaches a deadlock after 80,760 states: packet 1, emitted in tick 1, is refused
while ``R`` is 1, its RNR carries 1, packet 0 is acknowledged and bin 1 is released. Nothing is
left to send, so no RNR follows. In the design the pause then ends after ``RNR_PAUSE`` cycles,
so the release waits for the end of a pause once per tick while the receiver stays below its
threshold. With ``EXEMPT`` 2 the waiting packet is the one at ``U`` and passes, and
``rnr_cause`` finds no error. With more than one stream, a packet behind ``U`` of its stream can
still wait in this way, which the model does not show.

Drain model
-----------

The drain model (``rnr_drain.m``) asks whether the drain after an overload can stop when packets
are lost. It is the RNR model at the smallest size that has every part of that case: two
streams from a to b, the window, loss, NAK, expiry, the RNR rate limit and the read of the
tick-close sequences.

Stream 0 closes two packets and stream 1 one, each at the sender's current tick, in ticks 0 and
1. The events of stream 0 go into the next bin and those of stream 1 into the bin after it, so
that stream 1 holds a block longer. A stream has a window of two packets, and a packet beyond
it is parked until U moves. The sender sends the lowest sendable sequence of a stream, resends
the packet at ``U`` on an expiry and the named packet on a NAK, and takes SACKs with their
cumulative value and a bitmap bit.

The receiver accepts packets out of order within the window. It sends a SACK after each
accepted packet or duplicate, and a NAK for ``E`` when a packet arrives beyond a gap. Its
reorder buffer holds three blocks, one per packet, with a reserve of one block and an RNR
threshold of two free blocks, and the admission and refusal rules are those of the reorder
buffer in the specification. A refused packet at ``E`` keeps its emit tick until ``E``
advances. The receiver raises an RNR cause when a packet arrives while it is below its
threshold and when it refuses a packet. It sends at most one RNR per rate window, which ends
at a free moment, and keeps a cause seen meanwhile. An RNR carries ``R``.

At the end of each tick the sender reads the next sequence of each stream for the tick-close,
which the receiver applies at once. The message model checks the tick-close exchange. Bin
``R`` is released when the sender's tick has reached ``R``, a tick-close for ``R - 1`` or later
has been applied, and every stream has closed ``R - 1`` by the specification's rule, that is,
``E`` has reached the requirement of the newest tick-close or the packet at ``E`` was refused
with an emit tick after ``R - 1``.

The sender's pause follows the specification. An RNR pauses the sender and raises the kept
``T``. Packets emitted before ``T`` and the packet at ``U`` of each stream are exempt. Each RNR
resends, stream by stream, the packets that its raise of ``T`` made exempt and the packet at
``U``. At the end of the pause every held or unacknowledged packet is sent again, and the kept
``T`` is forgotten at a free moment after it. A pause ends once no RNR is in flight and the
receiver's rate window has ended.

Constants select the rule, and the default of each is the specification's rule:

================ =========================================================================
Constant         Meaning
================ =========================================================================
``TC_READ``      0: the tick-close lists the next sequences as of its marker. 1: the read
                 comes at any time after the tick ended and can count packets closed in
                 the next tick (review finding L5).
``HOLD_EXEMPT``  0: a held packet that becomes exempt, for example when an acknowledgment
                 moves ``U`` to it, leaves at once. 1: it waits for the next RNR or the end
                 of the pause.
``LATE_WALK``    0: the resend of an RNR that reaches a stream after the pause ended sends
                 nothing. 1: it sends every held or unacknowledged packet of that stream
                 again.
``CHAIN``        1: the packets of other streams give the receiver a cause for an RNR
                 whenever it is below its threshold, and the pause ends only when it is not.
                 0: only the model's own packets give a cause.
``LOSSES``       Data packets lost in one run (acknowledgments and RNRs too with
                 ``LOSE_CONTROL`` 1).
``TC_CHECK``     1: the invariant on the tick-close read below is checked.
================ =========================================================================

The checks are:

* no packet is acknowledged before it has been accepted,
* no event arrives for a bin that has been released,
* no bin is released while a packet emitted before its tick has not been accepted,
* the tick-close for ``t`` requires only packets emitted in ``t`` or earlier,
* no packet is sent twice by one pause, once at its end and once by the resend of an RNR,
* a message that a correct peer cannot send is an error: an acknowledgment beyond ``N``, a NAK
  of a packet never sent, a data packet never sent, and an RNR whose ``T`` lies beyond the
  sender's tick plus one,
* from every reachable state, a state can be reached in which every tick is released and every
  packet acknowledged (``liveness``), and no state is stuck.

============ ======================================= ============ ======== ==========
Run          Rule, pause, loss                       States       Time     Result
============ ======================================= ============ ======== ==========
drain        specification, ``CHAIN`` 1, one lost    2,464,867    232 s    no error
             data packet
drain_cause  specification, ``CHAIN`` 0, no loss     1,391,075    133 s    no error
============ ======================================= ============ ======== ==========

Both runs are part of ``make model``. Their times are wall times under a load average of about
28, from one call of ``dv/murphi/run.sh`` with the two runs and the old-rule runs below in
turn. The run ``drain`` is the closest of all runs to the 300 s limit. A trial that lost only packets
of stream 0 gave 2,434,890 states, so the loss on stream 1 is not what makes the run large.
``CHAIN`` 0 with a lost packet was not run: without loss it has about 1.4 times the states of
``CHAIN`` 1, which would put it past the limit. Loss is therefore checked only with the other
streams renewing the pause. The old-rule runs are
called with the runs as arguments, for example
``bash dv/murphi/run.sh "drain_l5 rnr_drain TC_READ=1"``.

The old rules were run with one switch each:

* ``TC_READ`` 1 breaks the tick-close invariant after 15 states (run ``drain_l5``): stream 0
  closes a packet in tick 1 and the read for tick 0 comes after it. The top-level test
  ``test_tick_close_as_of_marker`` checks the same read in the design. With the invariant off and without loss
  (``TC_READ=1 TC_CHECK=0 LOSSES=0``) the liveness property holds, 2,101,343 states in 135 s.
  The packet of tick ``t + 1`` that the tick-close requires is either accepted or, when it is
  refused at ``E``, closes ``t`` by the refused-head rule, and it is the packet at ``U`` once the
  packets before it are acknowledged, so it passes the pause.
* ``LATE_WALK`` 1 sends a packet twice after 36,725 states (run ``drain_walk``). Both packets of
  stream 0 are accepted and the receiver falls below its threshold. Its RNR pauses the sender,
  bin 1 is released, and the pause ends before the resend of the RNR has reached stream 0. The
  end of the pause sends both packets again, and the late resend sends the first once more.
* ``HOLD_EXEMPT`` 1 passes (run ``drain_hold``, 2,495,059 states). A held packet at ``U``
  leaves at the next RNR, which resends it, or at the end of the pause.

The model therefore does not find the stop of the overload drain with loss, on the old rules or
on the new one. Its timers are free: a pause, a rate window and an expiry can end at any moment.
The liveness property asks only that the release stay reachable, and with free timers a
schedule always exists in which the pause ends, or an RNR resends the packet at ``U``, before
the next RNR renews the pause. A held packet waits at most until then. The stop seen at the top
level needs a sequence of pauses, each renewed before the resend at the end of the last one
reached the waiting streams, which depends on the pause length, the link delay and the resend
over 32 streams. A model with counted time would be needed to show it. With ``CHAIN`` 1 and an
RNR only for a cause, which an earlier form of the model had, ``HOLD_EXEMPT`` 1 reaches a state
with no rule enabled after 246,726 states: the packet at ``U`` is held, nothing is in flight,
and the pause cannot end while the receiver is below its threshold. The design ends such a pause
after ``RNR_PAUSE`` cycles, so that state is not one of the design.

What the models leave out
-------------------------

* In the message and cycle models: epoch resync, stream-skip, receiver-not-ready pauses, the
  retry limit and stream failure.
* In the RNR model: more than one stream and the order of streams in a resend, NAKs,
  selective acknowledgment and out-of-order acceptance, real pause and timer lengths, the
  rate limit of one RNR per ``RNR_PAUSE`` cycles, the quiet time after a pause, the retry
  count, the reorder window, events of one packet in more than one bin, and the wrap of tick
  numbers (``T`` is compared without it). The kept ``T`` is never forgotten, while the
  specification forgets it ``BASE_TIMEOUT`` cycles after a pause.
* In the drain model: more than two streams and the order of streams in the resend at the end
  of a pause, real pause, rate, delay and timer lengths, the retry count and stream failure,
  the transport of the tick-close (applied at once), a SACK with more than one bitmap bit, the
  reorder window, the backlog bound and the send side's queues, RNRs with a zero pause, and
  more than one lost message per run (``LOSSES`` 1, data packets only). With ``LATE_WALK`` 0
  the resend of an RNR is taken at its arrival, because a late one sends nothing, and with
  ``TC_READ`` 0 the read is taken at the end of the tick.
* In the resync model: more than one peer, the ``RESYNC`` register and mask changes, the data
  sequences (a run number stands for them), the restart's freeing of slots, and timers (a
  re-send is a nondeterministic choice). Reset ids do not wrap within the two resets, the epoch
  space is 4 instead of 16, and there are at most two resets after boot.
* More than one stream or peer, and the reorder buffer's bins. A packet stands for its events.
* Real timer, coalescing and holdoff values. Each is a nondeterministic choice.
* The read phase of a transmission, which is merged with the queued state.
* The second requirement register of a receive context. With at most two ticks open, only one
  tick can wait for a requirement.
* Refusal for an event beyond the 64-bin window, and the reserve sizing (a packet emitted at or
  before the tick being closed is always admitted).
* In the cycle model: refused packets, NAK-due, and on the send side every user of the send
  context other than close and tick-close reads.

The models also assume that a copy of a packet or acknowledgment does not outlive the sender's
progress over half the sequence space, and that a tick-close does not outlive half the tick
space. Any modular scheme needs this assumption. In the design, half the space is 32,768
sequences or ticks.

Rules settled by the model
--------------------------

Acknowledgments and retransmission:

* A cumulative acknowledgment ``A`` (piggybacked, in a SACK or as the base of a NAK) is applied
  only when ``U < A <= N``. An ``A`` at or behind ``U`` is ignored. An ``A`` beyond ``N`` cannot
  come from a correct peer, and the design drops it and counts it as a protocol error.
* The bitmap of a SACK is applied to the sequences from ``U`` to ``N-1`` even when the SACK's
  cumulative value is stale.
* A NAK requeues each listed sequence from ``U`` to ``N-1`` whose packet has been sent.
  A packet already queued is left alone. A NAK never names a parked packet.
* A NAK lists ``E`` and only the holes below the highest sequence received.
* A timer expiry requeues ``U`` only if that packet has been sent and is not already queued.
* A slot acknowledged while sent is freed at once. A slot acknowledged while queued is held
  until its transmission is sent or discarded, and only then goes back to the free list.
* A parked packet is moved to the new-data queue as soon as an acknowledgment moves ``U`` to
  within the window of its sequence.

Receiver:

* A data packet more than the window ahead of ``E`` cannot come from a correct sender, and the
  design drops it and counts it.
* An accepted packet and a duplicate both make a SACK due. The duplicate does so at once.
* A refused packet changes neither ``E`` nor the bitmap and is not acknowledged. If it is the
  packet at ``E``, its emission tick is kept until ``E`` advances.
* Only a packet emitted after the tick being closed can be refused for room.

Tick-close:

* A tick marker is held in the close queue until the previous tick-close has been built. The
  sender re-sends only the newest tick-close built, and stops when a control packet
  acknowledges that tick or a later one.
* Every tick-close received, newer or not, makes a tick-close acknowledgment due. With no
  SACK due, the acknowledgment goes out in a SACK with the current ``E`` and bitmap.
* A tick-close that is not newer than the newest applied one changes nothing else. A newer one
  sets the newest tick and the requirement.
* Closing a tick raises the newest applied tick to at least that tick and drops the requirement
  when no newer tick-close is held, so a late tick-close for a closed tick is ignored.
* Tick ``t`` (the oldest unclosed) is closed when the newest applied tick-close is ``t`` or later
  and ``E`` has reached the requirement, or when the packet at ``E`` was refused with an
  emission tick later than ``t``.

Pipelines:

* The word for stage 2 is taken from stage 2 first, then stage 3, then the RAM.
* A SACK build clears the SACK-due flag when it issues. A data operation of the same context
  that writes in that cycle is seen by the build through the RAM, so the flag is not needed
  again.
* Tick-close next-sequence reads go ahead of the close queue, and the build starts when the
  marker leaves stage 3.

Running
-------

``make model`` calls ``dv/murphi/run.sh``, which copies each model into ``build/murphi``, sets
the constants of the run, generates the verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it under ``timeout``. It prints the state count and time of each run
and exits non-zero if any run fails, times out or prints no result. Runs given as arguments
(name, model and constants in one word each) replace the list. ``MODEL_TIME_LIMIT``
changes the limit and ``MODEL_DIR`` the output folder. rumur comes from the Debian package of
the same name.
