Multicast and packet assembly
=============================

The multicast unit (``thr_mcast``) turns the two-lane ingress queue into
copies, one for each subscribed endpoint of an event. The packet assembler
(``thr_assembler``) packs the copies of each stream into retransmit slots
and hands closed packets to the send contexts. Both move two entries per
cycle. A two-lane queue (``thr_lane_fifo``) is used by both. It is built from
two ``thr_fifo`` banks that are written and read alternately, so that two
entries can enter and two can leave in one cycle.

Multicast translation
---------------------

The table maps {local core, neuron bits 13:7} to an endpoint bitmap. This is
the indirect multicast addressing through a translation table described in
"Broadband and flexible switching systems", section 3.3. Two identical
single-port copies are held in ``thr_ecc_ram``, so each lane has its own
lookup port.

Pipeline
~~~~~~~~

An entry is accepted in cycle 0, when its table read is issued. The
corrected word arrives in cycle 1 and is registered. In cycle 2 it is masked
with ``sub_mask``, classified (event, marker, empty map, uncorrectable) and
written into an eight-entry lookup queue. Entries are accepted only while
the queue has room for them and for every lookup still in flight, because a
table read cannot be held back. The duplicator reads the two oldest queue
entries and writes up to two copies per cycle into a four-entry output
queue, so the first copy of an event leaves four cycles after the event was
accepted.

The two lowest endpoints of the masked bitmap are found in cycle 2 and
queued with the entry, together with the rest of the bitmap. The duplicator
emits the lowest remaining endpoint on lane 0 and the next one on lane 1.
Once an entry has been partly copied, the endpoints it has left are held in a
register of the duplicator, and the next two are found from that register. When the oldest entry has a single copy left, lane 1 carries the
first copy of the next entry. A marker is one copy with ``marker`` set,
``stream`` zero and the ended tick in ``emit_tick``. An entry that is
dropped (empty map or uncorrectable word) gives no copies. The two oldest
entries are dropped together when both are to be dropped, and the second is
dropped beside the last copy of the first, so dropped entries leave at two
per cycle. An entry dropped behind an entry that still has copies to make
waits for the next cycle. The record of the older drop of a cycle leaves on
``err_valid_o`` in the next cycle, and a second drop in the same cycle is
counted on ``err_lost_o``.

Table access
~~~~~~~~~~~~

A table request is accepted whenever both ``init_done_i`` and the unit's own
init sweep are done. It has priority over lookups, and no entry is accepted
in its cycle. A write updates both copies. A read uses copy 0 and its word
appears on ``tbl_rsp_data_o`` with ``tbl_rsp_valid_o`` two cycles after the
request was accepted. The response cannot be held back.

A lookup accepted before the cycle of a write uses the old bitmap, and one
accepted after it uses the new bitmap. Every copy of an event comes from the
one lookup made when the event was accepted. A change of ``sub_mask`` applies
to events accepted two or more cycles later.

Results
~~~~~~~

============== ==============================================================
Output         Meaning
============== ==============================================================
copies_o       Event copies accepted on the output in the previous cycle (0 to 2), markers not counted
empty_map_o    Events dropped in the previous cycle for an empty masked bitmap or an uncorrectable word (0 to 2)
ecc_cor_o      Pulse for a corrected lookup or table read
ecc_unc_o      Pulse for a lookup or table read with an uncorrectable error
err_valid_o    One record per cycle: ``ERR_EMPTY_MAP`` or ``ERR_TABLE_ECC``, id = table index, tick = ``emit_tick``
err_lost_o     Drops of the previous cycle beyond the one on ``err_valid_o`` (0 or 1)
============== ==============================================================

A table read with an ECC error pulses ``ecc_cor_o`` or ``ecc_unc_o`` but
writes no error record. A read of a word with an uncorrectable error
returns an all-zero bitmap on ``tbl_rsp_data_o``.

Error injection
~~~~~~~~~~~~~~~

Both copies take ``inject_i`` with memory number ``MEM_MCAST``. An armed
request flips the same bits in both copies on the next table write, and
``inject_done_o`` is the OR of their done pulses.

