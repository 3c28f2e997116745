import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from send_tb import (ACK_CUM, ACK_NAK, ACK_SACK, ACK_SKIP, ERR_CTX_ECC, ERR_EP_SILENT, ERR_RESYNC_LOSS,
                     ERR_RETRY_LIMIT, ERR_RETX_ECC, NUM_CORES, OP_SILENT, MEM_RETX_DATA, MEM_SEND_CTX, MEM_WHEEL_HD, NUM_SLOTS, PAIR_UP, PAIR_W, SEQ_MASK, WINDOW, SendTb,
                     peer_of)


async def wait_closes(tb, count, limit=500):
    assert await tb.run_until(lambda: sum(1 for c in tb.close_log if c[1] == "close") >= count, limit)


async def ack_all(tb, streams):
    """Acknowledge, as a receiver would, only what was sent, until nothing is left."""
    for _ in range(20):
        await tb.drain(6000)
        left = False
        for s in streams:
            u = tb.unacked.get(s, 0)
            n = tb.model_seq(s)
            a = u
            while a != n and any(p.stream == s and p.seq == a and p.sent for p in tb.packets.values()):
                a = (a + 1) & SEQ_MASK
            if a != u:
                tb.ack(s, a)
            left = left or a != n
        if not left:
            break
    await tb.drain(6000)
    await tb.run(50)


async def settle(tb):
    await tb.drain()
    await tb.run(8)
    tb.check()


@cocotb.test()
async def back_to_back(dut):
    """Two closes, close then ACK, ACK then close and a sequence read right after a close."""
    tb = SendTb(dut, seed=1)
    await tb.start()
    stream = 0x155

    for _ in range(3):
        tb.send(tb.packet(stream, 2))
    await wait_closes(tb, 1)
    tb.ack(stream, 1)
    tb.seq_read(stream)
    await wait_closes(tb, 3)
    tb.seq_read(stream)
    tb.ack(stream, 3)
    tb.send(tb.packet(stream, 1))
    await settle(tb)

    closes = [c for c in tb.close_log if c[1] == "close"]
    assert [c[2].seq for c in closes] == [0, 1, 2, 3]
    assert [s for _, s in tb.chg_log] == [stream] * 4
    # a read returns N after every close queued ahead of it, and may include closes behind it
    assert len(tb.seq_rsp_log) == 2
    for (_, _, before), (_, value, after) in zip(tb.seq_req_log, tb.seq_rsp_log):
        assert before <= value <= after, (tb.seq_req_log, tb.seq_rsp_log)
    tb.seq_read(stream)
    await settle(tb)
    assert tb.seq_rsp_log[-1][1] == 4
    assert len(tb.newq_log) == 4
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 1
    tb.ack(stream, 4)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS

    # closes of several streams interleaved with their acknowledgments
    streams = [3, 0x7ff, 3, 9, 3, 0x7ff]
    for s in streams:
        tb.send(tb.packet(s))
    await wait_closes(tb, 4 + len(streams), 2000)
    await settle(tb)
    tb.ack(3, 2)
    tb.ack(0x7ff, 1)
    tb.ack(9, 1)
    tb.ack(3, 3)
    tb.ack(0x7ff, 2)
    await settle(tb)
    assert tb.model_seq(3) == 3
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def window_parking(dut):
    """Packets past the window wait until U advances, stale and repeated ACKs change nothing."""
    tb = SendTb(dut, seed=2)
    await tb.start()
    stream = 42
    for _ in range(40):
        tb.send(tb.packet(stream, 1))
    await settle(tb)
    assert len(tb.newq_log) == WINDOW, len(tb.newq_log)

    # stale, repeated and out-of-range acknowledgments
    tb.ack(stream, 0)
    tb.ack(stream, 41)
    tb.ack(stream, 0xfff0)
    await settle(tb)
    assert len(tb.newq_log) == WINDOW
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 40

    tb.ack(stream, 5)
    await settle(tb)
    assert len(tb.newq_log) == WINDOW + 5
    tb.ack(stream, 5)
    tb.ack(stream, 3)
    await settle(tb)
    assert len(tb.newq_log) == WINDOW + 5
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 35

    # one acknowledgment that opens the window for all the rest
    tb.ack(stream, 37)
    await settle(tb)
    assert len(tb.newq_log) == 40
    tb.ack(stream, 40)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.check()


@cocotb.test()
async def marker_order(dut):
    """A tick marker leaves the pipeline after every close queued ahead of it."""
    tb = SendTb(dut, seed=3)
    await tb.start()
    for i in range(6):
        tb.send(tb.packet(i % 3, 1, tick=7))
    await tb.run_until(lambda: not tb.want_slots, 100)
    await tb.run_until(lambda: not tb.rows and not tb.descs, 200)
    tb.marker(7)
    tb.seq_read(0)
    tb.seq_read(1)
    await settle(tb)
    assert len(tb.mark_log) == 1
    cycle, tick, chg_before = tb.mark_log[0]
    assert tick == 7 and chg_before == 6
    assert [s for _, s, _ in tb.seq_rsp_log] == [2, 2]


@cocotb.test()
async def sack_and_nak(dut):
    """NAK queues exactly the listed packets in flight, SACK frees exactly the covered slots."""
    tb = SendTb(dut, seed=4)
    await tb.start()
    stream = 0x300
    for _ in range(12):
        tb.send(tb.packet(stream))
    await settle(tb)
    slot_of = {p.seq: p.slot for p in tb.packets.values()}

    tb.ack(stream, 2, ACK_NAK, 0b1010)
    await settle(tb)
    assert sorted(s for _, s in tb.retxq_log) == sorted([slot_of[2], slot_of[4], slot_of[6]])
    assert not tb.expect_retx

    tb.ack(stream, 0, ACK_SACK, 0b101)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 10
    tb.ack(stream, 3, ACK_SACK, 0b1)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 7

    # a NAK for packets already acknowledged retransmits nothing
    tb.retxq_log.clear()
    tb.ack(stream, 1, ACK_NAK, 0b11)
    await settle(tb)
    assert not tb.retxq_log
    tb.ack(stream, 12)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.check()


@cocotb.test()
async def ack_while_queued(dut):
    """A slot acknowledged while queued reads as dead and is freed by that read."""
    tb = SendTb(dut, seed=5)
    await tb.start()
    stream = 77
    tb.newq_ready = 0
    for _ in range(3):
        tb.send(tb.packet(stream))
    await tb.run(60)
    tb.ack(stream, 3)
    await tb.run(20)
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 3
    tb.newq_ready = 1
    await settle(tb)
    assert [live for _, _, live in tb.info_log] == [0, 0, 0]
    assert not tb.flit_cycles
    assert int(dut.free_slots_o.value) == NUM_SLOTS

    # acknowledged while its retransmission waits
    for _ in range(2):
        tb.send(tb.packet(stream))
    await settle(tb)
    tb.retxq_ready = 0
    tb.ack(stream, 3, ACK_NAK, 0b1)
    await tb.run(20)
    assert int(dut.retxq_valid_o.value)
    reads = len(tb.info_log)
    tb.ack(stream, 5)
    await tb.run(20)
    tb.retxq_ready = 1
    await settle(tb)
    # the queued one reads as dead, the one still waiting in the directory is freed at once
    assert [live for _, _, live in tb.info_log[reads:]] == [0]
    assert int(dut.free_slots_o.value) == NUM_SLOTS

    # acknowledged while its flits are streaming
    tb.flit_ready_p = 0.0
    tb.send(tb.packet(stream, 7))
    await tb.run_until(lambda: tb.info_log[-1][2] == 1 and len(tb.info_log) == 6, 300)
    tb.ack(stream, 6)
    await tb.run(30)
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 1
    tb.flit_ready_p = 1.0
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.check()


