import random

import cocotb

from rx_bench import (
    ADM_ROOM, NUM_CORES, PKT_RNR, Bench, data_packet, make_event, tclose_packet,
)

EPOCH = 2
EMIT = 200

# the receiver-not-ready scan keeps peers in groups of eight
RNR_GROUP = 8
RNR_LOCAL = 12
RNR_PEERS = tuple(range(RNR_GROUP))
PAUSE = 24
CTRL_QUEUE = 4

# a peer that stays due is taken within RNR_GROUP takes of its group. Up to CTRL_QUEUE items
# taken before it became due leave ahead of it, and the bench sees a cause and the end of a
# hold up to two cycles before the scan does, which can let one more take in at each edge.
RNR_WAIT_BOUND = RNR_GROUP - 1 + CTRL_QUEUE + 2

LOCAL = 3
GUARDED_PEERS = (4, 5)
OTHER_PEER = 6

# rechecks take turns with builds and requirement writes in slots at most every other cycle,
# so one is granted at least every sixth cycle. The closure follows the last one through the
# pipeline and its registers, and waits for the events of the other peer's packets in flight.
RECHECK_CYCLES = 6
CLOSE_LATENCY = 24
# rechecks at the scanner's cadence (receive chapter, Status bitmaps)
RECHECK_RATE_CYCLES = 2


def one_event(local, peer, core, seq, emit=EMIT):
    event = make_event(emit + 1, neuron=seq % 16384, core=core, chip=peer % 16)
    return data_packet(dst=local, src=peer, core=core, seq=seq, events=[event], epoch=EPOCH,
                       emit_tick=emit)


class RnrWaits:
    """Counts, for every peer that the bench knows to be due and not held, the RNRs that leave
    for other peers before its own."""

    def __init__(self, bench, peers, pause, bound):
        self.bench = bench
        self.peers = peers
        self.pause = pause
        self.bound = bound
        self.seen = 0
        self.since = {peer: None for peer in peers}
        self.waited = {peer: 0 for peer in peers}
        self.worst = {peer: 0 for peer in peers}
        self.worst_cycles = {peer: 0 for peer in peers}
        self.served = {peer: [] for peer in peers}

    def waiting(self, peer, cycle):
        owed = self.bench.rnr_owed.get(peer)
        last = self.bench.rnr_last.get(peer)
        return owed is not None and owed < cycle and (last is None or last + self.pause <= cycle)

    def update(self):
        items = self.bench.ctrl_items
        for cycle, item in items[self.seen:]:
            if item["ptype"] != PKT_RNR:
                continue
            peer = item["peer"]
            for other in self.peers:
                if other != peer and self.waiting(other, cycle):
                    self.waited[other] += 1
                    self.worst[other] = max(self.worst[other], self.waited[other])
                    assert self.waited[other] <= self.bound, \
                        f"peer {other} waited {self.waited[other]} RNRs to other peers of its " \
                        f"group at cycle {cycle}, bound {self.bound}, served so far " \
                        f"{ {p: len(c) for p, c in self.served.items()} }"
            if self.since[peer] is not None:
                self.worst_cycles[peer] = max(self.worst_cycles[peer], cycle - self.since[peer])
            self.since[peer] = None
            self.waited[peer] = 0
            self.served[peer].append(cycle)
        self.seen = len(items)
        for peer in self.peers:
            if self.since[peer] is None and self.waiting(peer, self.bench.cycle):
                self.since[peer] = self.bench.cycle


@cocotb.test()
async def rx_rnr_every_peer_served(dut):
    """Eight peers of one RNR scan group kept due, first by refusals and then while the
    buffer is low: each is served within a bound in RNRs to the others, and none more often
    than once per pause."""
    group = (1 << RNR_GROUP) - 1
    bench = Bench(dut, random.Random(81), dict(local_ep=RNR_LOCAL, epoch=EPOCH, peer_mask=group,
                                               sub_mask=group, rnr_pause=PAUSE))
    await bench.start()
    waits = RnrWaits(bench, RNR_PEERS, PAUSE, RNR_WAIT_BOUND)

    # a slow control port keeps the queue full, so more peers are due than can be taken
    bench.ctrl_ready_rate = 0.1
    sequences = {peer: 0 for peer in RNR_PEERS}
    turn = 0
    phases = []
    for low in (False, True):
        bench.refuse_rate = 0.0 if low else 1.0
        bench.rob_low = low
        for _ in range(2500):
            if len(bench.queues[0]) < 2:
                peer = RNR_PEERS[turn % RNR_GROUP]
                bench.send(one_event(RNR_LOCAL, peer, 0, sequences[peer]))
                if low:
                    sequences[peer] += 1
                turn += 1
            await bench.step()
            waits.update()
        await bench.drain()
        waits.update()
        phases.append({peer: len(cycles) for peer, cycles in waits.served.items()})
    dut._log.info("RNRs per peer after each phase %s, longest wait in RNRs to others %s and "
                  "in cycles %s", phases, waits.worst, waits.worst_cycles)

    for peer, cycles in waits.served.items():
        assert 0 < phases[0][peer] < phases[1][peer], (peer, phases)
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert min(gaps) >= PAUSE, (peer, gaps)
    assert not bench.rnr_owed, bench.rnr_owed


