import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rx_bench import (
    ACK_SACK, ADM_OK, ADM_ROOM, CORE_W, EP_W, ERR, NUM_CORES, PKT_NAK, PKT_RNR, PKT_RS_ACK,
    PKT_RS_REQ, PKT_SACK, PKT_SKIP_ACK, SEQ_MOD, SWEEP_SLACK, Bench,
    data_packet, make_event, rnr_packet, rs_packet, sack_packet, seq_add, skip_packet,
    tclose_packet,
)

LOCAL = 3
EPOCH = 2
PEERS = (5, 6)
SUBS = (5, 7)
EMIT = 200
CFG = dict(local_ep=LOCAL, epoch=EPOCH, peer_mask=(1 << 5) | (1 << 6),
           sub_mask=(1 << 5) | (1 << 7), ack_count=8, ack_age=128, nak_holdoff=300)


def data(peer, core, seq, count=1, emit=EMIT, epoch=EPOCH, ack=None, ahead=1):
    events = [make_event(emit + ahead + (i % 5), neuron=(seq * 16 + i) % 16384, core=core,
                         chip=peer % 16) for i in range(count)]
    return data_packet(dst=LOCAL, src=peer, core=core, seq=seq % SEQ_MOD, events=events,
                       epoch=epoch, emit_tick=emit, ack=ack)


def items(bench, peer, core, ptype):
    return [(cycle, item) for cycle, item in bench.ctrl_items
            if item["peer"] == peer and item["core"] == core and item["ptype"] == ptype]


def pb_word(dut, peer):
    word = int(dut.pb_ack_o.value) >> (22 * peer)
    return {"seq": word & 0xFFFF, "core": (word >> 16) & 0x1F, "valid": (word >> 21) & 1}


def newest(dut, peer):
    word = int(dut.tc_newest_o.value) >> (17 * peer)
    return (word >> 16) & 1, word & 0xFFFF


def context_word(dut, ctx):
    """The stored code word of a context, in the first column of the RAM's macro tiling."""
    macros = dut.u_ctx.u_read.u_ram.g_two_port.u_ram.g_macros
    block = [k for k in macros.g_row[0].g_column[0] if k._name.startswith("g_fake")][0]
    depth = len(block.u_macro.u_model.mem_q)
    column = macros.g_row[ctx // depth].g_column[0]
    return getattr(column, block._name).u_macro.u_model.mem_q[ctx % depth]


async def settle(bench, cycles=60):
    await bench.drain()
    await bench.run(cycles)


@cocotb.test()
async def rx_window_duplicates_epoch(dut):
    """Out-of-order, duplicate, wrong-epoch and outside-window packets; piggyback filtering."""
    bench = Bench(dut, random.Random(21), CFG)
    await bench.start()
    plan = [0, 2, 1, 1, 2, 5, 5, 40, 3, 4, 100, 65000, 6]
    acks = [(2, 10), (2, 10), (2, 11), (3, 11), (2, 11), (2, 11), (2, 12), (2, 12), None,
            (2, 12), (2, 13), (2, 13), (2, 13)]
    for seq, ack in zip(plan, acks):
        bench.send(data(5, 1, seq, count=1 + seq % 4, ack=ack))
    bench.send(data(5, 1, 7, epoch=EPOCH + 1, ack=(4, 1)))
    bench.send(data(6, 1, 0, count=14))
    await settle(bench)
    drops = bench.counts["drops"]
    assert drops.get(ERR["DUPLICATE"]) == 4, drops
    assert drops.get(ERR["OUT_WINDOW"]) == 2, drops
    assert drops.get(ERR["EPOCH"]) == 1, drops
    assert bench.ctx(5, 1).expected == 7
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 7}
    assert pb_word(dut, 6) == {"valid": 1, "core": 1, "seq": 1}
    assert pb_word(dut, 7)["valid"] == 0
    # every duplicate asks for a SACK at once
    assert items(bench, 5, 1, PKT_SACK), bench.ctrl_items
    dut._log.info("cycles from a data packet's last flit to its admission request: %d",
                  bench.adm_latency[0])


@cocotb.test()
async def rx_sack_coalescing(dut):
    """A SACK every ack_count accepted packets, or ack_age cycles after the oldest."""
    bench = Bench(dut, random.Random(22), CFG)
    await bench.start()

    # eight packets in a burst: one SACK, after the eighth
    for seq in range(8):
        bench.send(data(5, 2, seq))
    await settle(bench, 20)
    sacks = items(bench, 5, 2, PKT_SACK)
    assert len(sacks) == 1, sacks
    assert sacks[0][1]["seq"] == 8 and sacks[0][1]["bitmap"] == 0
    assert sacks[0][0] > bench.accept_cycles[7]
    assert sacks[0][0] - bench.accept_cycles[7] < 20

    # three packets: the age rule sends the SACK
    start = len(bench.accept_cycles)
    for seq in range(8, 11):
        bench.send(data(5, 2, seq))
    await bench.drain()
    first = bench.accept_cycles[start]
    await bench.run(200)
    sacks = items(bench, 5, 2, PKT_SACK)
    assert len(sacks) == 2, sacks
    age = sacks[1][0] - first
    assert sacks[1][1]["seq"] == 11
    assert 64 <= age <= 128 + 20, age

    # forty more in order: five by count
    for seq in range(11, 51):
        bench.send(data(5, 2, seq, count=2))
    await bench.drain()
    await bench.run(200)
    sacks = items(bench, 5, 2, PKT_SACK)
    assert 4 + 2 <= len(sacks) <= 6 + 2, [s[1]["seq"] for s in sacks]
    assert sacks[-1][1]["seq"] == 51
    dut._log.info("sack sequences %s", [s[1]["seq"] for s in sacks])


@cocotb.test()
async def rx_nak_once_per_gap(dut):
    """A gap is NAKed once until the holdoff has passed; a new expected sequence is a new gap."""
    bench = Bench(dut, random.Random(23), CFG)
    await bench.start()
    bench.send(data(6, 3, 0))
    bench.send(data(6, 3, 2))
    await settle(bench, 20)
    naks = items(bench, 6, 3, PKT_NAK)
    assert [(n["seq"], n["bitmap"]) for _, n in naks] == [(1, 0)], naks

    # the holdoff has not passed yet
    bench.send(data(6, 3, 4))
    bench.send(data(6, 3, 5))
    await settle(bench, 20)
    assert len(items(bench, 6, 3, PKT_NAK)) == 1
    await bench.run(320)
    bench.send(data(6, 3, 7))
    await settle(bench, 20)
    naks = items(bench, 6, 3, PKT_NAK)
    assert [(n["seq"], n["bitmap"]) for _, n in naks] == [(1, 0), (1, 0b10010)], naks

    # filling the first hole moves E, and the next gap is new
    bench.send(data(6, 3, 1))
    bench.send(data(6, 3, 9))
    await settle(bench, 20)
    naks = items(bench, 6, 3, PKT_NAK)
    assert [(n["seq"], n["bitmap"]) for _, n in naks][2:] == [(3, 0b10100)], naks

    # a NAK from a peer goes to the send contexts
    for index in range(4):
        bench.send(sack_packet(LOCAL, 5, 4, 100 + index, bitmap=0x5, nak=True, epoch=EPOCH,
                               tc_ack=9 + index))
        await settle(bench, 10)
    assert bench.nak_latency and len(set(bench.nak_latency)) == 1, bench.nak_latency
    assert bench.tc_acked[-4:] == [(5, 9), (5, 10), (5, 11), (5, 12)], bench.tc_acked
    dut._log.info("cycles from a NAK's last flit to ack_o: %d", bench.nak_latency[0])