@cocotb.test()
async def timeout_retransmits(dut):
    """An unacknowledged packet goes out again after its timeout, and again after twice that."""
    base = 300
    tb = SendTb(dut, seed=6, base_timeout=base)
    await tb.start()
    stream = 0x123
    tb.send(tb.packet(stream, 3))
    tb.send(tb.packet(stream, 2))
    await tb.drain()
    close = tb.close_log[0][0]
    assert await tb.run_until(lambda: len(tb.retxq_log) >= 1, base + 100)
    first = tb.retxq_log[0][0] - close
    assert await tb.run_until(lambda: len(tb.retxq_log) >= 2, 3 * base + 100)
    second = tb.retxq_log[1][0] - tb.timeout_log[0]
    dut._log.info(f"close to first retransmission {first} cycles, expiry to second {second} cycles")
    slot0 = tb.close_log[0][2].slot
    assert [s for _, s in tb.retxq_log] == [slot0, slot0]
    assert base <= first <= base + 24, first
    assert 2 * base <= second <= 2 * base + 24, second
    assert len(tb.timeout_log) == 2
    assert all(0 < r - t <= 4 for t, (r, _) in zip(tb.timeout_log, tb.retxq_log))

    # an acknowledgment restarts the timer for the next packet at the base timeout
    tb.ack(stream, 1)
    await tb.drain()
    ack_cycle = tb.ack_log[-1][0]
    assert await tb.run_until(lambda: len(tb.retxq_log) >= 3, base + 100)
    third = tb.retxq_log[2][0] - ack_cycle
    assert tb.retxq_log[2][1] == tb.close_log[1][2].slot
    assert base <= third <= base + 24, third
    tb.ack(stream, 2)
    await tb.drain()
    await tb.run(3 * base)
    assert len(tb.retxq_log) == 3
    tb.check()


@cocotb.test()
async def nak_latency(dut):
    """Cycles from an accepted NAK to the retransmit queue, with the framer idle."""
    tb = SendTb(dut, seed=7)
    await tb.start()
    for _ in range(4):
        tb.send(tb.packet(5, 2))
    await settle(tb)
    tb.ack(5, 1, ACK_NAK, 0)
    await tb.drain()
    latency = tb.retxq_log[0][0] - tb.ack_log[-1][0]
    dut._log.info(f"NAK accepted to retxq_valid_o: {latency} cycles")
    assert latency <= 8
    tb.ack(5, 4)
    await settle(tb)


@cocotb.test()
async def full_rate_read(dut):
    """Back-to-back packet reads stream one flit per cycle while rows are written."""
    tb = SendTb(dut, seed=8, base_timeout=60000)
    await tb.start()
    tb.auto_read = False
    count = 0
    for i in range(40):
        pkt = tb.packet(i % 16, 2 * (1 + i % 3))
        tb.send(pkt)
        count += len(pkt.flits)
    await tb.run_until(lambda: len(tb.close_log) >= 40, 2000)
    tb.auto_read = True
    start = tb.cycle
    for i in range(40):
        pkt = tb.packet(16 + i % 16, 2 * (1 + i % 3))
        tb.send(pkt)
        count += len(pkt.flits)
    await tb.drain()
    flits = [c for c in tb.flit_cycles if c > start]
    rows = [c for c in tb.row_wr_cycles if c > start]
    busy = [c for c in flits if c <= rows[-1]]
    span = busy[-1] - busy[0] + 1
    rate = len(busy) / span
    dut._log.info(f"{len(busy)} flits in {span} cycles ({rate:.3f} per cycle) while {len(rows)} rows were written")
    assert len(flits) == count
    assert len(rows) > 40
    assert rate >= 0.95
    for s in range(32):
        tb.ack(s, tb.model_seq(s))
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def random_traffic(dut):
    """Random closes, reads, backpressure, NAKs and ACKs over a few streams."""
    tb = SendTb(dut, seed=9, base_timeout=400)
    await tb.start()
    rng = tb.rng
    streams = [0, 1, 0x40, 0x7fe, 0x2aa]
    tb.flit_ready_p = 0.7
    for _ in range(3000):
        if rng.random() < 0.2 and tb.in_use() < 200 and tb.want_slots < 4:
            tb.send(tb.packet(rng.choice(streams)))
        if rng.random() < 0.05:
            s = rng.choice(streams)
            u = tb.unacked.get(s, 0)
            n = tb.model_seq(s)
            sent = [p.seq for p in tb.packets.values() if p.stream == s and p.sent]
            if sent and rng.random() < 0.3:
                tb.ack(s, rng.choice(sent), ACK_NAK, rng.getrandbits(4))
            elif (n - u) & SEQ_MASK:
                a = (u + rng.randint(0, min(WINDOW, (n - u) & SEQ_MASK))) & SEQ_MASK
                sent_set = {p.seq for p in tb.packets.values() if p.stream == s and p.sent}
                if all(((u + i) & SEQ_MASK) in sent_set for i in range((a - u) & SEQ_MASK)):
                    tb.ack(s, a, ACK_SACK if rng.random() < 0.3 else ACK_CUM, 0)
        tb.newq_ready = 1 if rng.random() < 0.8 else 0
        await tb.step()
    # the last draw may have left the new-data queue stalled
    tb.newq_ready = 1
    await ack_all(tb, streams)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    dut._log.info(f"closes {len(tb.close_log)} new {len(tb.newq_log)} retx {len(tb.retxq_log)} "
                  f"timeouts {len(tb.timeout_log)} flits {len(tb.flit_cycles)}")