Packet assembler
----------------

Up to 64 assemblers are open at once. Each holds its stream, slot, event
count, age, emit tick, CRC register and a staging row of up to three events.
The stream is found in a flop CAM. The staging rows are flops (64 x 192
bits) because two appends in one cycle can write two different entries.

Stages
~~~~~~

============= ================================================================
Stage         Work
============= ================================================================
window        holds up to four copies, the two oldest are the lanes of decide, and registers their CAM match
decide        lane decisions, opens, counts and close decisions
append        staging writes, one 128-bit CRC step per completed flit, row writes, close queue writes
close 1       reads the closed entry and frees it
close 2       last CRC step for an odd count, descriptor write
done queue    holds each close until its rows and descriptor are accepted
============= ================================================================

Copies enter a four-copy input window, and ``in_ready_o`` depends only on
its fill level and ``in_valid_i``. A copy reaches the decide stage one cycle
after it was accepted, so a sustained two copies per cycle leave two copies
in the window.

The CAM is searched one cycle ahead of the decision. The four copies of the
window and the two inputs are each compared with every entry, and the
matches of the two copies that will be the lanes are registered, chosen by
the same shift as the window itself. An entry opened in that cycle is
matched against the copy that opened it, and the entries closed in it are
removed from the register.

The two lowest free entries are found one cycle ahead of the decision. An
entry freed by close stage one can therefore be opened one cycle later than
it becomes free.

The unit is split by these stages into ``thr_asm_window`` (input window and
the CAM match), ``thr_asm_pick`` (free, age, sweep and eviction candidates),
``thr_asm_decide`` (lane, close and row decisions), ``thr_asm_store`` (entry
state and the append stage) and ``thr_asm_close`` (close stages and the
queues), with their shared sizes in ``thr_asm_pkg``.

Lane 0 appends to its stream's assembler, opens a new one when a free entry
and a slot are available, or waits. While an age close waits for room in
the row queue, the lanes go on with appends and opens that write no row,
so that packets can still fill. Lane 1 moves only with lane 0. It waits
when either lane holds a marker, when lane 0 filled the same packet, or when
it needs a new assembler in a cycle in which lane 0 opened one, because
``slot_take_o`` takes one slot per cycle. Beside an age close lane 1 still
moves, but it waits when the age close takes its own packet, or when it
would fill a packet while lane 0 fills another, because the close queue
takes two closes per cycle. The age close is deferred instead when lane 0
appends to that packet. For lane 1 the lane waits rather than the close,
because lane 1 follows the close decision, and a lane 1 that cannot move
would otherwise hold the close for ever. Two copies of one stream in one
cycle are both appended, also to an assembler that lane 0 opens in that
cycle.

Rows
~~~~

Whole rows (four events) and the partial last row of a closed packet are
written from the append stage, up to two per cycle, into an eight-row queue
that drains through ``row_wr_*``. A row is decided only when the queue will
have room for it. Positions beyond the packet's last event are zero.

CRC and descriptor
~~~~~~~~~~~~~~~~~~

The CRC register starts at ``0xFFFFFFFF`` when the assembler opens and takes
one ``thr_crc32_step`` of 16 bytes for every completed flit. For an odd
count the last flit is stepped at close with its upper half zero. The
residue is not inverted, so ``zlib.crc32(payload) == ~crc``. The descriptor
holds ``nflits`` = (``nevents`` + 1) / 2, ``nevents``, the residue and the
emit tick.

Close reasons
~~~~~~~~~~~~~

============ =================================================================
Reason       Rule
============ =================================================================
full         the 14th event is appended
age          64 cycles after the open, when the gate and the window allow it (below); deferred while lane 0 appends to that packet or the row queue is full
tick marker  every open assembler closes, one per cycle, then the marker enters the close queue
eviction     a copy for a new stream finds no free and no closing assembler and no age candidate that can close; the oldest closes
============ =================================================================

The closes at a marker are decided one per cycle, but each leaves only after its
rows are accepted. A packet that holds a partial row therefore leaves at the
row rate of the retransmit buffer, so 64 such packets take about 128 cycles
before the marker follows them (``test_tick_close_behind_closes``, verification
chapter).

