Reorder buffer
==============

The reorder buffer (``thr_reorder``) holds received events in 64 bins, one per delivery tick
modulo 64, and delivers each bin on the AXI4-Stream port once its tick is released. It takes two
events per cycle from the receive contexts and sends one 128-bit beat of two events per cycle.
The unit contains six modules:

* ``thr_reorder_admit`` answers admission requests and keeps the count of promised events.
* ``thr_reorder_stage`` takes events, drops late ones, stages up to three events per bin and
  queues whole rows of four.
* ``thr_reorder_store`` writes rows into the data RAM, keeps the block lists per bin and reads
  a released bin back.
* ``thr_reorder_free`` keeps the free blocks.
* ``thr_reorder_deliver`` decides releases, queues rows and staged events, and drives the
  stream.
* ``thr_reorder_pushq`` is the flop queue with several push ports used for rows, output
  entries and error records.

The ports and the behaviour seen at them are specified in the interface document. This chapter
describes how the unit meets them.

Storage
-------

A block holds 16 events as four rows of four. The data RAM holds 2,048 rows (512 blocks) of
256 bits through ``thr_ecc_ram`` with SECDED. It is single-port and alternates: the cycle after
reset and every second one after it is a write cycle, the others are read cycles. Rows are
written only in write cycles and read only in read cycles, so the buffer writes four events and
reads four events every two cycles.

Each bin is a linked list of blocks. Head, tail, rows written into the tail block and a
non-empty flag are kept per bin in flops. The link of each block is held in a 512 x 9 link RAM
(``thr_ecc_ram`` with one read and one write port). The free blocks are held in three places:

* a stack of four block numbers in flops, from which blocks are taken,
* a list threaded through the link RAM,
* a counter of the blocks not used since reset.

The counter replaces building the free list after the sweep. A free block is taken only in a
write cycle. The stack is refilled in write cycles, from the list (one link read) or from the
counter, and the refill lands in the following read cycle. A block given back while reading
goes onto the stack, or onto the list head when the stack is full. The link RAM is shared by
cycle type as follows.

=========== ================================ ====================================
Cycle       Read port                        Write port
=========== ================================ ====================================
write       free list refill                 link from the old tail to a new block
read        next block of the bin being read free list push
=========== ================================ ====================================

Each block also has an owner bit, an orphan bit and a tag in flops, and the free list keeps a
listed bit per block. The owner bit is set when the block is taken and cleared when it is given
back. The tag is the low seven bits of the tick of the bin that took it, so blocks of a bin can
be told apart from those taken for the same bin 64 ticks later. The listed bit is set when the
block is pushed onto the free list and cleared when it leaves the list. Only the sweep after a
link error reads these bits.

Staging is a flop array of 64 bins x 3 events (12,288 bits). It exceeds the 4,096-bit limit
for flop arrays because the two lanes can write two different bins in one cycle, which no RAM
macro supports.

=============================== ============= ===============
Storage                         Words x bits  Kind
=============================== ============= ===============
data rows                       2,048 x 256   1-port RAM, ECC
block links, free list          512 x 9       1R1W RAM, ECC
bin staging                     64 x 192      flops
bin heads, tails, rows, flags   64 x 22       flops
block owners                    512 x 1       flops
block orphans                   512 x 1       flops
block tags                      512 x 7       flops
blocks on the free list         512 x 1       flops
row queue                       8 x 262       flops
output queue                    4 x 277       flops
error records                   16 x 37       flops
=============================== ============= ===============

Admission
---------

A request is taken whenever the unit is enabled (``adm_ready_o`` is high from the cycle
``init_done_i`` is seen). It is registered, and the answer is given in the next cycle from the
release tick R of that cycle and the occupancy. The occupancy counts the events of every
admitted packet until they are delivered (a beat accepted on the stream) or dropped as late.
Its value in the answering cycle includes every admission answered and every beat accepted
before that cycle, and every late event accepted at least two cycles before it.

Every bin can hold one partly filled block, so 64 blocks are never promised. The limit is
therefore (512 - 64) x 16 = 7,168 events, and ``ROB_RESERVE`` blocks of it are kept for
packets that can hold back a release. The answer is found as follows, in this order:

========================================================= ==============
Condition                                                 Answer
========================================================= ==============
(emit_tick + ahead_max - R) mod 2^16, as a signed value,   ADM_WINDOW
is above 63
occupancy + nevents > 7,168, for emit_tick at or before    ADM_ROOM
R - 1
occupancy + nevents > 7,168 - 16 x rob_reserve (at least   ADM_ROOM
0), for a later emit_tick
otherwise                                                 ADM_OK
========================================================= ==============