@cocotb.test()
async def sequence_wrap(dut):
    """65,536 and more closes on one stream, each acknowledged at once, across the wrap."""
    tb = SendTb(dut, seed=10)
    await tb.start()
    stream = 0x5a5
    tb.ack_on_send = stream
    total = 65536 + 48
    sent = 0
    while sent < total:
        if tb.want_slots < 2 and len(tb.closes) < 4 and tb.in_use() < 48:
            tb.send(tb.packet(stream, 1))
            sent += 1
        await tb.step()
        if tb.errors:
            break
        if sent > 65500:
            tb.ack_log = tb.ack_log[-64:]
        if len(tb.close_log) > 256:
            del tb.close_log[:128]
            del tb.newq_log[:128]
            del tb.info_log[:128]
            del tb.chg_log[:128]
            del tb.flit_cycles[:128]
    tb.ack(stream, tb.model_seq(stream))
    await settle(tb)
    assert tb.model_seq(stream) == total & SEQ_MASK
    tb.seq_read(stream)
    await settle(tb)
    assert tb.seq_rsp_log[-1][1] == total & SEQ_MASK
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with packets everywhere, then a slot take and a close in the first cycle after init."""
    tb = SendTb(dut, seed=11)
    await tb.start()
    for i in range(30):
        tb.send(tb.packet(i % 4))
    tb.flit_ready_p = 0.5
    await tb.run(150)
    tb.ack(0, 2)
    tb.ack(1, 1, ACK_NAK, 1)
    await tb.run(3)
    await tb.reset()
    assert int(dut.free_slots_o.value) == NUM_SLOTS or tb.cycle < 3
    tb.send(tb.packet(2, 1))
    tb.ack(3, 0)
    await tb.step()
    assert tb.cycle - tb.init_cycle == 1
    assert tb.take_log and tb.take_log[0][0] == 1, "no slot in the first cycle after init"
    assert tb.ack_log and tb.ack_log[0][0] == 1, "acknowledgment not taken in the first cycle"
    await settle(tb)
    tb.seq_read(2)
    await settle(tb)
    assert tb.close_log[0][2].seq == 0
    assert [s for _, s, _ in tb.seq_rsp_log] == [1]
    tb.ack(2, 1)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS


def stream_of(core, peer):
    return (core << 6) | peer


def newq_seqs(tb, stream, after=0):
    return [h[3] for h in tb.history if h[1] == "newq" and h[2] == stream and h[0] > after]


@cocotb.test()
async def pause_holds_and_resends(dut):
    """An RNR holds new data and NAKs of its endpoint only, except the packet at U, which each RNR
    sends again, and the end of the pause sends every unacknowledged packet of the endpoint again
    in sequence order."""
    tb = SendTb(dut, seed=21, base_timeout=4000)
    await tb.start()
    a = stream_of(3, 5)
    b = stream_of(3, 6)

    for _ in range(4):
        tb.send(tb.packet(a))
    await wait_closes(tb, 4)
    await tb.drain()
    assert newq_seqs(tb, a) == [0, 1, 2, 3]

    tb.rnr(5, 500)
    await tb.run(4)
    paused_at = tb.cycle
    for _ in range(3):
        tb.send(tb.packet(a))
    for _ in range(3):
        tb.send(tb.packet(b))
    await tb.run(200)
    assert newq_seqs(tb, b) == [0, 1, 2], "other endpoints must keep flowing"
    assert newq_seqs(tb, a, paused_at - 4) == [0]

    # a NAK of a later packet sends nothing, and a shorter RNR sends the packet at U again
    tb.ack(a, 1, ACK_NAK)
    tb.rnr(5, 50)
    await tb.run(200)
    assert not tb.retxq_log
    assert newq_seqs(tb, a, paused_at - 4) == [0, 0]

    end = tb.pause.end[5]
    assert await tb.run_until(lambda: len(newq_seqs(tb, a, end - 1)) == 7, 300)
    await tb.drain()
    assert newq_seqs(tb, a, end - 1) == [0, 1, 2, 3, 4, 5, 6]
    assert [q for c, s, q in tb.resend_log if s == a and c >= end] == [0, 1, 2, 3]
    for cycle, _, _ in tb.resend_log:
        # the resend walk starts after the last core resent at the RNRs, so stream a comes last
        assert cycle < end or cycle <= end + 80, (end, tb.resend_log)
    assert not tb.retxq_log and not tb.timeout_log and not tb.paused_expiry_log
    tb.check()

    # a longer RNR extends the pause
    tb.rnr(5, 100)
    await tb.run(30)
    tb.rnr(5, 400)
    await tb.run(4)
    mark = tb.cycle
    tb.send(tb.packet(a))
    await tb.run(300)
    assert set(newq_seqs(tb, a, mark)) <= {0}, newq_seqs(tb, a, mark)
    assert await tb.run_until(lambda: newq_seqs(tb, a, mark)[-1:] == [7], 300)
    assert tb.cycle >= tb.pause.end[5]
    await ack_all(tb, [a, b])
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def paused_expiries_do_not_count(dut):
    """Expiries while paused and for one base timeout after the pause re-arm without a retry and
    send the packet at U again, and the first expiry that counts after them has the base timeout
    doubled once."""
    base = 200
    tb = SendTb(dut, seed=22, base_timeout=base)
    await tb.start()
    s = stream_of(1, 9)
    tb.send(tb.packet(s, 2))
    await wait_closes(tb, 1)
    await tb.drain(200)
    tb.rnr(9, 1500)
    await tb.run(4)
    start = tb.cycle
    await tb.run(1500 + base)
    end = tb.pause.end[9]
    quiet_end = end + base
    assert not tb.timeout_log, tb.timeout_log
    assert 6 <= len(tb.paused_expiry_log) <= 9, tb.paused_expiry_log
    assert all(start <= c <= quiet_end + 8 for c in tb.paused_expiry_log)
    # sent again at the RNR and at the end of the pause, unless an expiry had it queued then
    resends = [q for _, st, q in tb.resend_log if st == s]
    assert resends in ([0], [0, 0]), resends
    quiet_retx = [c for c, _ in tb.retxq_log if c <= quiet_end + 8]
    assert len(quiet_retx) >= len(tb.paused_expiry_log) - 2, (quiet_retx, tb.paused_expiry_log)

    assert await tb.run_until(lambda: len(tb.timeout_log) >= 2, 3 * base + 200)
    first, second = tb.timeout_log[:2]
    assert first > quiet_end
    assert 2 * base - 8 <= second - first <= 2 * base + 32, tb.timeout_log
    await tb.run(20)
    assert len([c for c, _ in tb.retxq_log if c > quiet_end + 8]) == 2, tb.retxq_log
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def retry_limit_fails_stream(dut):
    """The eighth expiry without progress fails the stream: slots freed, RETRY_LIMIT, SKIP until
    SKIP_ACK, later events dropped, and a software clear sends SKIP again and parks new data until
    it is acknowledged."""
    tb = SendTb(dut, seed=23, base_timeout=64, tc_resend=300)
    await tb.start()
    s = stream_of(2, 7)
    other = stream_of(2, 8)
    for _ in range(3):
        tb.send(tb.packet(s, 3))
    await wait_closes(tb, 3)
    await tb.drain(300)

    assert await tb.run_until(lambda: tb.fail_log, 64 * 300)
    fail_cycle, failed = tb.fail_log[0]
    assert failed == s
    assert len(tb.timeout_log) == 7, tb.timeout_log
    assert len(tb.retxq_log) == 7
    assert [r["cause"] for _, r in tb.err_log] == [ERR_RETRY_LIMIT]
    assert len(tb.fail_pulse_log) == 1 and 0 <= fail_cycle - tb.fail_pulse_log[0] <= 3
    await tb.run(12)
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    assert tb.skip_log and tb.skip_log[0][1] == dict(stream=s, seq=3)

    # SKIP again every TC_RESEND cycles until its acknowledgment
    await tb.run(1000)
    skips = [c for c, k in tb.skip_log if k == dict(stream=s, seq=3)]
    assert len(skips) == len(tb.skip_log)
    assert 4 <= len(skips) <= 5, skips
    for x, y in zip(skips, skips[1:]):
        assert 300 <= y - x <= 340, skips
    tb.ack(s, 3, ACK_SKIP)
    await tb.run(5)
    acked_at = tb.cycle
    await tb.run(800)
    assert all(c <= acked_at + 8 for c, _ in tb.skip_log)

    # events of a failed stream are dropped and counted, other streams are not touched
    tb.send(tb.packet(s, 3))
    tb.send(tb.packet(other, 2))
    await tb.drain(300)
    assert sum(n for _, n in tb.drop_log) == 6
    assert newq_seqs(tb, s, fail_cycle) == []
    assert newq_seqs(tb, other) == [0]
    tb.ack(other, 1)
    await tb.drain(100)
    assert int(dut.free_slots_o.value) == NUM_SLOTS

    # software clear
    skips_before = len(tb.skip_log)
    tb.clear(s)
    await tb.run(20)
    assert [k for _, k in tb.skip_log[skips_before:]] == [dict(stream=s, seq=3)]
    cleared_at = tb.cycle
    for _ in range(2):
        tb.send(tb.packet(s, 1))
    await tb.run(200)
    assert newq_seqs(tb, s, cleared_at) == [], "new data waits for the SKIP_ACK"
    assert tb.model_seq(s) == 5
    tb.ack(s, 3, ACK_SKIP)
    assert await tb.run_until(lambda: newq_seqs(tb, s, cleared_at) == [3, 4], 50)
    await ack_all(tb, [s])
    assert len(tb.fail_log) == 1
    tb.check()


@cocotb.test()
async def backlog_bound(dut):
    """Parked packets that were never sent count against the unsent bound and hold back the slot
    offers. Packets of a paused endpoint, held or parked, do not count."""
    tb = SendTb(dut, seed=24, base_timeout=60000)
    await tb.start()

    def closes():
        return sum(1 for c in tb.close_log if c[1] == "close")

    held_streams = [stream_of(c, 40) for c in range(3)]
    tb.rnr(40, 12000)
    await tb.run(4)
    for i in range(108):
        tb.send(tb.packet(held_streams[i % 3], 7))
    assert await tb.run_until(lambda: closes() == 108, 2000)
    # only the packet at U of each held stream leaves
    assert newq_seqs(tb, held_streams[0]) == [0]

    streams = [stream_of(1, 1), stream_of(2, 2)]
    for i in range(160):
        tb.send(tb.packet(streams[i % 2], 7))
    tb.max_open = 4
    tb.track_backlog = True
    await tb.run(2000)
    tb.track_backlog = False
    # No slot is taken once the model's backlog has reached the bound, allowing for the two closes
    # that the bound sees late. Packets open at that moment still close.
    assert max(b for _, b in tb.backlog_at_take) < 540 + 16, tb.backlog_at_take[-8:]
    assert tb.unsent_backlog() >= 540
    assert tb.want_slots > 0 and len(tb.take_log) == 108 + 160 - tb.want_slots
    assert int(dut.free_slots_o.value) > 8

    for s in streams:
        tb.ack(s, 32)
    assert await tb.run_until(lambda: closes() == 268, 3000)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[40] + 1500, 12000)
    assert [q for _, s, q in tb.resend_log] == [0, 0, 0]
    assert newq_seqs(tb, held_streams[1]) == [0] + list(range(32))
    await ack_all(tb, streams + held_streams)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def restarts_back_to_back(dut):
    """A second restart waits while the first walks its peer's streams; both end, each with
    its own done pulse, and both peers' streams start again at sequence 0."""
    tb = SendTb(dut, seed=26)
    await tb.start()
    a = stream_of(1, 12)
    b = stream_of(2, 13)
    for s in (a, b):
        for _ in range(2):
            tb.send(tb.packet(s))
    await wait_closes(tb, 4)
    await tb.drain()
    tb.restart(12)
    tb.restart(13)
    await tb.run(120)
    assert len(tb.restart_done_log) == 2
    tb.seq_read(a)
    tb.seq_read(b)
    await tb.drain()
    assert [v for _, v, _ in tb.seq_rsp_log] == [0, 0]
    await tb.run(8)
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def pair_restart_and_pair_down(dut):
    """A pair restart frees the peer's slots, resets its streams to sequence 0 and logs one
    RESYNC_LOSS when packets were lost. A pair that is down holds its packets like a pause."""
    tb = SendTb(dut, seed=25)
    await tb.start()
    a = stream_of(0, 12)
    b = stream_of(5, 12)
    c = stream_of(0, 13)
    for s, n in ((a, 3), (b, 2), (c, 2)):
        for _ in range(n):
            tb.send(tb.packet(s))
    await wait_closes(tb, 7)
    await tb.drain()
    tb.ack(b, 2)
    await tb.drain()

    tb.restart(12)
    await tb.run(60)
    assert len(tb.restart_done_log) == 1
    assert [(r["cause"], r["id"]) for _, r in tb.err_log] == [(ERR_RESYNC_LOSS, 12)]
    await tb.run(8)
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 2
    tb.seq_read(a)
    tb.seq_read(b)
    await tb.drain()
    assert [v for _, v, _ in tb.seq_rsp_log] == [0, 0]
    mark = tb.cycle
    tb.send(tb.packet(a))
    await tb.drain()
    assert newq_seqs(tb, a, mark) == [0]

    # nothing unacknowledged, no record
    tb.ack(a, 1)
    await tb.drain()
    tb.restart(12)
    await tb.run(60)
    assert len(tb.restart_done_log) == 2
    assert len(tb.err_log) == 1

    # pair down holds the packets of its endpoint and drops its acknowledgments
    tb.set_pair(13, False)
    await tb.run(4)
    mark = tb.cycle
    for _ in range(2):
        tb.send(tb.packet(c))
    tb.ack(c, 2)
    await tb.run(200)
    assert newq_seqs(tb, c, mark) == []
    assert len(tb.dropped_acks) == 1
    tb.set_pair(13, True)
    assert await tb.run_until(lambda: len(newq_seqs(tb, c, mark)) == 4, 100)
    assert newq_seqs(tb, c, mark) == [0, 1, 2, 3]
    await ack_all(tb, [a, b, c])
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


