"""Send-context pipeline cases: tick-close reads, endpoint silence and damaged context words."""

import cocotb

from send_tb import ACK_CUM, ACK_SKIP, ERR_CTX_ECC, MEM_SEND_CTX, NUM_SLOTS, SEQ_MASK, SendTb

OP_SILENT = 11
QUARTER = 1 << 14


def stream_of(core, peer):
    return (core << 6) | peer


def closes_of(tb, stream):
    return [c[2] for c in tb.close_log if c[1] == "close" and c[2].stream == stream]


def mark_failed(tb, stream, next_seq):
    """Model update for a failure that is not a retry limit."""
    tb.fail_log.append((tb.cycle, stream))
    tb.failed.add(stream)
    tb.next_seq[stream] = next_seq
    tb.unacked[stream] = next_seq
    tb.free_stream(stream)


def safe_seq(next_seq):
    """Sequence of the SKIP after a damaged context word: the middle of the next quarter."""
    return (((next_seq >> 14) + 1) % 4) * QUARTER + QUARTER // 2


async def read_after(tb, streams, limit=200):
    """Sequence reads issued together, returns their answers in order."""
    first = len(tb.seq_rsp_log)
    for s in streams:
        tb.seq_read(s)
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == first + len(streams), limit)
    return [v for _, v, _ in tb.seq_rsp_log[first:]]


async def read_after_tick(tb, streams, tick, limit=200):
    """Sequence reads of one tick issued together, returns their answers in order."""
    first = len(tb.seq_rsp_log)
    for s in streams:
        tb.seq_read(s, tick)
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == first + len(streams), limit)
    return [v for _, v, _ in tb.seq_rsp_log[first:]]


async def ack_sent(tb, stream):
    """Cumulative acknowledgment of everything the stream has sent."""
    await tb.drain()
    tb.ack(stream, tb.model_seq(stream))
    await tb.drain()


async def closes_around_marker(tb, b_tick):
    """Closes of a and b before a marker of tick 7, and of a and c after it."""
    a = stream_of(3, 5)
    b = stream_of(4, 5)
    c = stream_of(5, 5)
    for _ in range(2):
        tb.send(tb.packet(a, 1, tick=7))
    tb.send(tb.packet(b, 1, tick=b_tick))
    assert await tb.run_until(lambda: len(tb.close_log) == 3, 500)
    tb.marker(7)
    for _ in range(3):
        tb.send(tb.packet(a, 1, tick=8))
    tb.send(tb.packet(c, 1, tick=8))
    assert await tb.run_until(lambda: len(closes_of(tb, a)) == 5 and closes_of(tb, c), 500)
    return a, b, c