async def wait_closed(bench, tick, cycles=40):
    for _ in range(cycles):
        await bench.step()
        if bench.closed_log[-1] == (1, tick):
            return True
    return False


async def never_closed(bench, tick, cycles=40):
    for _ in range(cycles):
        await bench.step()
        assert bench.closed_log[-1] != (1, tick), f"tick {tick} closed early"


def rnr_items(bench, peer):
    return [cycle for cycle, item in bench.ctrl_items
            if item["ptype"] == PKT_RNR and item["peer"] == peer]


@cocotb.test()
async def rx_receiver_not_ready(dut):
    """RNR after a refusal and while rob_low_i is high, at most once per pause per peer."""
    pause = 200
    bench = Bench(dut, random.Random(71), dict(CFG, rnr_pause=pause))
    await bench.start()

    # a refusal, then two more within the pause
    bench.refuse_next.append(ADM_ROOM)
    bench.send(data(5, 0, 0))
    await bench.drain()
    assert len(rnr_items(bench, 5)) == 1
    for _ in range(2):
        bench.refuse_next.append(ADM_ROOM)
        bench.send(data(5, 0, 0))
    await bench.drain()
    first, second = rnr_items(bench, 5)
    assert pause <= second - first <= pause + SWEEP_SLACK + 16, (first, second)
    await settle(bench, pause)
    assert len(rnr_items(bench, 5)) == 2

    # accepted packets while the buffer is low
    bench.rob_low = True
    for seq in range(4):
        bench.send(data(6, 1, seq))
    await bench.drain()
    bench.rob_low = False
    await settle(bench, pause)
    first, second = rnr_items(bench, 6)
    assert pause <= second - first <= pause + SWEEP_SLACK + 16, (first, second)

    # no cause, no RNR
    bench.send(data(6, 1, 4))
    bench.send(data(5, 0, 0, count=2))
    await settle(bench, pause + SWEEP_SLACK)
    assert len(rnr_items(bench, 5)) == 2 and len(rnr_items(bench, 6)) == 2


@cocotb.test()
async def rx_tick_close_every_core(dut):
    """A tick-close listing every core: each core's requirement lands in its own context."""
    bench = Bench(dut, random.Random(27), CFG)
    await bench.start()
    bench.rel_tick = 1
    need = {core: 1 + core % 3 for core in range(NUM_CORES)}
    bench.send(tclose_packet(LOCAL, 5, 0, need))
    bench.send(tclose_packet(LOCAL, 6, 0, {}))
    last = NUM_CORES - 1
    for core in range(NUM_CORES):
        for seq in range(need[core] - (1 if core == last else 0)):
            bench.send(data(5, core, seq, emit=0))
    await never_closed(bench, 0, 40)
    await bench.drain()
    await never_closed(bench, 0, 40)
    bench.send(data(5, last, need[last] - 1, emit=0))
    assert await wait_closed(bench, 0, 60)
    assert newest(dut, 5) == (1, 0)


@cocotb.test()
async def rx_tick_close(dut):
    """Closure per peer, reordered and lost tick-closes, and the refused-head rule."""
    bench = Bench(dut, random.Random(24), CFG)
    await bench.start()
    bench.rel_tick = 1
    await never_closed(bench, 0, 20)

    # one peer alone does not close the tick
    bench.send(tclose_packet(LOCAL, 5, 0, {}))
    await never_closed(bench, 0, 30)
    assert newest(dut, 5) == (1, 0)
    assert int(dut.tc_ack_due_o.value) >> 5 & 1
    dut.tc_ack_clear_i.value = 1 << 5
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.tc_ack_clear_i.value = 0
    assert not int(dut.tc_ack_due_o.value) >> 5 & 1

    # the second peer needs two packets of core 1 first
    bench.send(tclose_packet(LOCAL, 6, 0, {1: 2}))
    await never_closed(bench, 0, 40)
    bench.send(data(6, 1, 0, emit=0))
    bench.send(data(6, 1, 1, emit=0))
    assert await wait_closed(bench, 0)

    # an old tick-close after a newer one changes nothing
    bench.send(tclose_packet(LOCAL, 5, 2, {0: 3}))
    bench.send(tclose_packet(LOCAL, 5, 1, {0: 1}))
    bench.send(tclose_packet(LOCAL, 6, 2, {}))
    bench.rel_tick = 2
    await never_closed(bench, 1, 40)
    assert newest(dut, 5) == (1, 2)
    bench.send(data(5, 0, 0, emit=1))
    bench.send(data(5, 0, 1, emit=1))
    await never_closed(bench, 1, 60)
    bench.send(data(5, 0, 2, emit=1))
    assert await wait_closed(bench, 1)

    # tick-close 3 is lost, 4 lists the change since the acknowledged one
    bench.send(tclose_packet(LOCAL, 5, 4, {0: 6}))
    bench.send(tclose_packet(LOCAL, 6, 4, {1: 5}))
    bench.rel_tick = 4
    for seq in (3, 4, 5):
        bench.send(data(5, 0, seq, emit=2))
    await never_closed(bench, 3, 60)

    # the head packet is refused and lies beyond the tick, so the peer has closed it
    bench.refuse_next.append(ADM_ROOM)
    bench.send(data(6, 1, 2, emit=5))
    assert await wait_closed(bench, 3)
    bench.send(tclose_packet(LOCAL, 5, 5, {}))
    bench.send(tclose_packet(LOCAL, 6, 5, {}))
    bench.rel_tick = 5
    assert await wait_closed(bench, 4, 60)

    # at the refused packet's own tick the rule no longer applies
    bench.rel_tick = 6
    await never_closed(bench, 5, 60)
    bench.send(data(6, 1, 2, emit=5))
    await never_closed(bench, 5, 40)
    bench.send(data(6, 1, 3, emit=5))
    bench.send(data(6, 1, 4, emit=5))
    assert await wait_closed(bench, 5, 60)
    await bench.drain()

    # with no configured peer every tick is closed at once
    bench.cfg["peer_mask"] = 0
    bench.drive_cfg()
    bench.rel_tick = 9
    assert await wait_closed(bench, 8, 10)


async def fast_forward(bench, peer, core, count):
    """In-order one-event packets at link rate, with every handshake ready."""
    dut = bench.dut
    flits = []
    for seq in range(count):
        pkt = data(peer, core, seq)
        flits.append((pkt.flits[0], 0))
        flits.append((pkt.flits[1], 1))
    dut.ev_ready_i.value = 3
    dut.ack_ready_i.value = 1
    dut.ctrl_ready_i.value = 1
    dut.adm_ready_i.value = 1
    dut.adm_rsp_i.value = ADM_OK
    credits = bench.credits[0] + bench.new_credits[0]
    control_credits = 0
    pending = 0
    index = 0
    answered = 0
    while answered < count:
        both = int(dut.link_rx_credit_o.value)
        credit = both & 1
        control_credits += both >> 1
        if index < len(flits) and credits:
            flit, last = flits[index]
            dut.link_rx_valid_i.value = 1
            dut.link_rx_vc_i.value = 0
            dut.link_rx_last_i.value = last
            dut.link_rx_flit_i.value = flit
            credits -= 1
            index += 1
        else:
            dut.link_rx_valid_i.value = 0
        credits += credit
        dut.adm_rsp_valid_i.value = pending
        answered += pending
        pending = int(dut.adm_valid_o.value)
        assert not int(dut.rx_drop_valid_o.value)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
    dut.link_rx_valid_i.value = 0
    dut.adm_rsp_valid_i.value = 0
    for _ in range(30):
        both = int(dut.link_rx_credit_o.value)
        credits += both & 1
        control_credits += both >> 1
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
    assert not int(dut.ev_valid_o.value)
    bench.credits[0], bench.new_credits[0] = credits, 0
    bench.credits[1] += bench.new_credits[1] + control_credits
    bench.new_credits[1] = 0
    ctx = bench.ctx(peer, core)
    ctx.expected = count % SEQ_MOD
    ctx.states = {ctx.key()}


