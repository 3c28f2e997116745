Protocol models
===============

The link protocol of one stream and the pipelines that hold its state are model-checked with
rumur before the context RTL is written. There are three Murphi models in ``dv/murphi``. The
message model (``sr_tick_close.m``) has a sender and a receiver joined by lossy reordering
links. The cycle model (``rx_pipeline.m``) has the receive-context pipeline and the send-side
close queue, clock by clock. The resync model (``resync.m``) has the handshake that sets the pair epoch after a reset.
``make model`` runs all three. It runs outside CI.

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

``make model`` runs four checks with rumur v2025.02.02 and a limit of 300 s each on one
thread. The resync run is described with the resync model. The message model is run in two cut-down forms because the whole model (five slots,
data link depth 2, tick-close on) did not finish within the limit. A run passes only if the
checker finishes and reports no error.

============ ============================================================ ============ ========
Run          Size                                                         States       Time
============ ============================================================ ============ ========
window       message model, window 4, five slots, sequence space 16,      1,448,744    176 s
             no tick-close or refusal
tick_close   message model, window 4, two slots, data link depth 1,       3,707,844    228 s
             ticks modulo 8, at most two ticks open
pipelines    cycle model, both sides                                      269,331      20 s
============ ============================================================ ============ ========

The window run covers selective repeat with parking and reordering of data packets. The
tick_close run covers tick-close loss, re-send and reordering, the refusal rule and the newest-tick
rule, with at most two packets held. The times were measured by ``make model`` and include the liveness pass.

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
resync            771,400      34 s   no error
resync_one_side   114,872      5 s    no error
================= ============ ====== ========

The states and times were measured by ``make model`` (rumur, ``cc -O2 -mcx16``, a 300 s limit
per run) on a shared machine.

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

What the models leave out
-------------------------

* In the message and cycle models: epoch resync, stream-skip, receiver-not-ready pauses, the
  retry limit and stream failure.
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
and exits non-zero if any run fails, times out or prints no result. ``MODEL_TIME_LIMIT``
changes the limit and ``MODEL_DIR`` the output folder. rumur comes from the Debian package of
the same name.