@cocotb.test()
async def read_answers_for_the_marker(dut):
    """Review finding L5: reads of a tick-close served after closes of the next tick list only
    the packets up to the marker, and a later marker takes in the new ones."""
    tb = SendTb(dut, seed=41)
    await tb.start()
    a, b, c = await closes_around_marker(tb, 6)
    await tb.run(6)
    assert [t for _, t, _ in tb.mark_log] == [7]
    assert await read_after(tb, [a, b, c]) == [2, 1, 0]

    # the answer follows the closes of the marker's own tick as well
    tb.send(tb.packet(b, 1, tick=7))
    assert await tb.run_until(lambda: len(closes_of(tb, b)) == 2, 200)
    await tb.run(6)
    assert await read_after(tb, [b]) == [2]

    tb.marker(8)
    assert await tb.run_until(lambda: len(tb.mark_log) == 2, 100)
    assert await read_after(tb, [a, b, c]) == [5, 2, 1]
    for s in (a, b, c):
        await ack_sent(tb, s)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def read_answers_for_its_tick(dut):
    """Review finding L5: a read carries the tick of its build and answers as of that tick's
    marker, also when it is served after the next marker and closes of the tick after it."""
    tb = SendTb(dut, seed=43)
    await tb.start()
    a, b, c = await closes_around_marker(tb, 7)
    tb.marker(8)
    assert await tb.run_until(lambda: len(tb.mark_log) == 2, 100)

    # b closes again only in tick 9, which leaves tick 8 without closes on it
    tb.send(tb.packet(b, 1, tick=9))
    assert await tb.run_until(lambda: len(closes_of(tb, b)) == 2, 200)
    await tb.run(6)
    assert await read_after_tick(tb, [a, b, c], 7) == [2, 1, 0]
    assert await read_after_tick(tb, [a, b, c], 8) == [5, 1, 1]
    assert await read_after_tick(tb, [a, b, c], 9) == [5, 2, 1]

    # reads of one tick-close split by the next marker and a close after it answer alike
    first = len(tb.seq_rsp_log)
    tb.seq_read(a, 9)
    tb.marker(9)
    tb.send(tb.packet(a, 1, tick=10))
    assert await tb.run_until(lambda: len(closes_of(tb, a)) == 6, 200)
    await tb.run(6)
    tb.seq_read(a, 9)
    tb.seq_read(c, 9)
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == first + 3, 200)
    assert [v for _, v, _ in tb.seq_rsp_log[first:]] == [5, 5, 1]

    # closes of two ticks after the read's: the count of the tick between them is taken off
    tb.marker(10)
    tb.send(tb.packet(a, 1, tick=11))
    assert await tb.run_until(lambda: len(closes_of(tb, a)) == 7, 200)
    await tb.run(6)
    assert await read_after_tick(tb, [a, b, c], 9) == [5, 2, 1]
    assert await read_after_tick(tb, [a, b], 10) == [6, 2]
    for s in (a, b, c):
        await ack_sent(tb, s)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def read_keeps_its_share(dut):
    """Sequence reads behind a stream of acknowledgments and closes go at least every other cycle."""
    tb = SendTb(dut, seed=42)
    await tb.start()
    busy = stream_of(1, 9)
    listed = [stream_of(c, 10) for c in range(12)]
    for s in listed:
        tb.send(tb.packet(s, 1, tick=3))
    assert await tb.run_until(lambda: len(tb.close_log) == len(listed), 500)
    tb.marker(3)
    assert await tb.run_until(lambda: len(tb.mark_log) == 1, 500)

    # acknowledgments at U are ignored but take the pipeline in every cycle they can
    for _ in range(80):
        tb.ack(busy, 0)
    for _ in range(16):
        tb.send(tb.packet(busy, 1, tick=4))
    await tb.run(6)
    first = len(tb.seq_req_log)
    for s in listed:
        tb.seq_read(s)
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == len(listed), 200)
    start = tb.seq_req_log[first][0]
    answers = [cycle - start for cycle, _, _ in tb.seq_rsp_log]
    tb.log.info(f"read answers after the first request: {answers}, acks left {len(tb.acks)}")
    assert tb.acks, "the acknowledgments ran out before the reads ended"
    # queue entry and four stages, then per read at most one other op, the two closes that came
    # before it and the read itself
    assert all(when <= 6 + 4 * k for k, when in enumerate(answers)), answers
    assert [v for _, v, _ in tb.seq_rsp_log] == [1] * len(listed)
    await tb.drain()
    for s in listed + [busy]:
        await ack_sent(tb, s)
    tb.check()


async def marked_tick_seven(dut, seed):
    """Two closes of tick 7 on one stream and the marker of tick 7 through the pipeline; the
    stream and the 33 streams a build for tick 7 lists."""
    tb = SendTb(dut, seed=seed)
    await tb.start()
    a = stream_of(2, 7)
    listed = [stream_of(c, 8) for c in range(32)] + [a]
    for _ in range(2):
        tb.send(tb.packet(a, 1, tick=7))
    assert await tb.run_until(lambda: len(tb.close_log) == 2, 500)
    tb.marker(7)
    assert await tb.run_until(lambda: len(tb.mark_log) == 1, 100)
    return tb, a, listed


@cocotb.test()
async def read_exact_across_two_markers(dut):
    """The reads of one build for tick 7 are still offered while markers 8 and 9 and a close of
    tick 10 wait behind them: marker 9 waits for the reads, and each lists the packets up to the
    marker of tick 7 only."""
    tb, a, listed = await marked_tick_seven(dut, seed=46)

    # the closes and markers take every other issue slot from the reads
    first = len(tb.seq_rsp_log)
    for s in listed:
        tb.seq_read(s, 7)
    tb.send(tb.packet(a, 1, tick=8))
    tb.marker(8)
    tb.send(tb.packet(a, 1, tick=9))
    tb.marker(9)
    tb.send(tb.packet(a, 1, tick=10))
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == first + len(listed), 300)
    assert await tb.run_until(lambda: len(closes_of(tb, a)) == 5 and len(tb.mark_log) == 3, 300)
    answers = [v for _, v, _ in tb.seq_rsp_log[first:]]
    assert answers == [0] * (len(listed) - 1) + [2], answers
    last_read = tb.seq_rsp_log[-1][0]
    mark_9 = next(cycle for cycle, tick, *_ in tb.mark_log if tick == 9)
    tb.log.info(f"last read answered at {last_read}, marker 9 at {mark_9}")
    assert mark_9 > last_read

    # reads for the later ticks answer as of their own markers
    await tb.run(6)
    assert await read_after_tick(tb, [a], 8) == [3]
    assert await read_after_tick(tb, [a], 9) == [4]
    await tb.drain()
    await ack_sent(tb, a)
    tb.check()