@cocotb.test()
async def rx_sequence_wrap(dut):
    """Duplicates and out-of-order packets across the wrap at 65,535, with a gap across it."""
    bench = Bench(dut, random.Random(25), CFG)
    await bench.start()
    await fast_forward(bench, 5, 2, 65530)
    assert pb_word(dut, 5) == {"valid": 1, "core": 2, "seq": 65530}
    plan = [65531, 65533, 0, 65530, 65529, 65532, 1, 65535, 0, 65534, 3, 2, 65535, 20000, 4]
    for seq in plan:
        bench.send(data(5, 2, seq, count=2))
    await settle(bench, 300)
    assert bench.ctx(5, 2).expected == 5
    drops = bench.counts["drops"]
    assert drops.get(ERR["DUPLICATE"]) == 3, drops
    assert drops.get(ERR["OUT_WINDOW"]) == 1, drops
    # the first gap reaches across the wrap; its contents are checked against the model
    naks = items(bench, 5, 2, PKT_NAK)
    assert naks and 65530 <= naks[0][1]["seq"] <= 65535, naks
    assert naks[0][1]["seq"] + 1 + naks[0][1]["bitmap"].bit_length() > 65535, naks
    assert pb_word(dut, 5) == {"valid": 1, "core": 2, "seq": 5}


class Sender:
    """A peer's send stream as far as the receiver can tell: new packets, resends of
    anything not yet accepted, and stale copies."""

    def __init__(self, bench, rng, peer, core):
        self.bench = bench
        self.rng = rng
        self.peer = peer
        self.core = core
        self.next_seq = 0
        self.emit = 1

    def offer(self):
        ctx = self.bench.ctx(self.peer, self.core)
        rng = self.rng
        choice = rng.random()
        if choice < 0.55 and (self.next_seq - ctx.expected) % SEQ_MOD < 28:
            seq = self.next_seq
            self.next_seq = seq_add(seq, 1)
            if rng.random() < 0.2:
                self.emit += 1
        elif choice < 0.85:
            # resend the oldest missing one or a random one in flight
            span = (self.next_seq - ctx.expected) % SEQ_MOD
            if span == 0:
                return None
            seq = seq_add(ctx.expected, rng.randrange(span) if rng.random() < 0.5 else 0)
        else:
            seq = (ctx.expected - 1 - rng.randrange(40)) % SEQ_MOD
        ack = (rng.randrange(8), rng.randrange(4)) if rng.random() < 0.7 else None
        return data(self.peer, self.core, seq, count=rng.randrange(1, 15),
                    emit=self.emit, ack=ack, ahead=rng.randrange(1, 50))


async def random_traffic(bench, rng, cycles):
    senders = [Sender(bench, rng, peer, core) for peer in PEERS for core in (0, 3, 7)]
    for _ in range(cycles):
        if len(bench.queues[0]) < 3:
            pkt = rng.choice(senders).offer()
            if pkt is not None:
                bench.send(pkt)
        if len(bench.queues[1]) < 2 and rng.random() < 0.05:
            peer = rng.choice(SUBS)
            bench.send(sack_packet(LOCAL, peer, rng.randrange(8), rng.randrange(SEQ_MOD),
                                   bitmap=rng.getrandbits(32), nak=rng.random() < 0.3,
                                   epoch=EPOCH, tc_ack=rng.randrange(100)))
        if len(bench.queues[1]) < 2 and rng.random() < 0.01:
            peer = rng.choice(PEERS)
            seqs = {core: rng.randrange(4) for core in range(8) if rng.random() < 0.5}
            bench.send(tclose_packet(LOCAL, peer, rng.randrange(1, 50), seqs, epoch=EPOCH))
        await bench.step()
    return senders


@cocotb.test()
async def rx_random_with_reset(dut):
    """Random traffic and backpressure, a reset in mid-traffic, then traffic at once."""
    rng = random.Random(26)
    bench = Bench(dut, rng, dict(CFG, ack_count=4, ack_age=64, nak_holdoff=100))
    await bench.start()
    bench.ev_ready_rate = 0.6
    bench.adm_ready_rate = 0.7
    bench.ack_ready_rate = 0.6
    bench.ctrl_ready_rate = 0.5
    bench.refuse_rate = 0.1
    bench.idle_rate = 0.1
    await random_traffic(bench, rng, 3000)
    accepted = bench.counts["accepted"]
    events = bench.counts["events"]
    assert accepted > 200 and events > 1000, bench.counts
    assert bench.counts["drops"].get(ERR["DUPLICATE"], 0) > 20
    assert bench.counts["drops"].get(ERR["ROB_FULL"], 0) > 10

    # reset with traffic in flight, then a flit in the first cycle a credit allows
    await bench.reset()
    bench.send(data(5, 0, 0, count=3))
    bench.send(data(5, 0, 1, count=3))
    bench.send(sack_packet(LOCAL, 5, 1, 9, epoch=EPOCH))
    await bench.drain()
    assert bench.flit_cycles[0] == bench.credit_cycles[0] + 1, \
        (bench.flit_cycles[:3], bench.credit_cycles[:3])
    assert bench.counts["accepted"] == 2
    assert pb_word(dut, 5) == {"valid": 1, "core": 0, "seq": 2}
    assert pb_word(dut, 6)["valid"] == 0
    assert newest(dut, 5)[0] == 0
    await random_traffic(bench, rng, 1500)
    await bench.drain()
    assert bench.credits_home()
    dut._log.info("before reset: %d accepted, %d events; after: %s", accepted, events,
                  bench.counts)


class TrackerCases:
    """Counts the tracker's same-peer cases of the two-stage keep decision."""

    def __init__(self, dut):
        self.tracker = dut.u_tracker
        self.counts = {"back_to_back": 0, "after_last_row": 0}

    async def steps(self, bench, cycles):
        for _ in range(cycles):
            await bench.step()
            tracker = self.tracker
            if int(tracker.check_valid_q.value):
                self.counts["back_to_back"] += int(tracker.fwd_check_q.value)
                self.counts["after_last_row"] += int(tracker.fwd_row_q.value)

    async def burst(self, bench, packets, cycles=80):
        """Queue the packets behind two held acknowledgments, so they leave the drain together."""
        bench.ack_ready_rate = 0.0
        bench.send(sack_packet(LOCAL, 5, 2, 40, epoch=EPOCH))
        bench.send(sack_packet(LOCAL, 5, 2, 41, epoch=EPOCH))
        for packet in packets:
            bench.send(packet)
        await self.steps(bench, 30)
        bench.ack_ready_rate = 1.0
        await self.steps(bench, cycles)


