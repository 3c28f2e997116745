Ingress
=======

The ingress unit (``thr_ingress``) takes events from the 32 core ports,
checks and polices them, and writes the ones that pass into a queue that
the multicast unit reads two entries at a time. Each port has a one-event
register. A 32-to-4 knockout concentrator (``thr_knockout``) takes up to
four eligible registers per cycle in two pipeline stages, and a shifter
writes them into four
FIFO banks that act as one queue of 64 entries (``thr_ingress_fifo``). A
register is the only place where an offer waits, so an offer that loses in
the concentrator is held back and never lost. Tick markers enter the same
queue behind the events of the tick that ended.

============================ ================================================
Block                        Contents
============================ ================================================
Port registers               one event, its emit tick, its tick generation
                             and whether that generation is the oldest open
                             one, per port
``thr_policer``              peak and sustained token buckets, one per core
``thr_knockout``             four sections of 2x2 contention elements in two
                             stages, the loser register between them, the
                             priority offset and the winner register
``thr_ingress_fifo``         shifter, four banks of 16 entries, two-lane read
Pending markers              ring of eight ended ticks, the newest of
                             which can take a later tick
============================ ================================================

Ports
-----

====================== ===== ================================================
Port                   Dir   Use
====================== ===== ================================================
``init_done_i``        in    init sweep done, ports may accept
``cfg_i``              in    ``enable``, ``core_enable`` and ``local_ep``
``police_cfg_i``       in    policer settings per core
``tick_i``             in    tick pulse
``tick_num_i``         in    number of the tick that begins
``cur_tick_o``         out   current tick, ``tick_num_i`` from the cycle after
                             the pulse
``tick_seen_o``        out   set after the first pulse
``ev_valid_i``         in    event valid per core
``ev_ready_o``         out   event ready per core
``ev_data_i``          in    event per core
``ready_ahead_o``      out   ready two cycles on for certain, unless an event
                             is accepted in the next cycle
``out_valid_o``        out   queue output valid, lane 0 oldest, lane 1 only
                             with lane 0
``out_ready_i``        in    queue output ready, lane 1 only with lane 0
``out_entry_o``        out   queue entries
``core_drop_valid_o``  out   one-cycle drop pulse per core
``core_drop_cause_o``  out   cause of the drop
``accepted_o``         out   events stored in the previous cycle
====================== ===== ================================================

Normal operation
----------------

Acceptance
~~~~~~~~~~

``ev_ready_o[c]`` is ``init_done_i`` and ``tick_seen_o`` and an empty
register c, while fewer than seven markers are pending (see Markers during
a stall), and it depends on no valid input. An event accepted in cycle n
is checked in that cycle in this order: disabled (``cfg_i.enable`` or
``cfg_i.core_enable[c]`` clear), delivery tick out of range ((tick - stamp)
modulo 2^16 outside 1 to 63, where the stamp is ``cur_tick_o`` in cycle n),
and policer. A dropped event leaves the register empty, and
``core_drop_valid_o[c]`` with its cause is asserted in cycle n+1. A passing
event is written into the register with its source rewritten (``chip`` is
``local_ep[5:2]`` and ``core`` is ``{local_ep[1:0], c}``), the stamp as its
emit tick and the current tick generation. ``accepted_o`` counts these
events in cycle n+1.

Policer
~~~~~~~

Each core has a peak bucket of ``peak_depth`` tokens filled at
``peak_rate``/65536 tokens per cycle and a sustained bucket of ``burst``
tokens filled at ``sustained_rate``/65536 tokens per cycle. These are the
peak rate, sustained rate and maximum burst size descriptors of "Broadband
and flexible switching systems", section 5.4. Levels have 16 fractional
bits. An event conforms when both levels hold at least one whole token.
Every cycle each level is updated as::

   level = min(level - take + rate, cap)

where take is one token when a conforming event was stored in that cycle.
Subtracting before the cap means that a level never goes below zero when a
cap is lowered, and a level above a lowered cap is cut to it in the next
cycle. Raising a cap does not add tokens. Both next levels, with and without
the take, are registered, and the take of the cycle selects one of them in
the next cycle, so the result of the port checks does not pass through the
adders. The next levels are computed from both registered levels in
parallel, and the registered take chooses among the capped results, so the
take does not pass through the adders either. The rates are registered as
well, so a rate that is written counts from the following cycle. While ``enable`` is clear every
event conforms and both levels are held at their caps, so settings written
while the policer is off start with full buckets. Both buckets leave reset
at their largest value, which the first cycle cuts to the caps.