def mark_failed(tb, stream, next_seq):
    """Model update for a failure that is not a retry limit."""
    tb.fail_log.append((tb.cycle, stream))
    tb.failed.add(stream)
    tb.next_seq[stream] = next_seq
    tb.unacked[stream] = next_seq
    tb.free_stream(stream)


@cocotb.test()
async def ecc_retx_desc_fails_stream(dut):
    """A double error in a retransmit descriptor sends nothing, is logged as RETX_ECC and fails the
    stream of the slot."""
    tb = SendTb(dut, seed=31, tc_resend=400)
    await tb.start()
    s = stream_of(6, 17)
    for _ in range(2):
        tb.send(tb.packet(s, 2))
    await wait_closes(tb, 2)
    await tb.drain()
    slot = next(slot for slot, pkt in tb.packets.items() if pkt.seq == 1)
    tb.damaged_descs.add(slot)
    tb.flip_stored_bits(dut.u_buf.u_desc_ram, slot, [3, 20])
    tb.ack(s, 1, ACK_NAK)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    mark_failed(tb, s, 2)
    await tb.run(20)
    assert [s_ for _, s_ in tb.ecc_info_log] == [slot]
    assert [(r["cause"], r["id"]) for _, r in tb.err_log] == [(ERR_RETX_ECC, s)]
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=2)]
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    assert tb.unc_log
    # the stream was on the wheel already, so the first repeat waits for its next timer check,
    # which is at most one base timeout away
    assert await tb.run_until(lambda: len(tb.skip_log) >= 2, 2000 + 40)
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=2)] * 2
    tb.ack(s, 2, ACK_SKIP)
    await tb.drain()
    tb.check()


@cocotb.test()
async def ecc_ctx_fails_stream_and_rebuilds(dut):
    """A double error in a send context fails its stream with every slot freed and the SKIP in the
    middle of the quarter after N. The wheel is rebuilt, so other streams still time out and the
    failed stream still repeats its SKIP."""
    tb = SendTb(dut, seed=32, base_timeout=600, tc_resend=500)
    await tb.start()
    s = stream_of(4, 3)
    other = stream_of(1, 2)
    for _ in range(2):
        tb.send(tb.packet(s, 2))
    tb.send(tb.packet(other, 1))
    await wait_closes(tb, 3)
    await tb.drain()

    # N = 2 becomes 1 after flipping data bits 0 and 1
    tb.flip_stored_bits(dut.u_ctx.u_ctx_ram, s, [0, 1])
    tb.ack(s, 1)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    mark_failed(tb, s, 0x6000)
    await tb.run(20)
    assert (ERR_CTX_ECC, s) in [(r["cause"], r["id"]) for _, r in tb.err_log]
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=0x6000)]
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 1
    assert not tb.timeout_log

    # the other stream is still checked after the rebuild sweep
    assert await tb.run_until(lambda: tb.timeout_log, 600 + 2048 * 2 + 200)
    closed_at = [c[0] for c in tb.close_log if c[1] == "close" and c[2].stream == other][0]
    assert tb.timeout_log[0] >= closed_at + 600
    await tb.run(20)
    assert len(tb.retxq_log) == 1
    assert await tb.run_until(lambda: len(tb.skip_log) >= 2, 2000)
    tb.ack(s, 0x6000, ACK_SKIP)
    await ack_all(tb, [other])
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def ecc_wheel_rebuild(dut):
    """A double error in the wheel heads loses the lists. The wheel is flushed and rebuilt from
    the contexts, and every stream with packets in flight still times out once."""
    tb = SendTb(dut, seed=33, base_timeout=400)
    await tb.start()
    streams = [stream_of(c, 20 + c) for c in range(4)]
    for s in streams:
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 4)
    await tb.drain()
    for index in range(1024):
        tb.flip_stored_bits(dut.u_wheel.u_head_ram, index, [1, 5])
    assert await tb.run_until(lambda: len(tb.timeout_log) >= 4, 400 + 2 * 2048 + 400)
    assert tb.unc_log
    await tb.run(40)
    assert sorted(tb.packets[slot].stream for _, slot in tb.retxq_log) == sorted(streams)
    await ack_all(tb, streams)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def ecc_rebuilds_in_a_row(dut):
    """A context error a few cycles after a wheel error asks for a second rebuild before the sweep
    of the first has reached the streams in flight. Every one of them must still time out."""
    tb = SendTb(dut, seed=34, base_timeout=400, tc_resend=500)
    await tb.start()
    streams = [stream_of(20 + c, 10 + c) for c in range(4)]
    victim = stream_of(2, 5)
    for s in streams:
        tb.send(tb.packet(s, 1))
    for _ in range(2):
        tb.send(tb.packet(victim, 2))
    await wait_closes(tb, 6)
    await tb.drain()

    for index in range(1024):
        tb.flip_stored_bits(dut.u_wheel.u_head_ram, index, [1, 5])
    # the damaged heads are read when the slot of the first deadline comes up
    assert await tb.run_until(lambda: tb.unc_log, 400 + 200)
    tb.flip_stored_bits(dut.u_ctx.u_ctx_ram, victim, [0, 1])
    tb.ack(victim, 1)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 100)
    mark_failed(tb, victim, 0x6000)

    def resent():
        return {tb.packets[slot].stream for _, slot in tb.retxq_log}

    assert await tb.run_until(lambda: set(streams) <= resent(), 400 + 3 * 2048 + 400), resent()
    await tb.run(40)
    assert await tb.run_until(lambda: tb.skip_log, 2000)
    tb.ack(victim, 0x6000, ACK_SKIP)
    await ack_all(tb, streams)
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def ecc_injected_context_errors(dut):
    """Through the injection port: a single flip in a context is corrected and changes nothing, a
    double flip (data bits 0 and 1, so N = 3 reads as 0) fails the stream at its next read, a
    sequence read, which answers with the sequence of the SKIP."""
    tb = SendTb(dut, seed=34, tc_resend=400)
    await tb.start()
    s = stream_of(2, 30)
    for _ in range(3):
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 3)
    await tb.drain()

    tb.inject(MEM_SEND_CTX, 0)
    tb.ack(s, 1)
    assert await tb.run_until(lambda: tb.inject_done_log, 50)
    tb.ack(s, 2)
    await tb.drain()
    assert tb.cor_log and not tb.unc_log and not tb.fail_pulse_log
    assert int(dut.free_slots_o.value) == NUM_SLOTS - 1

    # the acknowledgment of 2 writes U = 2, N = 3, stored with N reading 0
    tb.inject(MEM_SEND_CTX, 1)
    tb.ack(s, 2, ACK_SACK)
    assert await tb.run_until(lambda: len(tb.inject_done_log) == 2, 50)
    tb.seq_read(s)
    assert await tb.run_until(lambda: tb.fail_pulse_log, 50)
    assert [v for _, v, _ in tb.seq_rsp_log] == [0x6000]
    mark_failed(tb, s, 0x6000)
    await tb.run(20)
    tb.ack(s, 3)
    await tb.drain()
    assert len(tb.fail_pulse_log) == 1
    assert (ERR_CTX_ECC, s) in [(r["cause"], r["id"]) for _, r in tb.err_log]
    assert [k for _, k in tb.skip_log] == [dict(stream=s, seq=0x6000)]
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.seq_rsp_log.clear()
    tb.check()