@cocotb.test()
async def rx_tick_close_back_to_back(dut):
    """Tick-closes of one peer in consecutive cycles: only a newer one replaces the record."""
    bench = Bench(dut, random.Random(29), CFG)
    await bench.start()
    cases = TrackerCases(dut)
    bench.rel_tick = 1

    # an older header right behind a newer one, then a repeat of the same tick
    await cases.burst(bench, [tclose_packet(LOCAL, 5, 1, {}), tclose_packet(LOCAL, 5, 0, {0: 4}),
                              tclose_packet(LOCAL, 5, 1, {0: 4}), tclose_packet(LOCAL, 6, 1, {})])
    assert cases.counts["back_to_back"] >= 1, cases.counts
    assert newest(dut, 5) == (1, 1) and newest(dut, 6) == (1, 1)
    bench.rel_tick = 2
    assert await wait_closed(bench, 1, 60)

    # an older header right behind the last row of a newer record
    bench.rel_tick = 4
    await cases.burst(bench, [tclose_packet(LOCAL, 5, 3, {0: 2}),
                              tclose_packet(LOCAL, 5, 2, {0: 9}), tclose_packet(LOCAL, 6, 3, {})])
    assert cases.counts["after_last_row"] >= 1, cases.counts
    assert newest(dut, 5) == (1, 3)
    bench.send(data(5, 0, 0, emit=2))
    await never_closed(bench, 3, 60)
    bench.send(data(5, 0, 1, emit=2))
    assert await wait_closed(bench, 3, 60)

    # newer headers right behind a header and behind a last row replace the record
    back_to_back = cases.counts["back_to_back"]
    after_last_row = cases.counts["after_last_row"]
    bench.rel_tick = 7
    await cases.burst(bench, [tclose_packet(LOCAL, 5, 4, {}), tclose_packet(LOCAL, 5, 5, {0: 2}),
                              tclose_packet(LOCAL, 5, 6, {}), tclose_packet(LOCAL, 6, 6, {})])
    assert cases.counts["back_to_back"] > back_to_back, cases.counts
    assert cases.counts["after_last_row"] > after_last_row, cases.counts
    assert newest(dut, 5) == (1, 6)
    assert await wait_closed(bench, 6, 60)

    await settle(bench, 20)


def ack_due(dut, peer):
    return int(dut.tc_ack_due_o.value) >> peer & 1


async def clear_ack_due(dut, peer):
    dut.tc_ack_clear_i.value = 1 << peer
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.tc_ack_clear_i.value = 0
    assert not ack_due(dut, peer)


@cocotb.test()
async def rx_tick_close_waits(dut):
    """A tick-close waits while the one applied covers the judged tick, so a packet of a later
    tick that is missing holds back only its own tick."""
    bench = Bench(dut, random.Random(31), CFG)
    await bench.start()
    bench.rel_tick = 1
    bench.send(tclose_packet(LOCAL, 5, 0, {0: 1}))
    bench.send(tclose_packet(LOCAL, 6, 0, {}))
    await never_closed(bench, 0, 40)
    assert newest(dut, 5) == (1, 0)

    # the tick-close for 1 arrives before bin 1 is released and lists a missing packet of tick 1
    bench.send(tclose_packet(LOCAL, 5, 1, {0: 2}))
    await never_closed(bench, 0, 40)
    assert newest(dut, 5) == (1, 0)
    assert ack_due(dut, 5)
    await clear_ack_due(dut, 5)
    bench.send(data(5, 0, 0, emit=0))
    assert await wait_closed(bench, 0, 60)
    assert newest(dut, 5) == (1, 0)

    # the release applies it, and its acknowledgment is due without another header
    bench.rel_tick = 2
    await settle(bench, 30)
    assert newest(dut, 5) == (1, 1)
    assert ack_due(dut, 5)
    bench.send(tclose_packet(LOCAL, 6, 1, {}))
    await never_closed(bench, 1, 40)
    bench.send(data(5, 0, 1, emit=1))
    assert await wait_closed(bench, 1, 60)

    # with the applied one behind the judged tick a newer tick-close is applied at once
    bench.rel_tick = 3
    bench.send(tclose_packet(LOCAL, 5, 2, {0: 3}))
    bench.send(tclose_packet(LOCAL, 6, 2, {}))
    await never_closed(bench, 2, 40)
    assert newest(dut, 5) == (1, 2) and newest(dut, 6) == (1, 2)

    # a second waiting tick-close replaces the first, which the judged tick never needs
    bench.send(tclose_packet(LOCAL, 5, 3, {0: 4}))
    bench.send(tclose_packet(LOCAL, 5, 4, {0: 5}))
    bench.send(tclose_packet(LOCAL, 6, 4, {}))
    await never_closed(bench, 2, 40)
    assert newest(dut, 5) == (1, 2) and newest(dut, 6) == (1, 2)
    bench.send(data(5, 0, 2, emit=2))
    assert await wait_closed(bench, 2, 60)
    bench.rel_tick = 4
    await never_closed(bench, 3, 40)
    assert newest(dut, 5) == (1, 4) and newest(dut, 6) == (1, 4)
    bench.send(data(5, 0, 3, emit=3))
    await never_closed(bench, 3, 40)
    bench.send(data(5, 0, 4, emit=4))
    assert await wait_closed(bench, 3, 60)
    bench.rel_tick = 5
    assert await wait_closed(bench, 4, 60)
    await settle(bench, 20)


@cocotb.test()
async def rx_tick_close_while_down(dut):
    """A tick-close that matches the pair epoch while the pair is down is acknowledged but not
    applied, so the old run's sequences it lists hold nothing once the pair comes up without
    a restart on this side."""
    bench = Bench(dut, random.Random(35), CFG)
    await bench.start()
    bench.pair[5] = (0, EPOCH)
    bench.rel_tick = 1
    bench.send(tclose_packet(LOCAL, 5, 0, {0: 40, 1: 17}))
    bench.send(tclose_packet(LOCAL, 6, 0, {}))
    await never_closed(bench, 0, 60)
    assert newest(dut, 5)[0] == 0, newest(dut, 5)
    assert ack_due(dut, 5)
    await clear_ack_due(dut, 5)

    # the handshake brings the pair up, and the peer's new run starts at sequence 0
    bench.pair[5] = (1, EPOCH)
    bench.send(tclose_packet(LOCAL, 5, 1, {0: 1}))
    await never_closed(bench, 0, 40)
    assert newest(dut, 5) == (1, 1), newest(dut, 5)
    bench.send(data(5, 0, 0, emit=0))
    assert await wait_closed(bench, 0, 60)
    await settle(bench, 20)


def tracker_of(dut):
    """The tick tracker below the unit, found by its own ports."""
    for child in dut:
        if hasattr(child, "peer_failed_o") and hasattr(child, "tc_hdr_valid_i"):
            return child
    raise AssertionError("no instance with the tick tracker's ports below thr_rx")