async def closed_within(bench, tick, cycles):
    for index in range(cycles):
        await bench.step()
        if bench.closed_log[-1] == (1, tick):
            return index + 1
    return None


async def closed_in_bound(bench, tick, bound, guarded):
    got = await closed_within(bench, tick, bound)
    assert got is not None, \
        f"tick {tick} not closed within {bound} cycles with {guarded} guarded contexts"
    return got


async def stays_open(bench, tick, cycles):
    for _ in range(cycles):
        await bench.step()
        assert bench.closed_log[-1] != (1, tick), f"tick {tick} closed with a head at or before it"


async def guard_every_core(dut, seed):
    """Every core of the guarded peers holds a refused head under a requirement of one packet,
    at emit tick 9 but for the lowest core of the first peer (3) and the highest of the last (6)."""
    peers = GUARDED_PEERS + (OTHER_PEER,)
    mask = sum(1 << peer for peer in peers)
    bench = Bench(dut, random.Random(seed), dict(local_ep=LOCAL, epoch=EPOCH, peer_mask=mask,
                                                 sub_mask=mask))
    await bench.start()
    first, last = GUARDED_PEERS[0], GUARDED_PEERS[-1]
    top = NUM_CORES - 1
    bench.rel_tick = bench.cur_tick = 1

    # one record covers every tick judged here, with one packet needed on every core
    for peer in GUARDED_PEERS:
        bench.send(tclose_packet(LOCAL, peer, 12, {core: 1 for core in range(NUM_CORES)}))
    bench.send(tclose_packet(LOCAL, OTHER_PEER, 12, {}))

    # refused heads beyond every tick but two
    heads = {(peer, core): 9 for peer in GUARDED_PEERS for core in range(NUM_CORES)}
    heads[(first, 0)] = 3
    heads[(last, top)] = 6
    for (peer, core), emit in heads.items():
        bench.refuse_next.append(ADM_ROOM)
        bench.send(one_event(LOCAL, peer, core, 0, emit=emit))
    await bench.drain()
    return bench, heads


@cocotb.test()
async def rx_recheck_every_core(dut):
    """Every core of two peers guarded by a refused head under a requirement: after each change
    of the release tick the closure is right within the rechecks' bound. The lowest core of the
    first peer and the highest core of the second each hold one tick on their own."""
    bench, heads = await guard_every_core(dut, 82)

    # the other peer streams for a few ticks, so data and builds share the issue slots
    sequence = 0
    latencies = {}
    for tick in range(1, 9):
        bench.rel_tick = bench.cur_tick = tick + 1
        busy = tick in (4, 5, 7)
        if busy:
            for _ in range(24):
                bench.send(one_event(LOCAL, OTHER_PEER, 1, sequence, emit=tick))
                sequence += 1
        guarded = sum(1 for emit in heads.values() if emit is not None)
        bound = RECHECK_CYCLES * guarded + CLOSE_LATENCY
        holders = [key for key, emit in heads.items() if emit is not None and emit <= tick]
        if holders:
            await stays_open(bench, tick, bound + 40)
            for peer, core in holders:
                bench.send(one_event(LOCAL, peer, core, 0, emit=heads[(peer, core)]))
                heads[(peer, core)] = None
            got = await closed_within(bench, tick, 80)
            assert got is not None, f"tick {tick} not closed once {holders} were accepted"
            got = ("after the acceptance", got)
        else:
            got = await closed_in_bound(bench, tick, bound, guarded)
        latencies[tick] = got
        await bench.drain()
    dut._log.info("cycles to the closure of each tick from its change %s", latencies)


@cocotb.test()
async def rx_recheck_rate(dut):
    """With nothing else to issue, the rechecks after a change of the release tick go at the
    scanner's cadence of one every other cycle, so the closure follows within two cycles per
    guarded context plus the closure latency."""
    bench, heads = await guard_every_core(dut, 83)
    guarded = len(heads)
    bound = RECHECK_RATE_CYCLES * guarded + CLOSE_LATENCY
    latencies = {}
    for tick in (1, 2):
        bench.rel_tick = bench.cur_tick = tick + 1
        latencies[tick] = await closed_in_bound(bench, tick, bound, guarded)
        await bench.drain()
    dut._log.info("cycles to the closure of each tick from its change %s", latencies)