@cocotb.test()
async def closes_at_pause_end_wait_for_resend(dut):
    """Packets closed between the end of a pause and the resend of their stream leave after the
    held ones, in sequence order (the bench model checks the order of new data)."""
    tb = SendTb(dut, seed=35, base_timeout=4000)
    await tb.start()
    s = stream_of(31, 7)
    for _ in range(3):
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 3)
    await tb.drain()
    tb.rnr(7, 300)
    await tb.run(4)
    for _ in range(2):
        tb.send(tb.packet(s, 1))
    await tb.run(300 - 4 - 30)
    for _ in range(8):
        tb.send(tb.packet(s, 1))
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[7] + 200, 1000)
    await tb.drain()
    # the RNR sends the packet at U again, the end of the pause every packet
    assert newq_seqs(tb, s)[3:] == [0, 0, 1, 2] + list(range(3, 13)), newq_seqs(tb, s)
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def close_seen_paused_waits_for_resend(dut):
    """A close that the pipeline sees during a pause but that reaches the head of the new-data
    queue only after the pause has ended is held, and leaves after the held packet before it."""
    tb = SendTb(dut, seed=37, base_timeout=4000)
    await tb.start()
    s = stream_of(31, 7)
    t = stream_of(2, 3)
    tb.rnr(7, 120)
    await tb.run(4)
    tb.send(tb.packet(s, 1))
    await wait_closes(tb, 1)
    await tb.run(10)
    # the queue head waits behind a packet of another endpoint
    tb.newq_ready = 0
    tb.send(tb.packet(t, 1))
    tb.send(tb.packet(t, 1))
    await wait_closes(tb, 3)
    tb.send(tb.packet(s, 1))
    await wait_closes(tb, 4)
    assert tb.pause.paused(tb.cycle, 7)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[7] + 60, 1000)
    tb.newq_ready = 1
    await tb.drain()
    assert newq_seqs(tb, s) == [0, 1], newq_seqs(tb, s)
    await ack_all(tb, [s, t])
    tb.check()


@cocotb.test()
async def queued_across_pause_waits_for_resend(dut):
    """A pause begins and ends while a close waits in the new-data queue, and a lower sequence of
    its stream is in flight. The close is held and leaves after the resend of that one."""
    tb = SendTb(dut, seed=38, base_timeout=4000)
    await tb.start()
    s = stream_of(31, 7)
    t = stream_of(2, 3)
    tb.newq_ready = 0
    tb.send(tb.packet(t, 1))
    tb.send(tb.packet(t, 1))
    tb.send(tb.packet(s, 1))
    tb.send(tb.packet(t, 1))
    tb.send(tb.packet(s, 1))
    await wait_closes(tb, 5)
    await tb.run(10)
    tb.rnr(7, 80)
    await tb.run(10)
    # one packet of t leaves, sequence 0 of s is held, the next packet of t stops the queue again
    tb.newq_ready = 1
    await tb.run(1)
    tb.newq_ready = 0
    await tb.run(10)
    assert newq_seqs(tb, s) == [], newq_seqs(tb, s)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[7] + 60, 1000)
    tb.newq_ready = 1
    await tb.drain()
    # sequence 0 is the packet at U and leaves in the pause, the end of the pause sends it again
    # before sequence 1
    assert await tb.run_until(lambda: 1 in newq_seqs(tb, s), 1000)
    assert newq_seqs(tb, s) == [0, 0, 1], newq_seqs(tb, s)
    await ack_all(tb, [s, t])
    tb.check()


@cocotb.test()
async def chained_pauses_rotate_the_resend(dut):
    """A pause that cuts the resend short after the first packet of core 0; the resend at the end
    of the next pause begins with the next core that has packets, not with core 0 again."""
    tb = SendTb(dut, seed=39, base_timeout=6000)
    await tb.start()
    streams = [stream_of(c, 7) for c in (0, 10, 20)]
    tb.rnr(7, 200)
    await tb.run(4)
    for s in streams:
        for _ in range(3):
            tb.send(tb.packet(s, 1))
    await wait_closes(tb, 9)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[7] - 10, 400)
    # only the output register takes a packet in the gap between the two pauses
    tb.newq_ready = 0
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[7] + 40, 100)
    tb.rnr(7, 100)
    await tb.run(2)
    end = tb.pause.end[7]
    assert await tb.run_until(lambda: tb.cycle >= end, 200)
    tb.newq_ready = 1
    assert await tb.run_until(lambda: tb.cycle > end + 100, 200)
    await tb.drain()
    after = [(h[2], h[3]) for h in tb.history if h[1] == "newq" and h[0] > end]
    assert after[0] == (streams[0], 0), after
    assert after[1:4] == [(streams[1], q) for q in range(3)], after
    assert after[4:7] == [(streams[2], q) for q in range(3)], after
    await ack_all(tb, streams)
    tb.check()


@cocotb.test()
async def ecc_injected_row_fails_stream(dut):
    """A double error injected into a payload row goes out as read, is logged as RETX_ECC with the
    stream and fails the stream."""
    tb = SendTb(dut, seed=36)
    await tb.start()
    s = stream_of(9, 4)
    tb.inject(MEM_RETX_DATA, 1)
    tb.send(tb.packet(s, 2))
    assert await tb.run_until(lambda: tb.fail_pulse_log, 300)
    assert (ERR_RETX_ECC, s) in [(r["cause"], r["id"]) for _, r in tb.err_log]
    # the damaged flit is expected to differ from the model's copy
    assert all("differs" in e for e in tb.errors), tb.errors


def newq_after(tb, after):
    return [(h[2], h[3]) for h in tb.history if h[1] == "newq" and h[0] > after]