@cocotb.test()
async def rx_peer_fail_held_stream(dut):
    """A peer with a current tick-close fails while the events of an accepted packet wait in the
    streamer. It stays failed until its tick is closed, the close comes with the error flag as
    soon as the events are handed over, and the tick times out once."""
    timeout = 300
    count = 6
    bench = Bench(dut, random.Random(43), dict(CFG, tick_timeout=timeout))
    bench.allow_peer_fail = True
    await bench.start()
    tracker = tracker_of(dut)
    flags = {}

    def failed():
        return int(tracker.peer_failed_o.value) >> 6 & 1

    async def run_until(cycles, done):
        for _ in range(cycles):
            await bench.step()
            flags[bench.cycle] = failed()
            if done():
                return True
        return False

    def closed(tick):
        return lambda: bench.closed_log[-1] == (1, tick)

    bench.rel_tick = bench.cur_tick = 1
    bench.send(tclose_packet(LOCAL, 5, 0, {}))
    bench.send(tclose_packet(LOCAL, 6, 0, {}))
    assert await wait_closed(bench, 0, 60)
    assert not bench.closed_error_log[-1]

    # tick 1: peer 5 closes it with a packet whose events stay in the streamer. Peer 6 is a
    # tick ahead, and its tick-close for 2, applied at once, lists a packet that never comes.
    bench.ev_ready_rate = 0.0
    bench.rel_tick = bench.cur_tick = 2
    start = bench.cycle
    bench.send(tclose_packet(LOCAL, 5, 1, {0: 1}))
    bench.send(data(5, 0, 0, count=count, emit=1))
    bench.send(tclose_packet(LOCAL, 6, 2, {1: 1}))
    await run_until(40, lambda: False)
    assert newest(dut, 5) == (1, 1) and newest(dut, 6) == (1, 2)
    assert bench.counts["accepted"] == 1 and bench.counts["events"] == 0, bench.counts
    assert await run_until(timeout + 40, lambda: bench.peer_fails), \
        f"peer 6 not failed {timeout + 40} cycles after tick 2 began"
    first = bench.peer_fails[0]
    assert timeout <= first - start <= timeout + 20, (start, first)

    # the stream is held over two and a half timeouts, then let go. The events leave two per
    # cycle, the count of packets to hand over drops with the last of them, and closed_o is
    # registered from the count of the cycle before.
    await run_until(2 * timeout + timeout // 2, closed(1))
    bench.ev_ready_rate = 1.0
    let_go = bench.cycle
    bound = (count + 1) // 2 + 2
    await run_until(2 * timeout, closed(1))
    closes = [cycle for cycle, entry in enumerate(bench.closed_log) if entry == (1, 1)]
    close = closes[0] if closes else None
    problems = []
    if close is None:
        problems.append(f"tick 1 not closed within {2 * timeout} cycles of the stream's release")
    elif close < let_go:
        problems.append(f"tick 1 closed in cycle {close}, before its events were handed over")
    elif close - let_go > bound:
        problems.append(f"tick 1 closed {close - let_go} cycles after the stream was let go, "
                        f"bound {bound}")
    if close is not None and not bench.closed_error_log[close]:
        problems.append("tick 1 closed without the error flag")
    end = close if close is not None else bench.cycle
    cleared = [cycle for cycle in range(first, end + 1) if not flags.get(cycle)]
    if cleared:
        problems.append(f"peer 6 not failed in {len(cleared)} cycles from its failure in cycle "
                        f"{first} to the close, first {cleared[:4]}")
    if len(bench.peer_fails) != 1:
        problems.append(f"failure pulses in cycles {bench.peer_fails}, expected one")
    records = [(rec["id"], rec["tick"]) for _, rec in bench.peer_timeouts]
    if records != [(6, 1)]:
        problems.append(f"timeout records {records}, expected one for peer 6 at tick 1")
    dut._log.info("tick 2 began in cycle %d, failures in %s, stream let go in %d, tick 1 closed "
                  "in %s", start, bench.peer_fails, let_go, close)
    assert not problems, "; ".join(problems)

    # with bin 2 released, the applied tick-close for 2 is after the failed tick and current,
    # so peer 6 rejoins and tick 2 waits for its missing packet
    bench.rel_tick = bench.cur_tick = 3
    assert await run_until(20, lambda: not failed()), "peer 6 still failed with tick 2 judged"
    bench.send(tclose_packet(LOCAL, 5, 2, {}))
    assert await run_until(60, lambda: newest(dut, 5) == (1, 2))
    await never_closed(bench, 2, 60)
    bench.send(data(6, 1, 0, emit=1))
    bench.send(data(6, 2, 0, emit=2))
    assert await wait_closed(bench, 2, 60)
    assert not bench.closed_error_log[-1]
    await settle(bench, 20)
    assert not bench.failed_accepts, bench.failed_accepts
    assert bench.peer_fails == [first] and len(bench.peer_timeouts) == 1


@cocotb.test()
async def rx_context_ecc(dut):
    """A single-bit error in a context is corrected. A double one is logged with the context,
    which is lost until the next SKIP of its stream."""
    bench = Bench(dut, random.Random(28), CFG)
    bench.cur_tick = 77
    await bench.start()
    ctx = 5 * NUM_CORES + 1
    bench.send(data(5, 1, 0))
    await settle(bench, 10)
    cell = context_word(dut, ctx)
    cell.value = int(cell.value) ^ (1 << 3)
    bench.send(data(5, 1, 1))
    await settle(bench, 10)
    assert bench.counts["ecc_cor"] == 1 and bench.counts["ecc_unc"] == 0, bench.counts
    assert bench.ctx(5, 1).expected == 2

    # double error: the word is replaced by a lost context and every unreleased bin is flagged
    bench.allow_ctx_errors = True
    cell = context_word(dut, ctx)
    cell.value = int(cell.value) ^ (1 << 3) ^ (1 << 5)
    bench.ctx(5, 1).lost = True
    bench.send(data(5, 1, 2))
    await settle(bench, 10)
    assert bench.counts["ecc_unc"] == 1, bench.counts
    assert bench.ctx_errors == [{"cause": ERR["CTX_ECC"], "id": ctx, "tick": 77}]
    assert bench.skip_flags == 1
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 1, bench.counts

    # every data packet is dropped, no SACK is built, and no tick waits before a requirement
    for seq in (0, 2, 3, 40):
        bench.send(data(5, 1, seq, ack=None))
    await settle(bench, 300)
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 5, bench.counts
    assert not items(bench, 5, 1, PKT_SACK) or all(
        cycle < bench.cycle - 300 for cycle, _ in items(bench, 5, 1, PKT_SACK))
    bench.rel_tick = 2
    bench.send(tclose_packet(LOCAL, 5, 1, {}))
    bench.send(tclose_packet(LOCAL, 6, 1, {}))
    assert await wait_closed(bench, 1, 60)

    # once a tick-close sets the requirement again, the lost context holds every tick
    bench.send(tclose_packet(LOCAL, 5, 2, {1: 1}))
    bench.send(tclose_packet(LOCAL, 6, 2, {}))
    bench.rel_tick = 3
    await never_closed(bench, 2, 80)

    # any SKIP ends the lost state, even one behind the old E
    bench.send(skip_packet(LOCAL, 5, 1, 1))
    assert await wait_closed(bench, 2, 60)
    await settle(bench, 10)
    assert bench.skip_flags == 2 and bench.skip_rcvd == 1
    bench.send(data(5, 1, 1))
    bench.send(data(5, 1, 0))
    await settle(bench, 10)
    assert bench.ctx(5, 1).expected == 2
    assert bench.counts["drops"].get(ERR["DUPLICATE"]) == 1, bench.counts
    assert bench.counts["ecc_unc"] == 1 and len(bench.ctx_errors) == 1


@cocotb.test()
async def rx_context_ecc_injection(dut):
    """ECC_INJECT on the context RAM flips one or two bits of the next write, once per arming."""
    mem_rx_ctx = 6
    # A word written with the flip is read back corrected only if no operation of the same
    # context follows the write at once, because that one takes the word by forwarding and
    # writes it clean. With ACK_AGE 0 each packet's SACK is built a few cycles after it, never
    # next to it, so every flipped word is read.
    bench = Bench(dut, random.Random(29), dict(CFG, ack_age=0))
    bench.cur_tick = 90
    await bench.start()
    ctx = 5 * NUM_CORES + 2

    # another memory's id leaves the contexts alone
    bench.arm_injection(7)
    bench.send(data(5, 2, 0))
    await settle(bench, 20)
    assert not bench.inject_done
    bench.inject = 0

    bench.arm_injection(mem_rx_ctx)
    bench.send(data(5, 2, 1))
    await settle(bench, 20)
    assert len(bench.inject_done) == 1
    bench.send(data(5, 2, 2))
    await settle(bench, 20)
    assert bench.counts["ecc_cor"] == 1 and bench.counts["ecc_unc"] == 0, bench.counts
    assert bench.ctx(5, 2).expected == 3

    bench.allow_ctx_errors = True
    bench.arm_injection(mem_rx_ctx, two_bits=True)
    bench.send(data(5, 2, 3))
    await settle(bench, 20)
    assert len(bench.inject_done) == 2
    bench.ctx(5, 2).lost = True
    bench.send(data(5, 2, 4))
    await settle(bench, 20)
    assert bench.counts["ecc_unc"] == 1, bench.counts
    assert bench.ctx_errors == [{"cause": ERR["CTX_ECC"], "id": ctx, "tick": 90}]
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 1, bench.counts
    bench.send(skip_packet(LOCAL, 5, 2, 9))
    bench.send(data(5, 2, 9))
    await settle(bench, 20)
    assert bench.ctx(5, 2).expected == 10 and bench.counts["ecc_unc"] == 1
    assert len(bench.inject_done) == 2


@cocotb.test()
async def rx_control_epoch_and_peer_requests(dut):
    """Stale control packets are dropped as epoch errors when taken, RNR and resync messages go
    out, SKIP_ACK reaches the send side, and data from a peer that is not up is dropped."""
    bench = Bench(dut, random.Random(31), CFG)
    await bench.start()

    # stale SACK, RNR, tick-close with payload and SKIP_ACK, each with a tc_ack
    for epoch in (EPOCH + 1, EPOCH):
        bench.send(sack_packet(LOCAL, 5, 1, 7, 0x5, epoch=epoch, tc_ack=11))
        bench.send(rnr_packet(LOCAL, 7, 300, release_tick=0xBEEF, epoch=epoch))
        bench.send(tclose_packet(LOCAL, 5, 3, {c: 2 + c for c in range(NUM_CORES)}, epoch=epoch,
                                 tc_ack=12))
        bench.send(skip_packet(LOCAL, 7, 2, 44, ack=True, epoch=epoch))
    # resync messages pass whatever their epoch, and their tc_ack fields are ignored
    bench.send(rs_packet(PKT_RS_REQ, LOCAL, 6, 0x5A, 7, 1, epoch=9, tc_ack=13))
    bench.send(rs_packet(PKT_RS_ACK, LOCAL, 7, 0xA5, 3, 0, epoch=EPOCH))
    await settle(bench, 20)
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 4, bench.counts
    assert [got for _, got in bench.rnr_out] == [{"release_tick": 0xBEEF, "pause": 300, "peer": 7}]
    assert bench.tc_acked == [(5, 11), (5, 12)], bench.tc_acked
    assert newest(dut, 5) == (1, 3)

    # acknowledgments held in the buffer across a change of the pair epoch free nothing
    # piggybacked ones waiting behind the acknowledgment on offer are passed on
    bench.ack_ready_rate = 0.0
    for seq in (20, 21, 22):
        bench.send(sack_packet(LOCAL, 5, 2, seq))
    for _ in range(30):
        await bench.step()
    bench.send(data(5, 3, 0, ack=(2, 30)))
    bench.send(data(5, 3, 1, ack=(2, 31)))
    for _ in range(60):
        await bench.step()
    assert bench.idle()
    assert int(dut.ack_valid_o.value) and (int(dut.ack_o.value) >> 32) & 0xFFFF == 20
    bench.pair[5] = (1, EPOCH + 1)
    late = [bench.expect_ctrl_ack.pop(), bench.expect_ctrl_ack.pop()]
    assert [entry[3] for entry in late] == [22, 21], late
    assert [entry[3] for entry in bench.expect_pb] == [30, 31], bench.expect_pb
    bench.expect_ctrl_epoch += 2
    await bench.run(10)
    bench.ack_ready_rate = 1.0
    await settle(bench, 20)
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 6, bench.counts
    bench.send(sack_packet(LOCAL, 5, 2, 23, epoch=EPOCH + 1))
    bench.send(data(5, 0, 0))
    bench.send(data(5, 0, 0, epoch=EPOCH + 1))
    await settle(bench, 20)
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 7, bench.counts
    assert bench.ctx(5, 0).expected == 1 and bench.ctx(5, 3).expected == 2

    # a peer that is not up has every data packet dropped
    bench.pair[6] = (0, EPOCH)
    bench.send(data(6, 1, 0, ack=(1, 4)))
    bench.send(data(6, 1, 1))
    await settle(bench, 20)
    assert bench.counts["drops"].get(ERR["EPOCH"]) == 9, bench.counts
    assert bench.ctx(6, 1).expected == 0
    bench.pair[6] = (1, EPOCH)
    bench.send(data(6, 1, 0))
    await settle(bench, 20)
    assert bench.ctx(6, 1).expected == 1


@cocotb.test()
async def rx_stream_skip(dut):
    """A SKIP is applied only when it moves E forward, is always answered, and releases the
    ticks that waited for the packets it skipped."""
    bench = Bench(dut, random.Random(32), CFG)
    bench.cur_tick = 41
    await bench.start()
    ctx = 5 * NUM_CORES + 1
    for seq in range(4):
        bench.send(data(5, 1, seq, emit=0))
    bench.send(data(5, 1, 6, emit=0))
    await settle(bench, 20)
    assert bench.ctx(5, 1).expected == 4

    # forward: applied, logged, flagged, bitmap cleared
    bench.send(skip_packet(LOCAL, 5, 1, 10))
    await settle(bench, 20)
    assert bench.skip_applied == 1 and bench.skip_flags == 1 and bench.skip_rcvd == 1
    assert bench.ctx(5, 1).expected == 10
    bench.send(data(5, 1, 10, emit=0))
    bench.send(data(5, 1, 6, emit=0))
    await settle(bench, 20)
    assert bench.ctx(5, 1).expected == 11
    assert bench.counts["drops"].get(ERR["DUPLICATE"]) == 1, bench.counts

    # behind E, at E and a repeat: only answered
    for seq in (8, 11, 10):
        bench.send(skip_packet(LOCAL, 5, 1, seq))
    await settle(bench, 20)
    assert bench.skip_applied == 1 and bench.skip_flags == 1 and bench.skip_rcvd == 4
    answers = [item for _, item in bench.ctrl_items if item["ptype"] == PKT_SKIP_ACK]
    assert [(a["peer"], a["core"], a["seq"]) for a in answers] == \
        [(5, 1, 10), (5, 1, 8), (5, 1, 11), (5, 1, 10)], answers

    # a tick waiting for skipped packets is closed once the SKIP moves E to its requirement
    bench.send(tclose_packet(LOCAL, 5, 0, {1: 20}))
    bench.send(tclose_packet(LOCAL, 6, 0, {}))
    bench.rel_tick = 1
    await never_closed(bench, 0, 60)
    bench.send(data(5, 1, 12, emit=0))
    await settle(bench, 10)
    await never_closed(bench, 0, 20)
    bench.send(skip_packet(LOCAL, 5, 1, 20))
    assert await wait_closed(bench, 0, 60)
    await settle(bench, 20)
    assert bench.skip_applied == 2 and bench.skip_flags == 2

    # a skip beyond the requirement on another context, with data right behind it
    bench.send(tclose_packet(LOCAL, 5, 1, {}))
    bench.send(tclose_packet(LOCAL, 6, 1, {2: 3}))
    bench.rel_tick = 2
    bench.send(data(6, 2, 0, emit=1))
    await settle(bench, 10)
    await never_closed(bench, 1, 20)
    bench.send(skip_packet(LOCAL, 6, 2, 30))
    bench.send(data(6, 2, 30, emit=1))
    assert await wait_closed(bench, 1, 80)
    await settle(bench, 20)
    assert bench.ctx(6, 2).expected == 31
    assert bench.skip_applied == 3 and bench.skip_rcvd == 6
    assert not bench.expect_skip_log and not bench.ctx_errors


@cocotb.test()
async def rx_restart(dut):
    """A restart sets every context of the peer back to E = 0 and leaves the others alone."""
    bench = Bench(dut, random.Random(33), CFG)
    await bench.start()
    for core in range(3):
        for seq in range(3):
            bench.send(data(5, core, seq))
    bench.send(data(5, 4, 5))
    bench.send(data(6, 1, 0))
    await settle(bench, 20)
    assert pb_word(dut, 5)["valid"] == 1
    start = bench.cycle
    bench.restart_req = 5
    await settle(bench, 10)
    assert len(bench.restart_done) == 1, bench.restart_done
    assert bench.restart_done[0] - start <= NUM_CORES + 12, (start, bench.restart_done)
    assert pb_word(dut, 5)["valid"] == 0
    for core in range(3):
        bench.send(data(5, core, 0))
    bench.send(data(5, 4, 0))
    bench.send(data(6, 1, 0))
    await settle(bench, 20)
    assert bench.ctx(5, 0).expected == 1 and bench.ctx(5, 4).expected == 1
    assert bench.counts["drops"].get(ERR["DUPLICATE"]) == 1, bench.counts

    # a restart while another peer streams: one context per cycle, the stream undisturbed
    for seq in range(1, 25):
        bench.send(data(6, 1, seq))
    for _ in range(25):
        await bench.step()
    start = bench.cycle
    bench.restart_req = 5
    await settle(bench, 20)
    assert len(bench.restart_done) == 2
    assert bench.restart_done[1] - start <= NUM_CORES + 12, (start, bench.restart_done)
    assert bench.ctx(6, 1).expected == 25
    bench.send(data(5, 0, 0))
    await settle(bench, 20)
    assert bench.ctx(5, 0).expected == 1


@cocotb.test()
async def rx_rnr_long_pause(dut):
    """Refusals within a long pause are each followed by an RNR once the pause ends."""
    pause = 1500
    bench = Bench(dut, random.Random(34), dict(CFG, rnr_pause=pause))
    await bench.start()
    refusals = 0
    for round_index in range(12):
        bench.refuse_next.append(ADM_ROOM)
        bench.send(data(5, 0, 0))
        refusals += 1
        await bench.run(250)
    await bench.drain(limit=4000)
    cycles = rnr_items(bench, 5)
    assert len(cycles) == 3, cycles
    assert all(pause <= b - a <= pause + SWEEP_SLACK for a, b in zip(cycles, cycles[1:])), cycles
    assert bench.counts["drops"].get(ERR["ROB_FULL"]) == refusals




@cocotb.test()
async def rx_rnr_release_tick(dut):
    """Every RNR carries the release tick of the cycle it was built in, across the tick wrap."""
    pause = 40
    bench = Bench(dut, random.Random(35), dict(CFG, rnr_pause=pause))
    await bench.start()
    bench.rel_tick = 0xFFC0
    bench.rel_tick_advance = 1
    for round_index in range(6):
        bench.refuse_next.append(ADM_ROOM)
        bench.send(data(5, 0, 0))
        await bench.run(pause + 20)
    bench.rob_low = True
    bench.ctrl_ready_rate = 0.5
    for seq in range(6):
        bench.send(data(6, 1, seq))
        await bench.run(pause // 2)
    bench.rob_low = False
    bench.ctrl_ready_rate = 1.0
    await settle(bench, pause + SWEEP_SLACK)
    ticks = bench.rnr_release_ticks
    assert len(rnr_items(bench, 5)) == 6 and len(rnr_items(bench, 6)) >= 2, ticks
    assert len(set(ticks)) == len(ticks), ticks
    assert bench.rnr_exact >= 6, bench.rnr_exact
    assert any(tick < 0x100 for tick in ticks) and any(tick >= 0xFF00 for tick in ticks), ticks


def sack_count(bench, peer, core):
    return len(items(bench, peer, core, PKT_SACK))


@cocotb.test()
async def rx_piggyback_choice(dut):
    """The first of two pending contexts per peer is offered, a header that carried its state
    moves the next one up and stops its age, and a stale or partial one does not."""
    bench = Bench(dut, random.Random(36), dict(CFG, ack_age=254))
    await bench.start()

    # three contexts of peer 5 become pending in order, only two are kept
    for core in (0, 1, 2):
        bench.send(data(5, core, 0))
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 0, "seq": 1}
    bench.carried_next.append((5, 0, 1))
    await bench.run(4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 1}
    bench.carried_next.append((5, 1, 1))
    await bench.run(4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 1}
    await bench.run(300)
    assert (sack_count(bench, 5, 0), sack_count(bench, 5, 1), sack_count(bench, 5, 2)) == \
        (0, 0, 1), bench.ctrl_items

    # a report of an older state changes nothing
    bench.send(data(5, 1, 1))
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 2}
    bench.carried_next.append((5, 1, 1))
    await bench.run(4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 2}

    # behind a gap the header carries only E, so the age still runs
    bench.send(data(5, 0, 2))
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 1, "seq": 2}
    bench.carried_next.append((5, 1, 2))
    await bench.run(4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 0, "seq": 1}
    bench.carried_next.append((5, 0, 1))
    await bench.run(300)
    assert (sack_count(bench, 5, 0), sack_count(bench, 5, 1)) == (1, 0), bench.ctrl_items
    sacks = items(bench, 5, 0, PKT_SACK)
    assert sacks[0][1]["seq"] == 1 and sacks[0][1]["bitmap"] == 1, sacks

    # peer 6 is untouched, and with nothing pending the last acknowledgment stays on offer
    assert pb_word(dut, 6)["valid"] == 0
    assert pb_word(dut, 5) == {"valid": 1, "core": 0, "seq": 1}