async def close_in_order(tb, pkt):
    """Queue a close behind the closes and markers queued before it."""
    tb.send(pkt)
    assert await tb.run_until(lambda: pkt.slot is not None, 200)


@cocotb.test()
async def read_exact_after_markers_in_a_row(dut):
    """Markers 9 and 10 wait behind the reads of tick 7 and then leave in a row. A build that
    starts as marker 9 leaves the pipeline still carries tick 8, as the builder registers the
    marker a cycle later, and marker 10 and a close of tick 11 must not pass its reads."""
    tb, a, listed = await marked_tick_seven(dut, seed=47)

    for s in listed:
        tb.seq_read(s, 7)
    for tick in (8, 9, 10):
        await close_in_order(tb, tb.packet(a, 1, tick=tick))
        tb.marker(tick)
    await close_in_order(tb, tb.packet(a, 1, tick=11))

    # the build starts in the cycle that marker 9 leaves the pipeline, with the tick before
    assert await tb.run_until(lambda: any(t == 9 for _, t, _ in tb.mark_log), 300)
    built = [t for _, t, _ in tb.mark_log][-2]
    first = len(tb.seq_rsp_log)
    second = [stream_of(c, 9) for c in range(32)] + [a]
    for s in second:
        tb.seq_read(s, built)
    assert await tb.run_until(lambda: len(tb.seq_rsp_log) == first + len(second), 400)
    assert await tb.run_until(lambda: len(closes_of(tb, a)) == 6 and len(tb.mark_log) == 4, 300)
    answers = [v for _, v, _ in tb.seq_rsp_log[first:]]
    tb.log.info(f"build for tick {built}, answer for a {answers[-1]}, markers {tb.mark_log}")
    assert built == 8
    assert answers == [0] * 32 + [3], answers
    last_read = tb.seq_rsp_log[-1][0]
    mark_10 = next(cycle for cycle, tick, *_ in tb.mark_log if tick == 10)
    assert mark_10 > last_read

    await tb.run(6)
    assert await read_after_tick(tb, [a], 9) == [4]
    assert await read_after_tick(tb, [a], 10) == [5]
    await tb.drain()
    await ack_sent(tb, a)
    tb.check()


@cocotb.test()
async def ctx_error_on_read_fails_stream(dut):
    """A sequence read that meets a damaged context word fails the stream with CTX_ECC and
    answers with the sequence of its SKIP."""
    tb = SendTb(dut, seed=47, base_timeout=600, tc_resend=500)
    await tb.start()
    s = stream_of(5, 2)
    other = stream_of(6, 2)
    for _ in range(2):
        tb.send(tb.packet(s, 2, tick=3))
    tb.send(tb.packet(other, 1, tick=3))
    assert await tb.run_until(lambda: len(tb.close_log) == 3, 500)
    tb.marker(3)
    assert await tb.run_until(lambda: len(tb.mark_log) == 1, 100)

    # N = 2 reads as 0x8003
    tb.flip_stored_bits(dut.u_ctx.u_ctx_ram, s, [0, 15])
    assert await read_after_tick(tb, [s, other, s], 3) == [safe_seq(2), 1, safe_seq(2)]
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    mark_failed(tb, s, safe_seq(2))
    await tb.run(20)
    assert {(r["cause"], r["id"]) for _, r in tb.err_log} == {(ERR_CTX_ECC, s)}
    assert len(tb.fail_pulse_log) == 1
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=safe_seq(2))]
    await tb.drain()
    await ack_sent(tb, other)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


async def silent_walk(tb, peer):
    """Starts a walk of silent operations over the 32 streams of one endpoint, as the peer
    control does at the silence timeout, by loading its walk registers and the flop that
    offers the walk's operation."""
    peer_ctl = tb.dut.u_peer
    assert await tb.run_until(lambda: not int(peer_ctl.walk_q.value) and not tb.restarts, 200)
    peer_ctl.walk_op_q.value = OP_SILENT
    peer_ctl.walk_peer_q.value = peer
    peer_ctl.walk_core_q.value = 0
    peer_ctl.walk_first_q.value = 0
    peer_ctl.walk_left_q.value = (1 << 32) - 1
    peer_ctl.walk_q.value = 1
    peer_ctl.walk_live_q.value = 1