@cocotb.test()
async def exempt_new_data_leaves_in_pause(dut):
    """New data emitted before the release tick of the RNR leaves inside the pause, and a packet
    emitted at that tick or later is held until the pause ends."""
    tb = SendTb(dut, seed=41, base_timeout=4000)
    await tb.start()
    s = stream_of(4, 5)
    tb.rnr(5, 1500, tick=10)
    await tb.run(60)
    paused_at = tb.cycle
    for tick in (8, 9, 9, 10, 12):
        tb.send(tb.packet(s, 1, tick=tick))
    await wait_closes(tb, 5)
    await tb.run(200)
    assert tb.pause.paused(tb.cycle, 5)
    assert newq_seqs(tb, s, paused_at) == [0, 1, 2], newq_seqs(tb, s)
    # the end of the pause sends 0 to 2 again before 3 and 4
    assert await tb.run_until(lambda: 4 in newq_seqs(tb, s), 2000)
    assert newq_seqs(tb, s, tb.pause.end[5] - 1) == [0, 1, 2, 3, 4], newq_seqs(tb, s)
    first_late = [h[0] for h in tb.history if h[1] == "newq" and h[2] == s and h[3] == 3][0]
    assert first_late >= tb.pause.end[5], (first_late, tb.pause.end[5])
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def exempt_nak_and_expiry_in_pause(dut):
    """Inside a pause a NAK sends an exempt packet again, and an expiry whose packet at U is exempt
    sends it again without a retry: the first counted expiry after the pause has the base timeout
    doubled once."""
    base = 300
    tb = SendTb(dut, seed=42, base_timeout=base)
    await tb.start()
    s = stream_of(6, 9)
    for _ in range(3):
        tb.send(tb.packet(s, 2, tick=20))
    await wait_closes(tb, 3)
    await tb.drain(200)
    pause = 2000
    tb.rnr(9, pause, tick=21)
    await tb.run(100)
    # the RNR has sent the three packets again at once
    assert [q for _, st, q in tb.resend_log if st == s] == [0, 1, 2], tb.resend_log
    await tb.drain(200)
    tb.ack(s, 1, ACK_NAK, 0b1)
    await tb.run(60)
    nak_retx = [h[3] for h in tb.history if h[1] == "retxq" and h[2] == s]
    assert nak_retx == [1, 2], nak_retx
    end = tb.pause.end[9]
    assert await tb.run_until(lambda: tb.cycle >= end - 10, pause)
    expiry_retx = [h for h in tb.history if h[1] == "retxq" and h[2] == s and h[3] == 0]
    assert len(expiry_retx) >= 4, expiry_retx
    assert not tb.timeout_log, tb.timeout_log
    assert len(tb.paused_expiry_log) >= 4, tb.paused_expiry_log
    assert await tb.run_until(lambda: len(tb.timeout_log) >= 2, 5 * base + 2000)
    first, second = tb.timeout_log[:2]
    assert 2 * base - 8 <= second - first <= 2 * base + 32, tb.timeout_log
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def rnr_resends_exempt_in_order(dut):
    """An RNR whose release tick makes held and in-flight packets exempt sends them again at once,
    stream after stream and in sequence order, while the later packets stay held."""
    tb = SendTb(dut, seed=43, base_timeout=6000)
    await tb.start()
    a = stream_of(2, 7)
    b = stream_of(5, 7)
    for s in (a, a, b):
        tb.send(tb.packet(s, 1, tick=30))
    await wait_closes(tb, 3)
    await tb.drain(200)
    tb.rnr(7, 3000, tick=30)
    await tb.run(60)
    for s, tick in ((a, 30), (b, 30), (b, 31), (a, 33)):
        tb.send(tb.packet(s, 1, tick=tick))
    await wait_closes(tb, 7)
    await tb.run(100)
    mark = tb.cycle
    # the first RNR sends only the packets at U again
    assert newq_after(tb, tb.rnr_log[-1][0]) == [(a, 0), (b, 0)], newq_after(tb, 0)
    tb.rnr(7, 3000, tick=32)
    await tb.run(200)
    assert newq_after(tb, mark) == [(a, 0), (a, 1), (a, 2), (b, 0), (b, 1), (b, 2)], newq_after(tb, mark)
    assert tb.pause.paused(tb.cycle, 7)
    assert await tb.run_until(lambda: (a, 3) in newq_after(tb, mark), 4000)
    late = [h[0] for h in tb.history if h[1] == "newq" and (h[2], h[3]) == (a, 3)][0]
    assert late >= tb.pause.end[7]
    await tb.drain()
    await ack_all(tb, [a, b])
    tb.check()


@cocotb.test()
async def older_release_tick_does_not_lower(dut):
    """A later RNR with an older release tick leaves the kept tick as it was, so a packet exempt
    under the newer tick still leaves inside the pause."""
    tb = SendTb(dut, seed=44, base_timeout=4000)
    await tb.start()
    s = stream_of(9, 2)
    tb.rnr(2, 2000, tick=50)
    await tb.run(40)
    tb.rnr(2, 2000, tick=45)
    await tb.run(60)
    mark = tb.cycle
    tb.send(tb.packet(s, 1, tick=47))
    tb.send(tb.packet(s, 1, tick=50))
    await wait_closes(tb, 2)
    await tb.run(200)
    assert tb.pause.paused(tb.cycle, 2)
    assert newq_seqs(tb, s, mark) == [0], newq_seqs(tb, s)
    assert await tb.run_until(lambda: len(newq_seqs(tb, s)) == 2, 3000)
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def rnr_resends_only_newly_exempt(dut):
    """An RNR that does not raise the release tick sends only the packet at U again, and one that
    raises it also sends the packets emitted between the old and the new tick."""
    tb = SendTb(dut, seed=45, base_timeout=6000)
    await tb.start()
    s = stream_of(6, 11)
    for _ in range(2):
        tb.send(tb.packet(s, 1, tick=20))
    await wait_closes(tb, 2)
    await tb.drain(200)
    tb.rnr(11, 3000, tick=21)
    await tb.run(100)
    assert [q for _, st, q in tb.resend_log if st == s] == [0, 1], tb.resend_log
    await tb.drain(200)
    for _ in range(2):
        tb.send(tb.packet(s, 1, tick=22))
    await wait_closes(tb, 4)
    await tb.run(100)
    mark = tb.cycle
    tb.rnr(11, 3000, tick=21)
    await tb.run(100)
    assert newq_after(tb, mark) == [(s, 0)], newq_after(tb, mark)
    await tb.drain(200)
    mark = tb.cycle
    tb.rnr(11, 3000, tick=23)
    await tb.run(100)
    assert newq_after(tb, mark) == [(s, 0), (s, 2), (s, 3)], newq_after(tb, mark)
    assert tb.pause.paused(tb.cycle, 11)
    await tb.drain(200)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[11] + 100, 4000)
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def packet_at_u_leaves_in_pause(dut):
    """The packet at U is exempt whatever its emit tick: as new data, on a NAK, on an expiry
    without a retry, and at every RNR, which sends it again while the later packets stay held."""
    base = 400
    tb = SendTb(dut, seed=46, base_timeout=base)
    await tb.start()
    s = stream_of(12, 13)
    tb.rnr(13, 2500, tick=5)
    await tb.run(60)
    for _ in range(3):
        tb.send(tb.packet(s, 1, tick=9))
    await wait_closes(tb, 3)
    await tb.run(100)
    assert newq_seqs(tb, s) == [0], newq_seqs(tb, s)
    await tb.drain(200)
    tb.ack(s, 0, ACK_NAK, 0b1)
    await tb.run(60)
    assert [h[3] for h in tb.history if h[1] == "retxq" and h[2] == s] == [0], tb.history
    await tb.drain(200)
    mark = tb.cycle
    tb.rnr(13, 2500, tick=5)
    await tb.run(100)
    assert newq_seqs(tb, s, mark) == [0], newq_seqs(tb, s, mark)
    assert await tb.run_until(lambda: tb.paused_expiry_log and tb.paused_expiry_log[-1] > mark, 2 * base)
    await tb.run(30)
    expiry = tb.paused_expiry_log[-1]
    assert [h[3] for h in tb.history if h[1] == "retxq" and h[2] == s and h[0] > expiry] == [0]
    assert not tb.timeout_log
    assert tb.pause.paused(tb.cycle, 13)
    assert await tb.run_until(lambda: 2 in newq_seqs(tb, s), 3000)
    assert newq_seqs(tb, s, tb.pause.end[13] - 1) == [0, 1, 2], newq_seqs(tb, s)
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


def silent_records(tb):
    return [(c, r["id"]) for c, r in tb.err_log if r["cause"] == ERR_EP_SILENT]


async def silence_setup(tb, silent_peer, live_peer):
    """Packets to a silent and to an acknowledging endpoint, all sent once."""
    s = stream_of(2, silent_peer)
    t = stream_of(30, silent_peer)
    u = stream_of(1, live_peer)
    for stream, count in ((s, 3), (t, 1), (u, 2)):
        for _ in range(count):
            tb.send(tb.packet(stream, 1))
    await wait_closes(tb, 6)
    await tb.drain(400)
    return s, t, u