@cocotb.test()
async def rx_carried_restarts_count(dut):
    """A header that carried the E a context holds with R empty restarts its ACK_COUNT count, and
    a header that carried an older E does not."""
    bench = Bench(dut, random.Random(37), dict(CFG, ack_age=254))
    await bench.start()

    # five packets, then their E leaves in a data header
    for seq in range(5):
        bench.send(data(5, 2, seq))
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 2, "seq": 5}
    bench.carried_next.append((5, 2, 5))
    await bench.run(4)

    # seven more stay below the count of eight, the eighth after the header sends the SACK
    for seq in range(5, 12):
        bench.send(data(5, 2, seq))
    await bench.drain(extra=4)
    assert sack_count(bench, 5, 2) == 0, bench.ctrl_items
    bench.send(data(5, 2, 12))
    await bench.drain(extra=4)
    await bench.run(20)
    sacks = items(bench, 5, 2, PKT_SACK)
    assert len(sacks) == 1 and sacks[0][1]["seq"] == 13, sacks

    # a header with an older E leaves the count alone: the SACK comes after eight packets
    for seq in range(13, 17):
        bench.send(data(5, 2, seq))
    await bench.drain(extra=4)
    bench.carried_next.append((5, 2, 13))
    await bench.run(4)
    for seq in range(17, 21):
        bench.send(data(5, 2, seq))
    await bench.drain(extra=4)
    await bench.run(20)
    sacks = items(bench, 5, 2, PKT_SACK)
    assert len(sacks) == 2 and sacks[1][1]["seq"] == 21, sacks