Concentrator
~~~~~~~~~~~~

The concentrator is the knockout concentrator of "Broadband and flexible
switching systems", sections 2.1.2 and 2.1.3, with one section per output.
The eligible registers of a cycle form a set. Line i of every section
carries port (offset + i) modulo 32, where the offset is that of the set.
A section is a tree of 2x2 contention elements in which the left input
wins when it is active. The winner of section k is the k-th output, and
every other active line stays active in section k+1, so exactly min(K, L)
of the K registers of a set are taken, where L is four or the free queue
entries if fewer. The grant count of a set is known in the cycle it enters,
from the count of its registers, and is taken from the credits then.

The lines are not rotated in the RTL. Each section finds the first active
port at or after the offset, wrapping, by a search over the active ports
twice over, where the first copy is masked to the ports at or after the
offset. The mask is registered with the offset, so the search starts from
flops. The result is the same as that of the tree of contention elements.

Sections 0 and 1 decide a set in the cycle it enters. Their losers are
registered, in line order with the offset of the set, and sections 2 and 3
decide on them in the next cycle, as the delay elements between the
sections of the reference do. A register is freed at the end of the cycle
in which it wins, so it can accept again one cycle later. A register that
was offered in a set and not taken in its first stage sits out the next
set, and a register that loses in both stages is offered again two cycles
after its first offer.

The last winner of a set gives the offset of the set two cycles later, so
the even and the odd sets each keep their own round robin. A register that
stays eligible is offered in every other set, and in those sets it is
taken before any other register is taken twice in them, that is after at
most 31 other grants there. While the read side drains two entries per
cycle, each of its sets takes two registers, so it is taken at most 32
cycles after it is first eligible, and the register is not ready for at
most 32 cycles.

Queue
~~~~~

Winners enter the queue in section order, starting at a running bank
pointer, so bank b holds queue positions b, b+4, b+8 and so on. The read
side presents the heads of the bank at the read pointer and of the next
bank. A credit counter of free entries, less the entries promised to
winners still in the pipeline, limits the concentrator, so a bank never
overflows. The winners of a set enter the queue in the cycle after each
stage decides them, and a winner of the second stage enters together with
the winners of the first stage of the next set, ahead of them. An event
reaches ``out_valid_o`` two cycles after the cycle in which it wins, which
is two cycles after its set enters for the first two winners and three for
the others.

Tick markers
~~~~~~~~~~~~

Every tick pulse after the first owes a marker for the tick that ends.
The pulse pushes the ended tick into the pending markers and advances the
generation. The pending markers hold ticks only, because their generations
follow on from the oldest open one. While a marker is pending only
registers of its generation are eligible. The oldest open generation is
counted in a register beside the pending markers, so that eligibility does
not wait for their read. The cycle after the last of them has been taken,
in either stage, the marker is issued alone through the winner register,
so it enters the queue behind them and ahead of any later event. The event
accepted in the cycle of a pulse belongs to the tick that ends. A marker
costs one cycle without winners. Up to eight markers can be pending, so
pulses may come closer together than a snapshot takes to drain. A marker
entry has ``marker`` set, ``emit_tick`` equal to the ended tick and all
other fields zero.

Markers during a stall
~~~~~~~~~~~~~~~~~~~~~~

While the queue stays full, markers wait. At a pulse the newest pending
marker takes the ending tick, and no marker is pushed, when all of the
following hold:

* it is not the oldest pending marker, so none of its events has entered
  the queue,
* no register holds an event of its generation, so nothing was stamped in
  its tick,
* no register holds an event of the ending tick.

The generation does not advance then. An event accepted in the cycle of
that pulse is stamped with the ending tick and joins the generation of the
merged marker, so it enters the queue ahead of it. The skipped tick gets no
marker and no tick-close of its own. Tick-closes are cumulative, so the
tick-close of the newer tick closes it at the receiver. The decision reads
only registers (the pending count and the occupancy and generation of each
port register), so it adds no path from the ports.

A queue that drains a few entries per tick frees registers of the oldest
tick, and each refill stamps an event in the current tick, so every tick of
such a stall could owe a marker of its own. To bound this, every port is
held not ready while seven or more markers are pending. The marker pushed
next then has no events, and every later pulse merges into it, so at most
eight markers are pending for any number of pulses. The hold ends when the
oldest markers have been issued and fewer than seven are pending.