@cocotb.test()
async def silence_fails_endpoint(dut):
    """An endpoint that acknowledges nothing for the silence timeout gets one EP_SILENT record, one
    STAT pulse and one silence operation for each of its 32 streams. An endpoint that acknowledges,
    and one that is paused, are left alone."""
    silence = 1024
    tb = SendTb(dut, seed=51, base_timeout=30000, silence=silence)
    tb.watch_peer_ops = True
    await tb.start()
    s, t, u = await silence_setup(tb, 9, 4)
    sent = tb.cycle
    paused = stream_of(7, 12)
    tb.rnr(12, 3000)
    await tb.run(4)
    tb.send(tb.packet(paused, 1))
    await wait_closes(tb, 7)
    # the live endpoint keeps acknowledging, one packet at a time
    tb.send(tb.packet(u, 1))
    await tb.run(300)
    await ack_all(tb, [u])
    assert await tb.run_until(lambda: silent_records(tb), 2 * silence)
    fired = silent_records(tb)[0][0]
    # the count advances in steps of 256 cycles and is visited once per step
    assert sent + silence - 40 <= fired <= sent + silence + 2 * 256 + 40, (sent, fired)
    await tb.run(200)
    assert silent_records(tb) == [(fired, 9)], silent_records(tb)
    assert len(tb.silent_pulse_log) == 1 and abs(tb.silent_pulse_log[0] - fired) < 16, tb.silent_pulse_log
    ops = [(op, stream) for _, op, stream in tb.peer_op_log if op == OP_SILENT]
    assert ops == [(OP_SILENT, stream_of(c, 9)) for c in range(NUM_CORES)], ops
    # a second silent period is needed before the next record
    await tb.run(silence // 2)
    assert len(silent_records(tb)) == 1
    assert tb.pause.paused(tb.cycle, 12) or tb.cycle > tb.pause.end[12]
    assert all(peer_of(stream) == 9 for _, op, stream in tb.peer_op_log if op == OP_SILENT)


@cocotb.test()
async def silence_off_and_reset_by_acks(dut):
    """A timeout of 0 turns the count off, and acknowledgments that free slots restart it."""
    tb = SendTb(dut, seed=52, base_timeout=30000, silence=0)
    await tb.start()
    s, t, u = await silence_setup(tb, 9, 4)
    await tb.run(2000)
    assert not silent_records(tb) and not tb.silent_pulse_log
    tb.silence = 768
    await tb.reset()
    s = stream_of(3, 20)
    for step in range(8):
        tb.send(tb.packet(s, 1))
        await wait_closes(tb, step + 1)
        await tb.drain(400)
        await tb.run(300)
        tb.ack(s, step + 1)
    await tb.run(300)
    assert not silent_records(tb), silent_records(tb)
    assert not await tb.run_until(lambda: silent_records(tb), 3000)
    tb.check()



@cocotb.test()
async def silence_waits_for_pause(dut):
    """The count does not run while the endpoint is paused, however long the pause, and starts
    again from zero when the pause ends."""
    silence = 1024
    tb = SendTb(dut, seed=57, base_timeout=30000, silence=silence)
    await tb.start()
    s = stream_of(6, 22)
    for _ in range(2):
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 2)
    await tb.drain(300)
    tb.rnr(22, 3000)
    await tb.run(4)
    end = tb.pause.end[22]
    assert await tb.run_until(lambda: tb.cycle >= end, 3200)
    assert not silent_records(tb), silent_records(tb)
    assert await tb.run_until(lambda: silent_records(tb), 2 * silence)
    fired = silent_records(tb)[0][0]
    assert end + silence - 20 <= fired <= end + silence + 2 * 256 + 40, (end, fired)
    assert silent_records(tb) == [(fired, 22)]


@cocotb.test()
async def silence_fails_streams(dut):
    """The streams of a silent endpoint with packets outstanding fail as at the retry limit: their
    slots are freed, SKIP (stream, N) is asked for, STREAM_FAIL pulses once per stream, and later
    packets of those streams are dropped."""
    silence = 1024
    tb = SendTb(dut, seed=53, base_timeout=30000, silence=silence)
    await tb.start()
    s, t, u = await silence_setup(tb, 9, 4)
    await ack_all(tb, [u])
    assert await tb.run_until(lambda: silent_records(tb), 2 * silence)
    await tb.run(100)
    for stream in (s, t):
        tb.on_fail(stream)
    skips = sorted((k["stream"], k["seq"]) for _, k in tb.skip_log)
    assert skips == sorted([(s, 3), (t, 1)]), skips
    assert len(tb.fail_pulse_log) == 2, tb.fail_pulse_log
    assert not [r for _, r in tb.err_log if r["cause"] == ERR_RETRY_LIMIT]
    tb.send(tb.packet(s, 2))
    await tb.run(100)
    assert tb.drop_log, "a packet of a failed stream must be dropped"
    await tb.drain()
    assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.check()


@cocotb.test()
async def held_packet_at_u_leaves_at_ack(dut):
    """A held packet that an acknowledgment makes the packet at U leaves at once inside the pause,
    without waiting for the next RNR or the end of the pause, and the packets behind it stay held."""
    tb = SendTb(dut, seed=54, base_timeout=6000)
    await tb.start()
    s = stream_of(8, 13)
    tb.rnr(13, 3000, tick=5)
    await tb.run(60)
    for _ in range(3):
        tb.send(tb.packet(s, 1, tick=9))
    await wait_closes(tb, 3)
    await tb.drain(300)
    assert newq_seqs(tb, s) == [0], newq_seqs(tb, s)
    for seq in (1, 2):
        mark = tb.cycle
        tb.ack(s, seq)
        assert await tb.run_until(lambda: newq_seqs(tb, s, mark), 40), f"packet {seq} still held"
        assert newq_seqs(tb, s, mark) == [seq], newq_seqs(tb, s, mark)
        assert tb.cycle - mark <= 20, tb.cycle - mark
        await tb.drain(300)
        await tb.run(100)
        assert newq_seqs(tb, s, mark) == [seq], newq_seqs(tb, s, mark)
    assert tb.pause.paused(tb.cycle, 13)
    await ack_all(tb, [s])
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


def gate_fields(dut):
    gate = int(dut.close_gate_o.value)
    return dict(slots_low=gate & 1, below_mark=gate >> 1 & 1, paused=gate >> 2)


@cocotb.test()
async def close_gate_and_window_query(dut):
    """The age-close gate shows the paused endpoints and whether the new data ready to leave is
    below the low mark, and the window query answers a cycle later whether a stream's next close
    would stay inside its window."""
    tb = SendTb(dut, seed=55, base_timeout=30000, low_mark=12)
    await tb.start()
    s = stream_of(4, 3)
    t = stream_of(5, 3)
    dut.win_stream_i.value = s
    await tb.run(6)
    assert gate_fields(dut) == dict(slots_low=0, below_mark=1, paused=0), gate_fields(dut)
    assert int(dut.win_open_o.value) == 1

    # four packets of four flits wait for the scheduler
    tb.newq_ready = 0
    for _ in range(4):
        tb.send(tb.packet(s, 3))
    await wait_closes(tb, 4)
    await tb.run(8)
    assert gate_fields(dut)["below_mark"] == 0, gate_fields(dut)
    tb.newq_ready = 1
    await tb.drain(400)
    await tb.run(8)
    assert gate_fields(dut)["below_mark"] == 1, gate_fields(dut)

    # the window fills at 32 unacknowledged packets
    for _ in range(27):
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 31)
    await tb.drain(600)
    await tb.run(4)
    assert int(dut.win_open_o.value) == 1
    tb.send(tb.packet(s, 1))
    await wait_closes(tb, 32)
    await tb.run(6)
    assert int(dut.win_open_o.value) == 0
    dut.win_stream_i.value = t
    await tb.run(2)
    assert int(dut.win_open_o.value) == 1
    dut.win_stream_i.value = s
    tb.ack(s, 1)
    await tb.run(10)
    assert int(dut.win_open_o.value) == 1

    # a pause shows in the gate while it lasts
    tb.rnr(3, 300)
    await tb.run(8)
    assert gate_fields(dut)["paused"] == 1 << 3, gate_fields(dut)
    assert await tb.run_until(lambda: gate_fields(dut)["paused"] == 0, 400)
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def unpaused_rnr_marks_nothing(dut):
    """An RNR that raises the release tick but leaves its endpoint unpaused sends nothing again,
    so a later paused RNR that does not raise the tick sends only the packet at U again."""
    tb = SendTb(dut, seed=56, base_timeout=6000)
    await tb.start()
    s = stream_of(3, 17)
    for _ in range(3):
        tb.send(tb.packet(s, 1, tick=20))
    await wait_closes(tb, 3)
    await tb.drain(300)
    tb.rnr(17, 100, tick=20)
    await tb.run(4)
    assert await tb.run_until(lambda: tb.cycle > tb.pause.end[17] + 100, 400)
    await tb.drain(300)
    mark = tb.cycle
    tb.rnr(17, 0, tick=21)
    await tb.run(60)
    assert newq_after(tb, mark) == [], newq_after(tb, mark)
    mark = tb.cycle
    tb.rnr(17, 2000, tick=21)
    await tb.run(150)
    assert newq_after(tb, mark) == [(s, 0)], newq_after(tb, mark)
    await tb.drain()
    await ack_all(tb, [s])
    tb.check()