@cocotb.test()
async def rx_held_report_retried(dut):
    """A header report that lands while another context of its peer changes the entries is held
    back and applied two cycles later."""
    bench = Bench(dut, random.Random(38), dict(CFG, ack_age=254))
    await bench.start()
    offer = dut.u_ctx.u_offer
    bench.send(data(5, 2, 0))
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 2, "seq": 1}

    # the report is driven in the cycle the entries take the accepted packet of core 3, the
    # cycle after the last stage reports it
    bench.send(data(5, 3, 0))
    for _ in range(400):
        await bench.step()
        if int(offer.event_valid_i.value):
            break
    else:
        assert False, "the packet of core 3 was not accepted"
    await bench.step()
    bench.carried_next.append((5, 2, 1))
    await bench.step()
    assert int(offer.retry_q.value), "the report was not held back"
    await bench.drain(extra=4)
    assert pb_word(dut, 5) == {"valid": 1, "core": 3, "seq": 1}
    await bench.run(300)
    assert sack_count(bench, 5, 2) == 0, bench.ctrl_items


# the pipeline's own time between a SACK by age becoming due and its item on ctrl_o, taken as
# 32 cycles because the interface specification gives no figure for it
ACK_FIXED = 32
# SACKs made due at one phase end leave as one run, and a pause longer than this ends the run
RUN_GAP = 16