The oldest open entry is found by pairwise age compares in two registered
halves, so the eviction candidate is two cycles old. It is used only while
it is still open.

Opens take at most one per cycle, so when 64 assemblers are open the oldest
has already reached its age limit. While age closes are allowed the age
close comes first, and eviction takes place only when no age candidate can
close in that cycle. All events of a packet carry the same emit tick, which
an assertion checks on every append.

Age gate
~~~~~~~~

One entry at a time is the age candidate. It is the lowest entry that will
have reached its age in the next cycle and is neither deferred nor the
current candidate, and its stream is driven on ``win_stream_o`` in the
cycle it is chosen. ``win_stream_o`` comes from the candidate search
without a register, so the send side registers it, and answers on
``win_open_i`` one cycle later, when the candidate is examined. The candidate closes when all of these hold:

* ``close_gate_i.below_mark`` is set and ``close_gate_i.slots_low`` is clear;
* the endpoint of its stream is clear in ``close_gate_i.paused``;
* ``win_open_i`` is set.

The gate is registered on entry, and the pause bit of the candidate is
looked up when it is chosen, so both are one or two cycles old. A candidate
refused by its pause bit or its window is deferred and the next one is
chosen, which keeps one blocked stream from holding back the age closes of
the others. When no entry past its age is left undeferred, the deferred set
is cleared and the blocked ones are asked again, one per cycle. A candidate
held by the gate alone, or by an append or the row budget, stays the
candidate. On an idle link packets opened in consecutive cycles close by
age in consecutive cycles.

=============== ==================================================================
Port            Meaning
=============== ==================================================================
close_gate_i    ``paused`` per endpoint, ``below_mark`` (new data that can be sent now is below ``LOW_MARK``), ``slots_low`` (fewer than 32 free slots)
win_stream_o    stream of the next age candidate
win_open_i      the stream of ``win_stream_o`` one cycle earlier is inside its window, so its next close would not park
=============== ==================================================================

Closes enter the close queue in decision order (age, lane 0, lane 1 within a
cycle) and leave on ``close_o`` in that order, each only after its rows and
descriptor were accepted. Simulation checks count the copies taken and
closed per stream and the markers taken, and assert that every packet read
out of its entry holds the next copies of its stream and that no append
reaches a packet opened before the last marker. A marker leaves behind every close that it
caused. ``pkt_closed_o`` pulses when a packet close is accepted on
``close_o``. For a packet close ``close_o.tick`` holds the packet's emit
tick. ``close_new_o`` has one bit per close lane, set from a flop in the
cycle after a packet close enters the close queue, so that the send side's
backlog bound counts the close before it reaches ``close_o``.

Stalls
~~~~~~

While no slot is offered, a copy that needs a new assembler waits. The
window fills with up to four copies, ``in_ready_o`` then stays low and the
pipeline behind it backs up. Nothing is accepted
in the first cycle after reset.

Measured rates
--------------

The figures below are measured by ``make test`` (the multicast and assembler
unit tests). The bound with a row accepted every other cycle is 1.75 copies
per cycle (14 events in four rows). A figure above it comes from rows still
queued when the measuring window ends.

================================================ ========= ========
Case                                             Result    Target
================================================ ========= ========
multicast, one copy per event                    2.000     2
multicast, five copies per event                 2.000     2
assembler, one stream, rows every cycle          2.000     2
assembler, two streams, rows every cycle         2.000     2
assembler, two streams, rows every other cycle   1.779     1.75
assembler, six streams, rows every other cycle   1.766     1.75
assembler, ten streams, rows every other cycle   1.845     1.75
assembler, 24 streams, rows every other cycle    1.218     1.75
================================================ ========= ========

Known issues
------------

* Copies of one event reach many streams in lockstep, so their rows
  complete together. With 24 such streams the eight-row write queue fills,
  the lanes stall, and the row port then idles while the next rows are
  assembled. The 24-stream case is kept as an expected failure. A
  24-row queue, tried outside the suite, raised it only to 1.38 copies per
  cycle, because the bursts leave the row port no slack at the bound.
