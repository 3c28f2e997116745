import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from send_tb import ACK_CUM, ACK_NAK, ACK_SACK, NUM_SLOTS, SEQ_MASK, WINDOW, SendTb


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
    assert all(c > cycle for c, _, _ in tb.seq_rsp_log)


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
    tb.seq_read(2)
    await settle(tb)
    assert tb.close_log[0][2].seq == 0
    assert [s for _, s, _ in tb.seq_rsp_log] == [1]
    tb.ack(2, 1)
    await settle(tb)
    assert int(dut.free_slots_o.value) == NUM_SLOTS