def covers(item, seq):
    """Whether a SACK (E, R) acknowledges the sequence."""
    if (item["seq"] - 1 - seq) % SEQ_MOD < SEQ_MOD // 2:
        return True
    offset = (seq - item["seq"] - 1) % SEQ_MOD
    return offset < 31 and bool(item["bitmap"] >> offset & 1)


def ack_waits(bench, end):
    """Cycles from each accepted packet to the first SACK on ctrl_o that covers it, keyed by
    context; a packet never covered counts to the end cycle and is listed as well."""
    sacks = {}
    for cycle, item in bench.ctrl_items:
        if item["ptype"] == PKT_SACK:
            sacks.setdefault((item["peer"], item["core"]), []).append((cycle, item))
    waits, open_packets = {}, []
    for accept, peer, core, seq in bench.accept_log:
        first = next((cycle for cycle, item in sacks.get((peer, core), [])
                      if cycle >= accept and covers(item, seq)), None)
        if first is None:
            open_packets.append((peer, core, seq, accept))
            first = end
        waits.setdefault((peer, core), []).append(first - accept)
    return waits, open_packets


def sack_runs(cycles):
    runs = [[cycles[0]]] if cycles else []
    for cycle in cycles[1:]:
        if cycle - runs[-1][-1] > RUN_GAP:
            runs.append([])
        runs[-1].append(cycle)
    return runs


@cocotb.test()
async def rx_sack_burst_every_core(dut):
    """One packet on every core of two peers in a burst: each SACK by age leaves within
    ack_age + ACK_FIXED of its packet's accept, and the SACKs that are due together leave at
    least one every four cycles on average."""
    bench = Bench(dut, random.Random(39), CFG)
    await bench.start()
    bound = CFG["ack_age"] + ACK_FIXED
    for core in range(NUM_CORES):
        for peer in PEERS:
            bench.send(data(peer, core, 0))
    await bench.drain()
    accepts = [cycle for cycle, _, _, _ in bench.accept_log]
    dut._log.info("%d packets accepted in cycles %d to %d", len(accepts), accepts[0], accepts[-1])
    contexts = len(PEERS) * NUM_CORES
    for _ in range(4 * bound):
        if sum(1 for _, item in bench.ctrl_items if item["ptype"] == PKT_SACK) >= contexts:
            break
        await bench.step()
    await bench.run(20)

    sacks = [(cycle, item) for cycle, item in bench.ctrl_items if item["ptype"] == PKT_SACK]
    dut._log.info("SACK order %s", [(item["peer"], item["core"]) for _, item in sacks])
    assert all((item["seq"], item["bitmap"]) == (1, 0) for _, item in sacks), sacks
    assert len({(item["peer"], item["core"]) for _, item in sacks}) == len(sacks), sacks
    waits, open_packets = ack_waits(bench, bench.cycle)
    dut._log.info("accept to SACK per core: %s",
                  {peer: [waits[(peer, core)][0] for core in range(NUM_CORES)] for peer in PEERS})
    runs = sack_runs([cycle for cycle, _ in sacks])
    dut._log.info("runs of SACKs (first cycle, count, span): %s",
                  [(run[0], len(run), run[-1] - run[0]) for run in runs])
    problems = [f"no SACK for {open_packets}"] if open_packets else []
    problems += [f"SACK of {key} {wait[0]} cycles after the accept, bound {bound}"
                 for key, wait in sorted(waits.items()) if wait[0] > bound]
    problems += [f"{len(run)} SACKs in {run[-1] - run[0]} cycles from cycle {run[0]}"
                 for run in runs if run[-1] - run[0] > 4 * (len(run) - 1)]
    assert not problems, "; ".join(problems)


@cocotb.test()
async def rx_sack_steady_fair(dut):
    """Steady random traffic on every core of two peers: every packet is acknowledged within
    ack_age + ACK_FIXED of its accept, and the highest core is not the last of a run of SACKs
    as a rule."""
    rng = random.Random(40)
    bench = Bench(dut, rng, CFG)
    await bench.start()
    bound = CFG["ack_age"] + ACK_FIXED
    streams = {(peer, core): 0 for peer in PEERS for core in range(NUM_CORES)}
    keys = sorted(streams)
    for _ in range(4000):
        if len(bench.queues[0]) < 4 and rng.random() < 0.3:
            peer, core = rng.choice(keys)
            bench.send(data(peer, core, streams[(peer, core)], count=rng.randrange(1, 5)))
            streams[(peer, core)] += 1
        await bench.step()
    await bench.drain()
    await bench.run(bound + 60)

    waits, open_packets = ack_waits(bench, bench.cycle)
    worst = {peer: [max(waits.get((peer, core), [0])) for core in range(NUM_CORES)]
             for peer in PEERS}
    dut._log.info("%d packets accepted, %d SACKs; longest wait per core %s",
                  len(bench.accept_log), sum(1 for _, item in bench.ctrl_items
                                             if item["ptype"] == PKT_SACK), worst)
    problems = [f"packets never acknowledged: {open_packets[:8]}"] if open_packets else []
    problems += [f"longest wait of {key} {max(wait)} cycles, bound {bound}"
                 for key, wait in sorted(waits.items()) if max(wait) > bound]

    # the last SACK of a run names the highest context in it only by chance
    sacks = [(cycle, item["peer"] * NUM_CORES + item["core"]) for cycle, item in bench.ctrl_items
             if item["ptype"] == PKT_SACK]
    runs = [[ctx for cycle, ctx in sacks if run[0] <= cycle <= run[-1]]
            for run in sack_runs([cycle for cycle, _ in sacks])]
    judged = [run for run in runs if len(set(run)) >= 4]
    last_highest = sum(1 for run in judged if run[-1] == max(run))
    dut._log.info("%d runs of four or more contexts, %d end with the highest", len(judged),
                  last_highest)
    if not judged or 3 * last_highest > 2 * len(judged):
        problems.append(f"{last_highest} of {len(judged)} runs of SACKs end with their highest "
                        "context")
    assert not problems, "; ".join(problems)