For example, with every register full and the read side stopped, the
marker of tick t waits for its events, the marker of t+1 is pushed behind
it, and the marker of every later tick that ends before the read side
resumes takes the place of the newest. The queue then carries the events
of t, the marker of t, the marker of the last tick that ended during the
stall and the events of the ticks after it.

Pin registers
~~~~~~~~~~~~~

In the block the event ports and the tick inputs pass through
``thr_ingress_port``, which registers them at the pins, so the ingress
sees every transfer and every tick pulse one cycle after the pins. The
register between them has no room of its own. Its ready is a register
that is set from ``ready_ahead_o`` in a cycle without a transfer, so a
transfer at the pins is accepted by the ingress in the next cycle for
certain. ``ready_ahead_o[c]`` is ``init_done_i`` and the next
``tick_seen_o`` and an empty register c in the next cycle, while fewer than
six markers are pending in the next cycle. A marker pushed in the cycle of
the transfer can raise the count by one, so the hold at the pins begins
one marker earlier than the hold of ``ev_ready_o``, and no event is stored
while seven markers are pending.

=================== ==================================================
Pin port            Register
=================== ==================================================
``ev_valid_i``      transfer (valid and the registered ready)
``ev_data_i``       event, every cycle
``ev_ready_o``      ready, from ``ready_ahead_o`` and no transfer
``tick_i``          pulse
``tick_num_i``      tick number, every cycle
=================== ==================================================

Reset
~~~~~

All control state, including the queue pointers, the credits, the pending
markers and the buckets, is reset by ``rst_ni``. Ports are not ready until
``init_done_i`` is high and the first tick pulse has been seen, and an
event that waits for that cycle is accepted in it.

Holdback
--------

Holdback is counted at the event ports. An event taken at once wins in the
cycle after its transfer, and the ready of its port returns one cycle
later. An event is held back when the ready of its port returns later than
that, and the holdback is the share of events held back. It is compared
with the knockout figure E[max(K-4, 0)] / E[K] for K binomial with 32
inputs and probability p. Each port raises a new offer with probability p
in every cycle in which it has none waiting, and holds it until accepted.
The read side drains two entries per cycle, the policer is off and there
is one tick. The target is a figure within 10% of the binomial one
wherever that is at least 0.001.

The offers and the counts are made by a small SystemVerilog harness around
the unit (``tb_ingress_holdback``), so that a long run needs no work in
Python per cycle, and the test reads the counts and computes the binomial
figure with SciPy. The harness also counts readies that return sooner than
that of an event taken at once, and the test fails if there is one. The
figures below are measured by the ingress test (``make test``, test module
``cocotb_ingress_holdback``) with its default run lengths.

====== =========== ========= ========= =======
p      Cycles      Binomial  Measured  Ratio
====== =========== ========= ========= =======
0.025  1,000,000   0.00157   0.0677    43
0.035  600,000     0.00507   0.1174    23
0.045  300,000     0.01162   0.1725    15
0.055  800,000     0.02181   0.2317    11
====== =========== ========= ========= =======

The target is not met, and the test is an expected failure. Two
registers of a set are decided in the cycle the set enters and two more
in the next, and a register offered in one set sits out the next. Offers
that arrive together are therefore taken at two per cycle, and the
figures lie near those of a 32-to-2 concentrator (0.0681, 0.1167, 0.1693
and 0.2227). A concentrator that took all four in the cycle the set
enters, with one round robin for all ports, met the target (ratios 0.980,
0.964, 1.041 and 1.093) and the wait bound of 31 other grants, but it
hands the assembler 32 streams in turn under full load, where the
assembler takes 1.2 copies per cycle, and the goodput of the block fell
from 1.47 to 1.20 events per cycle against the target of 1.4. It was
taken back.

Tests
-----

=================================== ============================================
Test                                Checks
=================================== ============================================
``knockout_against_round_robin``    grants, grant count and winner order of
                                    ``thr_knockout`` against a model of the two
                                    stages and the two round robins, for held
                                    and random requests and queue limits
``traffic_with_ticks``              every entry against a model of the ports,
                                    per-port order, no loss or duplicate, marker
                                    place and tick, drop pulses and causes,
                                    ``accepted_o``, under random backpressure
``full_load_starvation``            all ports busy, at most 64 other entries
                                    between two entries of one port, at most 32
                                    cycles without ready