An admission never waits for the events of earlier packets, and events never wait for an
admission. The limit keeps every admitted event placeable, because a bin with e events uses
fewer than e / 16 + 1 blocks.

The receive contexts use the answer in the cycle it is given to choose the context word they
write, so the answer is formed from registers through a few gates. In the request cycle the
window and reserve conditions are evaluated for each value that R can take in the answering
cycle: R unchanged, R + 1 when the released bin is handed to the drain, and the local tick plus
one while R still follows the local tick before the first tick pulse. The release logic
registers which of the three updates it made, and the answering cycle selects the matching
pair of flags. The room is prepared in the same way, as the largest occupancy that still
admits the packet, once against 7,168 and once against the limit without the reserve, so the
answer compares the occupancy with a register and has no adder. The enable is a register of
its own, loaded from the next values of ``init_done_i`` (given as ``init_done_d_i``) and of the
unit's own init flag, so ``adm_ready_o`` also comes straight from a flop.

Events
------

Both lanes are accepted together while the row queue holds at most four rows and the error
queue at most eight records. Accepted events are registered and handled in the next cycle. An
event is late when its tick is before R, or equal to R while bin R is released and not yet
handed to the drain. A late event is dropped and logged. Any other event goes into the staging
of its bin. The event that completes a row of four takes the three staged events with it into
the row queue, so up to two rows are queued per cycle (one per bin). In each write cycle the
oldest row is written to its bin's tail block, or to a new block when the tail block is full or
the bin is empty. A row waits when no free block is on the stack.

Release and delivery
--------------------

R is held at the local tick plus one until ``tick_seen_i`` is first seen. Bin R is released
when the following all hold: ``tick_seen_i`` is high, the local tick has reached R
((``cur_tick_i`` - R) mod 2^16 < 2^15), and ``closed_i`` is valid for tick R - 1.
``tick_released_o`` pulses in that cycle. The bin is handed to the drain as soon as no row of
it waits in the row queue and the previous bin has been read. In that cycle its list and
staging move to the drain, the bin becomes empty, and R advances. The next release can
therefore be decided while the previous bin is still being read.

The drain reads the bin's rows in list order, one per read cycle, while the output queue has
room for the row and the staged events that may follow it. It reads the next block's link with
the first row of each block and frees each block after its last row is read. The staged events
follow the last row into the output queue in the same cycle. A bin with no rows sends its
staged events on their own, or one empty beat.

Each queue entry leaves as one or two beats:

=============== ============== ===========
Events in beat  tkeep          delivered_o
=============== ============== ===========
2               16'hffff       2
1               16'h00ff       1
0 (empty tick)  16'h0000       0
=============== ============== ===========

Event 0 is in bits 63:0 and event 1 in bits 127:64, and a lane without an event is zero. The
last beat of a tick carries TLAST. TUSER is {error flag, tick}. The error flag is set on the beat
that carries a word with an uncorrectable error and on every later beat of that tick, so the
TLAST beat shows whether the tick had an error. A tick flagged as a whole has the flag on every
beat. ``delivered_o`` shows the events of an accepted beat, and ``tick_error_o`` pulses for
an accepted flagged TLAST beat, in the cycle after the beat. Both are registered so that TREADY
reaches only the output register and these two flops, and the admission count therefore sees
delivered events one cycle late.

A tick is flagged as a whole in two cases. The tick tracker raises ``closed_error_i`` with a
closure while a failed peer has not closed that tick, and the flag is taken with the release.
A pulse on ``skip_flag_i`` sets the error bit of every bin not yet released, that is, of all 64
bins except a released bin that waits for the drain. A bin's error bit moves to the drain with
its list and is cleared in the same cycle, before the bin takes events 64 ticks later.

The stream leaves through a port register with one skid entry. The beat is formed from the
head of the output queue and loaded into the port register when that is empty or its beat is
taken, and into the skid entry otherwise. The queue is read while the skid entry is empty. So
``m_axis_tready_i`` steers only these two registers and reaches neither an output nor the
queues and RAM reads behind them, and a beat can leave in every cycle.

Errors and status
-----------------

Late events and uncorrectable RAM errors are queued as records and leave one per cycle on
``err_valid_o``/``err_rec_o``. ``late_event_o`` and ``ecc_unc_o`` pulse with the record, so
each is counted once even when two arrive in one cycle. ``ecc_cor_o`` pulses once for every
corrected word of either RAM.

============= ======================================= ================================
Cause         id                                      tick
============= ======================================= ================================
LATE_EVENT    {event chip, event core}                event tick
ROB_ECC       data row address (bit 15 clear)         tick of the bin being read
ROB_ECC       16'h8000 + block number (link RAM)      tick of the bin being read
============= ======================================= ================================

A data word with an uncorrectable error is delivered as read, with the error flag.