@cocotb.test()
async def silent_endpoint_fails_busy_streams(dut):
    """OP_SILENT fails each stream of the endpoint with unacknowledged or parked packets as at
    the retry limit, without a RETRY_LIMIT record, and leaves idle and failed streams alone."""
    tb = SendTb(dut, seed=43, base_timeout=3000, tc_resend=300)
    await tb.start()
    peer = 21
    busy = stream_of(2, peer)
    parked = stream_of(7, peer)
    idle = stream_of(9, peer)
    other = stream_of(2, peer + 1)
    for _ in range(3):
        tb.send(tb.packet(busy, 1))
    for _ in range(34):
        tb.send(tb.packet(parked, 1))
    tb.send(tb.packet(idle, 1))
    tb.send(tb.packet(other, 1))
    assert await tb.run_until(lambda: len(tb.close_log) == 39, 2000)
    await tb.drain()
    tb.ack(idle, 1)
    await tb.drain()
    errors_before = len(tb.err_log)

    await silent_walk(tb, peer)
    assert await tb.run_until(lambda: len(tb.fail_pulse_log) == 2, 200)
    await tb.run(40)
    mark_failed(tb, busy, 3)
    mark_failed(tb, parked, 34)
    assert len(tb.fail_pulse_log) == 2
    assert len(tb.err_log) == errors_before, "a silent failure is logged by the peer control"
    assert sorted((k["stream"], k["seq"]) for _, k in tb.skip_log) == sorted([(busy, 3), (parked, 34)])
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 1

    # later events of a failed stream are dropped, the idle stream carries on
    tb.send(tb.packet(busy, 2))
    tb.send(tb.packet(idle, 1))
    await tb.drain()
    assert [n for _, n in tb.drop_log] == [4]
    assert closes_of(tb, idle)[-1].seq == 1
    assert tb.newq_log and tb.newq_log[-1][1] == closes_of(tb, idle)[-1].slot

    # a second walk finds nothing to fail
    await ack_sent(tb, idle)
    await silent_walk(tb, peer)
    await tb.run(60)
    assert len(tb.fail_pulse_log) == 2

    # SKIP repeated until acknowledged
    assert await tb.run_until(lambda: len(tb.skip_log) >= 4, 3000 + 800)
    tb.ack(busy, 3, ACK_SKIP)
    tb.ack(parked, 34, ACK_SKIP)
    await tb.run(20)
    repeats = len(tb.skip_log)
    await tb.run(700)
    assert len(tb.skip_log) == repeats
    for s in (idle, other):
        await ack_sent(tb, s)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def ctx_error_skip_moves_past_every_packet(dut):
    """A damaged context word with N read wrong in its top bit: the SKIP carries the middle of the
    quarter after the one that holds N, which a receiver anywhere from U to N applies."""
    tb = SendTb(dut, seed=44, base_timeout=600, tc_resend=500)
    await tb.start()
    s = stream_of(4, 3)
    for _ in range(2):
        tb.send(tb.packet(s, 2))
    await tb.drain()

    # N = 2 reads as 0x8003
    tb.flip_stored_bits(dut.u_ctx.u_ctx_ram, s, [0, 15])
    tb.ack(s, 1)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    mark_failed(tb, s, safe_seq(2))
    await tb.run(20)
    assert (ERR_CTX_ECC, s) in [(r["cause"], r["id"]) for _, r in tb.err_log]
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=safe_seq(2))]
    for receiver in (0, 1, 2):
        assert 0 < (safe_seq(2) - receiver) & SEQ_MASK < 0x8000
    assert int(dut.free_slots_o.value) == NUM_SLOTS

    # the stream goes on from there after its clear
    tb.ack(s, safe_seq(2), ACK_SKIP)
    await tb.run(20)
    tb.clear(s)
    assert await tb.run_until(lambda: len(tb.skip_log) == 2, 100)
    tb.ack(s, safe_seq(2), ACK_SKIP)
    tb.send(tb.packet(s, 1))
    await tb.drain()
    assert closes_of(tb, s)[-1].seq == safe_seq(2)
    await ack_sent(tb, s)
    tb.check()


@cocotb.test()
async def ctx_error_behind_a_write_fails_once(dut):
    """An op that takes its word from the pipeline while the stored word is damaged fails the
    stream with CTX_ECC, once, with the SKIP of the good word's quarter."""
    tb = SendTb(dut, seed=45, tc_resend=400)
    await tb.start()
    s = stream_of(6, 12)
    for _ in range(3):
        tb.send(tb.packet(s, 1))
    await tb.drain()

    # The first acknowledgment writes its word with two bits flipped. The three behind it read
    # before that write, the fifth reads the damaged word and takes the good one of the fourth
    # from the pipeline.
    tb.inject(MEM_SEND_CTX, 1)
    for seq in (1, 1, 1, 1, 2):
        tb.ack(s, seq)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    await tb.run(40)
    mark_failed(tb, s, safe_seq(3))
    assert len(tb.fail_pulse_log) == 1
    assert (ERR_CTX_ECC, s) in [(r["cause"], r["id"]) for _, r in tb.err_log]
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=safe_seq(3))]
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.ack(s, safe_seq(3), ACK_SKIP)
    await tb.drain()
    tb.check()