``full_load_behind_port_registers`` every pin offering behind the block's port
                                    registers, two entries read per cycle: at
                                    least 1.9 entries per cycle over 2,000
                                    cycles
``eight_offers_at_once``            eight ports transfer in one cycle into an
                                    empty queue after 300 idle cycles: four
                                    readies return two cycles after the
                                    transfer and four three cycles after it
                                    (expected failure, see Holdback)
``close_ticks``                     bursts of tick pulses one to four cycles
                                    apart with full registers
``policer_random``                  drops against the two-bucket model for
                                    random settings and arrivals, with settings
                                    changed during traffic
``policer_burst``                   exactly ``burst`` back-to-back events pass
                                    from a full sustained bucket
``reset_in_traffic``                reset under traffic, and an event waiting
                                    for the first cycle the port accepts
``stall_merges_markers``            queue full across 24 pulses, then drained:
                                    the markers out are the first ended tick,
                                    the last tick that ended in the stall and
                                    the two ticks after it, and the 22 ticks
                                    between are merged
``slow_drain_holds_ports``          one entry read every 29 cycles across 30
                                    pulses with every port offering: the ports
                                    are held, markers merge, and every tick with
                                    events keeps its marker
``hold_for_owed_markers``           ports held while six or more markers are
                                    owed, released once the read side resumes,
                                    no offer lost
``alternating_offers_starvation``   even ports offer in even cycles and odd
                                    ports in odd cycles, two entries read in
                                    every other cycle: every port served, at
                                    most 70 other entries between two of one
                                    port and 70 cycles without ready (expected
                                    failure)
``third_cycle_offers_starvation``   port c offers in cycles c modulo 3, two
                                    entries read in every third cycle: every
                                    port served, at most 70 other entries
                                    between two of one port and 105 cycles
                                    without ready
``full_queue_wait_bound``           ``thr_knockout`` alone against the model
                                    with the queue full, up to two entries
                                    freed per cycle in six repeating patterns
                                    and at random, refills two to five cycles
                                    after a take: every request taken after at
                                    most 62 other grants (expected failure)
``holdback_against_binomial``       the holdback figures above
=================================== ============================================

Every test of ``cocotb_ingress`` checks the markers and the place of every event
against them with a model of the merge rule (``MarkerOrder``). Whether a
permitted merge takes place depends on when the marker ahead enters the
queue, so the model accepts a marker that is merged when the rule allows
it, and fails a merge that the rule does not allow. The directed tests
check the exact markers where the stall makes the outcome certain.

The tests run at the full size. The functional tests were also run once
at the layout size (eight ports) and passed, but that build is not part of
``make test``. The concurrent assertions cover the queue handshake and lane order, queue
and bank overflow, the credit balance including the grants owed by the
second stage, one queue entry per grant, the second-stage grants against
the count owed, the registered generation match, the pending count
against the generations, no push into full pending markers, merges only
behind the oldest marker, no event stored while the ports are held and
markers issued alone. The order of the queue is checked against the ticks:
every event enters after the markers of older ticks, no waiting event is
stamped at or before a marker as it enters, markers enter in tick order,
and a merge skips only a tick in which nothing waits. These checks compare
ticks modulo 2^16 and rely on consecutive tick numbers.

Limitations
-----------

While seven markers are pending the ports are held, so the bound of 32
cycles without ready does not apply then. This happens only after the queue has been held
back for about seven ticks.

The even and the odd sets keep separate round robins. Under overload with
the queue full, a set takes two registers and its first stage decides both,
so a register taken goes on in the sets of its own parity. The two groups
of ports then share the queue about equally whatever their sizes, and a
port in the larger group gets the smaller share. In
``third_cycle_offers_starvation`` the ports took 97 to 186 entries in
6,000 cycles.

A register that loses in its first stage sits out the next set whatever
the limit, so the bound of the interface specification (62 other grants
while the queue is full) is not met. When the credits come to the sets of
one parity only, the registers offered in the other parity wait for as
long as the pattern lasts (``alternating_offers_starvation``). With the
concentrator alone and entries freed at random, zero to two per cycle, a
request waited through 79 other grants, while six repeating patterns of
freed entries stayed within 49 (``full_queue_wait_bound``). Both are
expected failures.

The 64 entries checked by ``full_load_starvation`` are two per cycle over
the 32 cycles of the wait bound. That is not a strict bound, since credits
saved earlier can let a set take up to four registers. The test measured
63.