An uncorrectable link word read by the drain means that the next block of the bin is unknown.
The drain reads the rest of the block that holds the link, which is a full block, and then ends
the bin as if that were its last row. The staged events follow, and every beat from the first
row after the link read on carries the error flag. The blocks left on the list are still owned
and carry the bin's tag, which no other owned block shares, because the bins that take blocks
are the 64 ticks after it. In the cycle after the cut every owned block with that tag is marked
as an orphan, and its tag is overwritten with the rows it holds (four, or the tail's row count
for the list's tail block). A sweep then visits the 512 blocks in order, one per read cycle,
gives back every orphan and counts its rows as leaving the buffer, so the admission count comes
back to the events actually held.

Each cut sets the sweep's count to 513 steps, wherever the sweep stands. The block of the first
step was judged before the marks were set, so the other 512 steps see every orphan. Any number
of cut lists therefore share one sweep, and the blocks of each are back within 513 steps of its
cut.

An uncorrectable link word read by the free list refill means that the rest of the free list
is unknown. The list is dropped at once, its listed bits are cleared and its blocks are taken
off the free count. The same sweep then gives back every block that is neither owned, listed,
on the stack nor above the fresh counter. It first drops the list once more, one read cycle
later, and then counts 512 steps. Another bad link read meanwhile starts the rebuild again.

The drain goes on throughout. The blocks it gives back go onto the stack or the list as usual,
where the listed bits and the stack keep the rebuild from returning them a second time, and
they are never orphans. The free list takes one block per read cycle, so the sweep waits in a
read cycle in which the drain gives a block back. The drain gives back one block for every four
rows it reads and one more for each bin. Bins follow each other at most once per tick pulse
(64 cycles) after a backlog of at most 64, so in n read cycles the drain gives back at most
64 + n / 32 + n / 4 blocks. A pass of 513 steps therefore ends within 803 read cycles (1,606
cycles), inside the 2,048 cycles of the interface specification. Rows are still written
throughout, from the stack and from the blocks the sweep returns.

``rob_free_o`` is the number of free blocks and ``rob_low_o`` is high, one cycle later, while it
is below ``rnr_threshold``. The receive contexts copy ``rel_tick_o`` into each RNR they build, so
that the sender can tell the packets that may still use the reserve from those that are paused.

Reset
-----

Reset empties every queue, list and stage and starts both RAM sweeps. ``init_done_o`` rises the
cycle after both sweeps end (2,048 cycles). Nothing is accepted and the stream is not valid
until ``init_done_i`` is high.

Checks
------

The modules carry concurrent assertions for the admission and stream handshakes, lane order on
``ev_*``, queue overflow, single-port use of the data RAM, releases only with ``closed_i`` valid
for R - 1, no write into a bin being handed to the drain, events inside the 64-tick window, and
a free count that matches the stack, list and counter. Every admission answer is checked against
the direct form of the window, reserve and room rules with R and the limit of the answering
cycle, the registered update of R against the change of R, and the enable against both init
flags. The owner bits check that a block is taken only when it is owned by no bin and given back
by the drain only when owned, so a block is never on two lists, and that owned and free blocks
add up to 512 while no sweep runs. In simulation a ghost owner per block checks that the orphan
bits mark exactly the blocks left behind by cut lists from the cycle after each cut, that no
orphan is left when the sweep ends, and that the listed bits count the free list.

Verification
------------

The testbench (``dv/tests/reorder``) drives the unit against a Python model of the bins,
the release rule and the admission rule. The AXI4-Stream sink of cocotbext-axi takes the
beats under a pause generator. Every event must appear exactly once, in the frame of its tick,
after that tick's release, with frames in tick order and one frame for every tick from the
first release. Every admission answer is compared exactly with the model. Every late event
must be logged with its fields.

====================== =======================================================================
Test                   What it drives
====================== =======================================================================
random_traffic         random packets with aheads of 1 to 63, ticks wrapping at 2^16, random
                       and long stalls, senders pausing on ``rob_low_o``
overload_without_rnr   expected to fail, senders that never pause (see Limitations)
empty_ticks_and_stalls sparse traffic with most ticks empty, 60% of cycles stalled
late_events            packets with events for released ticks
late_at_release        events of tick R arriving every cycle around its release
window_limit           events 63 and 64 ticks past R, and a packet emitted before R
reserve_rule           far-future events fill the buffer, a later packet is refused and
                       packets emitted at or before R - 1 are admitted from the reserve
full_while_arriving    sink stopped until the buffer is full while packets keep arriving
reset_in_traffic       reset in mid-traffic, an admission in the first cycle after init
ecc_single, ecc_double one and two flipped bits forced into the data RAM's written code words
throughput             sustained rates, and a 40-tick backlog drained with the sink ready
closed_with_error      closures with the error flag for three ticks, which must be flagged on
                       every beat, and no other tick flagged
skip_flags_open_bins   three ``skip_flag_i`` pulses in random traffic; every tick not released
                       at the pulse is flagged and no tick released before it
link_ecc_in_bin        two flipped bits in the links of a four-block bin: the tick ends after
                       its first block with the flag, 40 events are lost, the record has bit 15
                       set, all 512 blocks come back and traffic continues
link_ecc_in_free_list  two flipped bits in the links of 21 blocks pushed onto the free list:
                       the error is logged, no event is lost or flagged, all blocks come back
drain_while_open       a 16-tick backlog drained while tick 17 is held open and new events
                       arrive at the full rate
link_ecc_by_injection  a double-bit error armed on the link RAM through ``inject_i`` lands in
                       the first link of a three-block bin, with the same outcome
delivery_during_sweep  a bin cut by a bad link, followed by two ticks with events: both are
                       delivered within 400 cycles of the cut while the sweep still runs, and
                       every block comes back
two_lists_in_one_sweep two bins cut by bad links one tick apart and a third tick with events:
                       both lists are swept together, the third tick is delivered within 400
                       cycles of the second cut, and every block is back within 2,048 cycles
                       of it
three_lists_in_one_    three (four) bins cut by bad links 64 cycles apart, each cut while the
sweep,                 sweep runs for the ones before: every cut tick and the tick after them
four_lists_in_one_     end within 400 cycles of their errors, the blocks of each list are back
sweep                  within 2,048 cycles of its error, the lost events match, and the free
                       count and admission count come back to full and zero
delivery_during_       a bad link read by the free list refill while a 12-tick backlog drains:
rebuild                the backlog leaves at two events per cycle during the rebuild, no event
                       is flagged, the rebuild ends within 2,048 cycles of the error and every
                       block comes back
cut_during_rebuild     the same backlog with a bin whose links are bad, cut while the free list
                       is rebuilt: only its tick is flagged, its lost events match, the sweep
                       ends within 2,048 cycles of the last error and every block comes back
admit_around_release   requests in every cycle around single and triple steps of R across the
                       tick wrap, with the buffer at the non-gating limit so that both the
                       window and the reserve turn with R, then the reserve filled to 7,168
                       events by requests in consecutive cycles
admit_before_tick      R following the tick number across the wrap before the first tick pulse,
                       also around the first enabled cycle after reset, the pulse with and
                       without a tick step, R held while the tick moves on and its steps after
                       the hold, with requests in every cycle around each change
admit_rule_edges       events 62 to 65 ticks past R = 0xFFFF, the signed window at 2^15, emit
                       ticks R - 1 and R at both limits, reserves of 447, 448 and 460 blocks,
                       and requests in consecutive cycles that meet at 7,168 events
admit_random_edges     random requests at the window and reserve edges in every cycle, while R
                       steps at random times behind a slow, fast or stopped sink under four
                       reserves
====================== =======================================================================

Every beat is also checked for zero lanes outside TKEEP.

The admission tests also check ``rel_tick_o``. It must show the tick input plus one, one cycle
later, up to the cycle after ``tick_seen_i`` is first high, and after that move by one only
after a release. Each answer is compared with the model under the R of its own cycle. The tests
count the answers that would have changed under the R of the request cycle, under the R of the
next cycle, without the admission answered just before or with the events that left last still
counted, and each test requires a minimum of them.

Measured results
----------------

These figures are measured by ``make test`` (tests ``throughput`` and ``drain_while_open``,
seed 1).

=================================================== ======== ========
Figure                                              Target   Measured
=================================================== ======== ========
events accepted per cycle, sustained                2.0      2.000
events delivered per cycle, sustained               2.0      1.984
events delivered per cycle, 40 ticks of backlog     2.0      1.991
events delivered per cycle, oldest tick held open   2.0      2.000
events accepted per cycle, oldest tick held open    2.0      1.990
=================================================== ======== ========

The delivered rates include the beat of one event that a tick can end with.

Limitations
-----------

The reserve keeps a release from being blocked only while the events alive between emission and
release stay inside the sizing rule of the interface specification. Beyond it the buffer fills
with events admitted from the reserve for later ticks, also while senders pause on
receiver-not-ready, because the packets that gate a release are exempt from the pause. The next
packet that gates a release then finds no room and the buffer stops until ``TICK_TIMEOUT``
fails the peer (``overload_without_rnr``; at the top level ``test_rob_overload_rnr`` and
``test_rob_overload_tick_timeout``).

A bad link read by the refill while a rebuild runs starts the rebuild again, so its blocks are
back within 2,048 cycles of the last such error, not of the first.