@cocotb.test()
async def silence_runs_while_pair_down(dut):
    """Packets held for a pair that stays down keep the count running, so the endpoint is found
    silent one timeout after its first held packet and its slots cannot be kept for good."""
    silence = 1024
    tb = SendTb(dut, seed=58, base_timeout=30000, silence=silence)
    tb.watch_peer_ops = True
    await tb.start()
    tb.set_pair(25, False)
    await tb.run(4)
    s = stream_of(9, 25)
    for _ in range(2):
        tb.send(tb.packet(s, 1))
    await wait_closes(tb, 2)
    held = tb.cycle
    await tb.run(100)
    assert newq_seqs(tb, s) == [], newq_seqs(tb, s)
    assert await tb.run_until(lambda: silent_records(tb), 2 * silence)
    fired = silent_records(tb)[0][0]
    assert held + silence - 40 <= fired <= held + silence + 2 * 256 + 40, (held, fired)
    await tb.run(100)
    ops = [stream for _, op, stream in tb.peer_op_log if op == OP_SILENT]
    assert ops == [stream_of(c, 25) for c in range(NUM_CORES)], ops


@cocotb.test()
async def restart_with_closes_in_flight(dut):
    """The pair goes down and its restart is taken while closes of its streams wait in the
    input queue and the context pipeline. Every packet of the old run is freed and none enters
    the new-data queue after the pair went down, and when the pair is up again every stream
    starts at sequence 0 and leaves in sequence order."""
    tb = SendTb(dut, seed=27)
    await tb.start()
    peer = 12
    streams = [stream_of(core, peer) for core in (0, 7, 31)]
    other = stream_of(3, 13)
    for s in streams:
        for _ in range(3):
            tb.send(tb.packet(s, nflits=2))
    await wait_closes(tb, 9)
    await tb.drain()

    # closes still to be taken when the pair goes down and the restart is requested
    for s in streams + [other]:
        for _ in range(2):
            tb.send(tb.packet(s, nflits=1))
    assert await tb.run_until(lambda: sum(1 for c in tb.close_log if c[1] == "close") >= 11, 200)
    tb.set_pair(peer, False)
    down = tb.cycle
    await tb.run(1)
    tb.restart(peer)
    assert await tb.run_until(lambda: len(tb.restart_done_log) == 1, 200)
    await tb.drain()
    late = [h for h in tb.history if h[1] == "newq" and peer_of(h[2]) == peer and h[0] > down + 3]
    assert not late, f"new data to a pair that is down: {late}"

    # new run
    for s in streams:
        tb.send(tb.packet(s, nflits=1))
    await tb.drain()
    up = tb.cycle
    tb.set_pair(peer, True)
    assert await tb.run_until(
        lambda: all(len(newq_seqs(tb, s, up)) == tb.model_seq(s) for s in streams), 300)
    for s in streams:
        assert newq_seqs(tb, s, up) == list(range(tb.model_seq(s))), (s, newq_seqs(tb, s, up))
    await ack_all(tb, streams + [other])
    tb.check()
    assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def stale_sack_bitmap(dut):
    """A SACK whose cumulative value lies before U still frees the slots its bitmap marks from U to
    N-1. A SACK at U or ahead of it takes its cumulative value as well, one beyond N is ignored."""
    tb = SendTb(dut, seed=31, base_timeout=60000)
    await tb.start()
    rng = tb.rng
    open_count = 20

    for index, start in enumerate((0, 80, 100, 180)):
        stream = stream_of(index + 2, 9)
        while tb.model_seq(stream) < start:
            for _ in range(20):
                tb.send(tb.packet(stream, 1))
            await settle(tb)
            tb.ack(stream, tb.model_seq(stream))
            await settle(tb)
        for _ in range(open_count):
            tb.send(tb.packet(stream, 1))
        await settle(tb)
        u = start
        n = (start + open_count) & SEQ_MASK
        live = {(u + i) & SEQ_MASK for i in range(open_count)}
        assert int(dut.free_slots_o.value) == NUM_SLOTS - len(live)

        def sack(a, bitmap):
            nonlocal u
            a &= SEQ_MASK
            tb.ack(stream, a, ACK_SACK, bitmap)
            a_off = (a - u) & SEQ_MASK
            marked = {(a + 1 + i) & SEQ_MASK for i in range(WINDOW) if bitmap >> i & 1}
            if 0 < a_off <= (n - u) & SEQ_MASK:
                marked |= {(u + i) & SEQ_MASK for i in range(a_off)}
                u = a
            elif a_off != 0 and a_off < 0x8000:
                marked = set()
            live.difference_update(marked)

        for back in (1, 3):
            sack(u - back, rng.getrandbits(WINDOW))
            await settle(tb)
            assert int(dut.free_slots_o.value) == NUM_SLOTS - len(live), (start, back)
        assert len(live) < open_count, start
        sack(u, rng.getrandbits(WINDOW))
        await settle(tb)
        assert int(dut.free_slots_o.value) == NUM_SLOTS - len(live), (start, 0)
        sack(u + 2, rng.getrandbits(WINDOW))
        await settle(tb)
        assert int(dut.free_slots_o.value) == NUM_SLOTS - len(live), (start, 2)
        sack(n + 1, (1 << WINDOW) - 1)
        await settle(tb)
        assert int(dut.free_slots_o.value) == NUM_SLOTS - len(live), (start, "beyond")

        tb.ack(stream, n)
        await settle(tb)
        assert int(dut.free_slots_o.value) == NUM_SLOTS
    tb.check()


async def backlog_bound_case(dut, seed, fill=None, close_lag=None):
    """One to three streams of one endpoint keep a packet open each, and nothing is acknowledged,
    so all but the first 32 packets of each stream park. No slot is taken once the closed packets
    reach the bound, so the backlog ends within the bound and the packets that were open when it
    was reached."""
    tb = SendTb(dut, seed=seed, base_timeout=60000)
    await tb.start()
    for count in (1, 2, 3):
        if count > 1:
            await tb.reset()
        streams = [stream_of(core, 5) for core in range(count)]
        if fill is not None:
            tb.fill = fill
            tb.close_lag = close_lag
        tb.max_open = count
        tb.track_backlog = True
        for i in range((WINDOW + 80) * count):
            tb.send(tb.packet(streams[i % count], 7))
        await tb.run(3000)
        tb.track_backlog = False
        worst = max(b for _, b in tb.backlog_at_take)
        dut._log.info(f"streams {count}: backlog {worst} at the last take, {tb.unsent_backlog()} at the end")
        assert worst < 540, (count, worst, tb.backlog_at_take[-4:])
        assert tb.want_slots > 0, count
        assert 540 <= tb.unsent_backlog() < 540 + 8 * count, (count, tb.unsent_backlog())
        tb.max_open = None
        for _ in range(40):
            for s in streams:
                u = tb.unacked.get(s, 0)
                a = u
                while a != tb.model_seq(s) and any(p.stream == s and p.seq == a and p.sent
                                                   for p in tb.packets.values()):
                    a = (a + 1) & SEQ_MASK
                if a != u:
                    tb.ack(s, a)
            await tb.run(300)
            if not tb.want_slots and not tb.opened and not tb.queued:
                break
        await ack_all(tb, streams)
        tb.check()
        assert tb.want_slots == 0
        assert int(dut.free_slots_o.value) == NUM_SLOTS


@cocotb.test()
async def backlog_bound_open_packets(dut):
    """Closes reach the close port in the cycle they are decided."""
    await backlog_bound_case(dut, seed=32)


@cocotb.test()
async def backlog_bound_close_stages(dut):
    """Each packet stays open for 13 cycles after its take and then spends 6 cycles in the
    assembler's close stages before it reaches the close port, as at the top level. A close
    counts from the cycle after it is queued there."""
    await backlog_bound_case(dut, seed=33, fill=13, close_lag=6)
