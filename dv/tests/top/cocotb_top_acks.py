import itertools
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.network import SilentEndpoint
from dv.env.pair_env import (
    EP_A,
    EP_B,
    GROUP_TO_A,
    REG_INT_STATUS,
    REG_PAIR_UP_LO,
    REG_RELEASE_TICK,
    REG_STAT,
    PairEnv,
)
from dv.model.codec import (MAX_EVENTS, SEQ_MOD, TYPE_NAK, TYPE_SACK, TYPE_TCLOSE, VC_CTRL,
                            VC_DATA, encode_tclose)
from dv.model.scoreboard import CheckError
from dv.rxmodel.sender import Peer

from cocotb_top_corner import write_results
from cocotb_top_fail import CAUSE_PEER_TIMEOUT, INT_PEER_FAIL, read_log

ACK_AGE = 128
# interface specification, receive contexts: covered within ACK_AGE + 64 cycles of the last flit
ACK_FIXED = 64
ACK_BOUND = ACK_AGE + ACK_FIXED

EP_MODEL = 14
EPOCH = 3
WINDOW = 32
BASE_TIMEOUT = 1024
MAX_TIMEOUT = 65536
NETWORK_DELAY = 4

TICK_PERIODS = (250, 400)
AHEAD = (1, 2)
# cycles after the last offer for the last SACKs to leave
ACK_SETTLE = 2000

# a bin waits for the tick-close of the tick before it and for the packets that it lists,
# which have closed by the pulse. Ahead of them at the router port of a are at most the backlog
# of b (540 flits and one packet of up to 8 flits per stream closed at the end of the tick) and
# one packet per stream of the model sender, taken at one flit per cycle.
BACKLOG_FLITS = 540
OPEN_FLITS = 32 * 8
# tick-close build and flits, the network's delay and both pipelines
CLOSE_ALLOWANCE = 64
RELEASE_BOUND = BACKLOG_FLITS + 2 * OPEN_FLITS + CLOSE_ALLOWANCE
READY_SHARE = 0.6

STAT_NO_ROOM = 20
STAT_LATE = 23
STAT_TIMEOUTS = 26
STAT_SACKS_SENT = 30
STAT_TICKS_ERROR = 34
STAT_RETRANSMISSIONS = 6


def report(name, lines, problems):
    write_results(f"acks_{name}.txt", lines + [f"failed: {line}" for line in problems])
    if problems:
        raise CheckError("; ".join(problems[:6]))


def by_offsets(items, start, limits):
    """The largest value of (cycle, value) items up to each offset from start."""
    return ", ".join(f"{limit} {max((v for c, v in items if c - start <= limit), default=0)}"
                     for limit in limits)


def covers(ack, bitmap, seq):
    if 1 <= (ack - seq) % SEQ_MOD <= SEQ_MOD // 2:
        return True
    offset = (seq - ack - 1) % SEQ_MOD
    return bitmap is not None and offset < 32 and bool(bitmap >> offset & 1)


class AckWatch:
    """Data packets into the receiver and acknowledgments out of it, at its router port."""

    def __init__(self, env, receiver):
        self.env = env
        self.receiver = receiver
        self.seen = {}  # (source, core) -> sequences that arrived
        self.waiting = {}  # (source, core) -> {sequence: cycle of its last flit in}
        self.worst = Counter()  # (source, core) -> largest latency
        self.packets = Counter()
        self.sacks = Counter()
        self.naks = Counter()
        self.piggybacked = 0
        self.over = []  # (cycle, context, latency) of each cover later than the bound
        self.first_sack = None
        self.last_sack = None
        self.last_in = 0
        env.router.on_arrived.append(self.packet_in)
        env.router.on_sent.append(self.packet_out)

    def packet_in(self, dst, pkt, cycle):
        if dst != self.receiver or pkt.errors or not pkt.is_data:
            return
        key = (pkt.header["src"], pkt.header["core"])
        seq = pkt.header["seq"]
        seen = self.seen.setdefault(key, set())
        if seq in seen:
            return
        seen.add(seq)
        self.packets[key] += 1
        self.waiting.setdefault(key, {})[seq] = cycle
        self.last_in = cycle

    def packet_out(self, src, pkt, cycle):
        if src != self.receiver or pkt.errors:
            return
        dst = pkt.header["dst"]
        if pkt.ptype == TYPE_SACK:
            key = (dst, pkt.body["core"])
            self.sacks[key] += 1
            self.first_sack = cycle if self.first_sack is None else self.first_sack
            self.last_sack = cycle
            self.covered(key, pkt.body["seq"], pkt.body["bitmap"], cycle)
        elif pkt.ptype == TYPE_NAK:
            self.naks[(dst, pkt.body["core"])] += 1
        elif pkt.is_data and pkt.header["ack_valid"]:
            self.piggybacked += 1
            self.covered((dst, pkt.header["ack_core"]), pkt.header["ack_seq"], None, cycle)

    def covered(self, key, ack, bitmap, cycle):
        waiting = self.waiting.get(key, {})
        for seq in [s for s in waiting if covers(ack, bitmap, s)]:
            latency = cycle - waiting.pop(seq)
            self.worst[key] = max(self.worst[key], latency)
            if latency > ACK_BOUND:
                self.over.append((cycle, key, latency))

    def summary(self, start, cycles):
        if not self.over:
            return []
        cycle, (source, core), latency = self.over[0]
        offsets = list(range(2000, cycles, 2000)) + [cycles]
        return [f"{len(self.over)} packets covered later than {ACK_BOUND} cycles, the first at "
                f"cycle {cycle} ({source} core {core}, {latency} cycles); largest latency up to "
                f"each offset from the start: "
                + by_offsets([(c, latency) for c, _, latency in self.over], start, offsets)]

    def settled(self):
        """Every packet covered, and none in for ACK_BOUND cycles."""
        return (self.env.cycle - self.last_in > ACK_BOUND
                and not any(waiting for waiting in self.waiting.values()))


class TickPeriods:
    """Each gap between tick pulses drawn from low to high cycles."""

    def __init__(self, env, low, high, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.low, self.high = low, high
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        sent = env.ticks_sent
        while True:
            await RisingEdge(env.dut.clk)
            if env.ticks_sent != sent:
                sent = env.ticks_sent
                period = self.rng.randint(self.low, self.high)
                env.next_tick += period - env.tick_period
                env.tick_period = period

    def stop(self):
        self.task.cancel()


class ModelSender(SilentEndpoint):
    """A sending endpoint without an instance. In every cycle it takes, with probability rate,
    one event on a random core for a tick one or two ahead, and packs a core's events into one
    packet until it holds 14 or the tick ends. Each stream keeps a window of 32 packets, takes
    SACKs, sends again what a NAK lists and, at each expiry, its oldest packet, after
    BASE_TIMEOUT cycles without progress and twice as long after each expiry. At every pulse it
    sends a tick-close for the tick that ended, listing every core. It does not obey RNRs."""

    def __init__(self, env, ep, dst, epoch, seed):
        super().__init__(ep, epoch=epoch, answer_resync=True, delay=NETWORK_DELAY)
        self.env = env
        self.dst = dst
        self.cores = range(env.sizes.cores)
        self.rng = random.Random(seed)
        self.serials = itertools.count(1)
        self.rate = 0.0
        self.ahead = AHEAD
        self.peer = None
        self.tick = None
        self.ticks_seen = 0
        self.close_seen = None
        self.open = {}
        self.closed = {core: deque() for core in self.cores}
        self.unacked = {core: {} for core in self.cores}
        self.deadline = {core: None for core in self.cores}
        self.timeout = {core: BASE_TIMEOUT for core in self.cores}
        self.sent = Counter()
        self.control = Counter()
        self.task = None

    def start(self, epoch):
        self.peer = Peer(self.ep, self.cores, self.dst, epoch)
        self.ticks_seen = self.env.ticks_sent
        self.task = cocotb.start_soon(self.run())

    def idle(self):
        return not self.open and not any(self.closed.values())

    def take(self, router, src, pkt, cycle):
        super().take(router, src, pkt, cycle)
        if self.peer is None or pkt.errors or src != self.dst:
            return
        if pkt.header["epoch"] != self.peer.epoch:
            return
        if pkt.ptype == TYPE_SACK:
            self.acknowledged(pkt.body["core"], pkt.body["seq"], pkt.body["bitmap"])
        elif pkt.ptype == TYPE_NAK:
            unacked = self.unacked[pkt.body["core"]]
            first = pkt.body["seq"]
            listed = [first] + [(first + 1 + i) % SEQ_MOD for i in range(32)
                                if pkt.body["bitmap"] >> i & 1]
            for seq in listed:
                if seq in unacked:
                    self.transmit(unacked[seq], again=True)
        elif pkt.ptype == TYPE_TCLOSE:
            self.close_seen = pkt.body["tick"]
        else:
            self.control[pkt.name] += 1

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(env.dut.clk)
            if env.ticks_sent != self.ticks_seen:
                self.ticks_seen = env.ticks_sent
                ended, self.tick = self.tick, env.tick_number
                if ended is not None:
                    self.end_tick(ended)
            if self.rate and self.tick is not None and self.rng.random() < self.rate:
                core = self.rng.randrange(len(self.cores))
                _, ticks = self.open.setdefault(core, (self.tick, []))
                ticks.append((self.tick + self.rng.randint(*self.ahead)) % 65536)
                if len(ticks) == MAX_EVENTS:
                    self.close(core)
            if env.cycle % 8 == 0:
                self.expiries(env.cycle)

    def end_tick(self, ended):
        for core in [core for core, (emit, _) in self.open.items() if emit == ended]:
            self.close(core)
        flits = encode_tclose(self.dst, self.ep, self.peer.epoch, ended, self.peer.next_seqs(),
                              tc_ack=self.close_seen)
        self.env.router.send_from(self.ep, self.dst, VC_CTRL, flits, self.env.cycle + self.delay)

    def close(self, core):
        emit, ticks = self.open.pop(core)
        sent = self.peer.produce(core, emit, ticks, self.serials)
        self.sent["events"] += len(sent.events)
        board = self.env.scoreboard
        for event in sent.events:
            board.expected[self.dst][event] = 0
            board.pending[self.dst] += 1
        self.closed[core].append(sent)
        self.send(core)

    def send(self, core):
        queue, unacked = self.closed[core], self.unacked[core]
        while queue:
            oldest = next(iter(unacked)) if unacked else queue[0].seq
            if (queue[0].seq - oldest) % SEQ_MOD >= WINDOW:
                break
            sent = queue.popleft()
            if not unacked:
                self.timeout[core] = BASE_TIMEOUT
                self.deadline[core] = self.env.cycle + BASE_TIMEOUT
            unacked[sent.seq] = sent
            self.transmit(sent)

    def transmit(self, sent, again=False):
        self.sent["retransmissions" if again else "packets"] += 1
        frame = self.peer.packet(sent)
        self.env.router.send_from(self.ep, self.dst, VC_DATA, frame.flits,
                                  self.env.cycle + self.delay)

    def acknowledged(self, core, ack, bitmap):
        unacked = self.unacked[core]
        if not unacked:
            return
        oldest = next(iter(unacked))
        for seq in [seq for seq in unacked if covers(ack, bitmap, seq)]:
            unacked.pop(seq).mark_accepted()
        if not unacked:
            self.deadline[core] = None
        elif next(iter(unacked)) != oldest:
            self.timeout[core] = BASE_TIMEOUT
            self.deadline[core] = self.env.cycle + BASE_TIMEOUT
        self.send(core)

    def expiries(self, now):
        for core, deadline in self.deadline.items():
            if deadline is None or now < deadline:
                continue
            self.transmit(next(iter(self.unacked[core].values())), again=True)
            self.timeout[core] = min(2 * self.timeout[core], MAX_TIMEOUT)
            self.deadline[core] = now + self.timeout[core]


async def bring_up_senders(dut, seed, layout=False):
    """a and b with a model sender beside b; a has all three endpoints in its masks, b only the
    pair. The ticks start once every pair is up."""
    env = PairEnv(dut, seed=seed, layout=layout)
    model = env.router.add_silent(ModelSender(env, EP_MODEL, EP_A, EPOCH, seed * 17))
    await env.start()
    pair = [EP_A, EP_B]
    tasks = [cocotb.start_soon(env.a.configure(pair + [EP_MODEL], pair + [EP_MODEL], EPOCH, {})),
             cocotb.start_soon(env.b.configure(pair, pair, EPOCH, {GROUP_TO_A: [EP_A]}))]
    for task in tasks:
        await task
    await env.wait_pairs_up()
    for _ in range(100):
        if await env.a.read(REG_PAIR_UP_LO) >> EP_MODEL & 1:
            break
        await env.cycles(50)
    else:
        raise CheckError("pair of a with the model sender not up")
    model.start([answer[3] for answer in model.answers if answer[1] == EP_A][-1])
    env.start_ticks(1000, TICK_PERIODS[1])
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    return env, model, TickPeriods(env, *TICK_PERIODS, seed=seed)


async def offer_events(env, side, rate, until, seed):
    """In every cycle, with probability rate, one event on a random core, for a tick one or two
    ahead."""
    rng = random.Random(seed)
    cores = env.sizes.cores
    while env.cycle < until:
        await RisingEdge(env.dut.clk)
        if rng.random() < rate:
            side.offer(rng.randrange(cores), GROUP_TO_A, rng.randint(*AHEAD), rng)


async def run_offers(env, model, rate, cycles, seed):
    """b and the model sender each offer rate events per cycle for the given cycles."""
    until = env.cycle + cycles
    model.rate = rate
    await offer_events(env, env.b, rate, until, seed)
    model.rate = 0.0
    await env.wait_offers(limit=20000)
    await env.wait_until(model.idle, 2 * TICK_PERIODS[1], "the model's last packets")


async def ack_latency(dut, name, rate, cycles, seed, layout=False):
    """b and the model sender each send rate events per cycle to a, which sends nothing back.
    Every packet must be covered by an acknowledgment from a within ACK_AGE + ACK_FIXED cycles
    of its last flit, and every context must get SACKs."""
    env, model, ticks = await bring_up_senders(dut, seed, layout)
    watch = AckWatch(env, EP_A)
    start = env.cycle
    sacks_before = await env.a.read(REG_STAT + 4 * STAT_SACKS_SENT)
    await run_offers(env, model, rate, cycles, seed)
    streams = env.scoreboard.streams
    for _ in range(ACK_SETTLE):
        if watch.settled() and not any(st.queue for key, st in streams.items() if key[0] == EP_B):
            break
        await env.cycles(1)

    lines, problems = [], []
    sacks = sum(watch.sacks.values())
    span = (watch.last_sack or 0) - (watch.first_sack or 0)
    sacks_after = await env.a.read(REG_STAT + 4 * STAT_SACKS_SENT)
    retransmissions = await env.b.read(REG_STAT + 4 * STAT_RETRANSMISSIONS)
    lines.append(f"{rate} events per cycle from b and from {EP_MODEL} for {cycles} cycles from "
                 f"cycle {start}, {env.b.transfers} and {model.sent['events']} events, "
                 f"{sum(watch.packets.values())} packets into a, {sacks} SACKs out of a in {span} "
                 f"cycles (STAT[30] {sacks_after - sacks_before}), {sum(watch.naks.values())} "
                 f"NAKs, {watch.piggybacked} piggybacked, retransmissions {retransmissions} from b "
                 f"and {model.sent['retransmissions']} from {EP_MODEL}, other control to "
                 f"{EP_MODEL} {dict(model.control)}")
    lines += watch.summary(start, cycles)
    expected = {(source, core) for source in (EP_B, EP_MODEL) for core in range(env.sizes.cores)}
    for key in sorted(expected | set(watch.packets)):
        source, core = key
        worst = watch.worst[key]
        left = watch.waiting.get(key, {})
        oldest = env.cycle - min(left.values()) if left else 0
        line = (f"{source} core {core}: {watch.packets[key]} packets, {watch.sacks[key]} SACKs, "
                f"largest latency {worst}")
        if left:
            line += f", {len(left)} not covered at the end, the oldest for {oldest} cycles"
        lines.append(line)
        if not watch.packets[key]:
            problems.append(f"{source} core {core}: carried no traffic")
        elif left:
            problems.append(f"{source} core {core}: {len(left)} packets not covered at the end, "
                            f"the oldest for {oldest} cycles")
        elif worst > ACK_BOUND:
            problems.append(f"{source} core {core}: largest latency {worst} cycles, bound "
                            f"{ACK_BOUND}")
        if watch.packets[key] and not watch.sacks[key]:
            problems.append(f"{source} core {core}: {watch.packets[key]} packets and no SACK")
    if watch.piggybacked:
        problems.append(f"{watch.piggybacked} piggybacked acknowledgments from a, which sends no "
                        f"data")
    report(name, lines, problems)
    ticks.stop()
    await env.drain()


@cocotb.test()
async def test_ack_latency_per_core(dut):
    await ack_latency(dut, "per_core", 0.2, 4000, seed=201)


@cocotb.test()
async def test_ack_latency_heavy(dut):
    await ack_latency(dut, "heavy", 0.4, 4000, seed=202)


class ReleaseWatch:
    """RELEASE_TICK of one instance read back to back: the cycle by which each bin was released."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.released = {}
        self.reads = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        last = None
        while True:
            value = await self.side.read(REG_RELEASE_TICK) & 0xFFFF
            self.reads += 1
            if last is not None:
                while last != value:
                    self.released.setdefault(last, self.env.cycle)
                    last = (last + 1) % 65536
            last = value

    def stop(self):
        self.task.cancel()


async def release_steady(dut, name, rate, cycles, seed):
    """b and the model sender each send rate events per cycle to a, whose delivery port is
    ready in 60% of cycles. No bin may carry the error flag, no event be late, no packet be
    refused for room and no peer fail, and every bin must be released within RELEASE_BOUND
    cycles of the pulse that starts its tick."""
    env, model, ticks = await bring_up_senders(dut, seed)
    a = env.a
    env.random_ready(a, 1 - READY_SHARE)
    # flagged bins and late events are counted below rather than stopping the run
    env.scoreboard.error_ok.add(EP_A)
    await a.write(REG_INT_STATUS, 0xFF)
    start = env.cycle
    releases = ReleaseWatch(env, a)
    watch = AckWatch(env, EP_A)
    await run_offers(env, model, rate, cycles, seed)
    await env.cycles(2 * TICK_PERIODS[1])
    releases.stop()
    end = env.cycle

    lines, problems = [], []
    pulses = [(when, number) for when, number in env.scoreboard.tick_times[EP_A] if when >= start]
    lags = {}
    for when, number in pulses:
        released = releases.released.get(number)
        if released is None:
            if end - when > RELEASE_BOUND:
                lags[number] = None
                problems.append(f"bin {number}, whose tick began at cycle {when}, not released by "
                                f"cycle {end}")
            continue
        lags[number] = released - when
        if released - when > RELEASE_BOUND:
            problems.append(f"bin {number}, whose tick began at cycle {when}, released by cycle "
                            f"{released}, {released - when} cycles later")
    known = [lag for lag in lags.values() if lag is not None]
    timeline = [(when, lags[number] if lags[number] is not None else end - when)
                for when, number in pulses if number in lags]
    first_beats = [env.scoreboard.delivered_at[EP_A][number] - when for when, number in pulses
                   if number in env.scoreboard.delivered_at[EP_A]]
    stats = {i: await a.read(REG_STAT + 4 * i) for i in (STAT_NO_ROOM, STAT_LATE, STAT_TICKS_ERROR,
                                                          STAT_TIMEOUTS)}
    status = await a.read(REG_INT_STATUS)
    timeouts = [entry for entry in await read_log(a) if entry[0] == CAUSE_PEER_TIMEOUT]
    retransmissions = await env.b.read(REG_STAT + 4 * STAT_RETRANSMISSIONS)
    lines.append(f"{rate} events per cycle from b and from {EP_MODEL} for {cycles} cycles from "
                 f"cycle {start}, delivery port of a ready in {READY_SHARE:.0%} of cycles, "
                 f"{env.b.transfers} and {model.sent['events']} events, {len(pulses)} ticks, "
                 f"{releases.reads} reads of RELEASE_TICK")
    mean = sum(known) / len(known) if known else 0
    lines.append(f"release after the pulse of its tick: largest {max(known, default=None)}, "
                 f"mean {mean:.0f} cycles, bound {RELEASE_BOUND}; first beat after the pulse: "
                 f"largest {max(first_beats, default=None)} cycles")
    offsets = list(range(2000, cycles, 2000)) + [cycles]
    lines.append("largest release lag of the bins whose tick began up to each offset from the "
                 "start: " + by_offsets(timeline, start, offsets))
    lines += watch.summary(start, cycles)
    for source in (EP_B, EP_MODEL):
        counts = [watch.sacks[(source, core)] for core in range(env.sizes.cores)]
        worst = [watch.worst[(source, core)] for core in range(env.sizes.cores)]
        lines.append(f"{source}: SACKs per core {counts}, largest latency per core {worst}")
    lines.append(f"a: STAT[20] rx no room {stats[STAT_NO_ROOM]}, STAT[23] late events "
                 f"{stats[STAT_LATE]}, STAT[34] ticks with error {stats[STAT_TICKS_ERROR]}, "
                 f"STAT[26] timeouts {stats[STAT_TIMEOUTS]}, INT_STATUS {status:#x}, "
                 f"PEER_TIMEOUT records {timeouts}; retransmissions {retransmissions} from b and "
                 f"{model.sent['retransmissions']} from {EP_MODEL}, RNRs to {EP_MODEL} "
                 f"{model.control['RNR']}")
    for index, what in ((STAT_NO_ROOM, "packets refused for room"), (STAT_LATE, "late events"),
                        (STAT_TICKS_ERROR, "bins with the error flag")):
        if stats[index]:
            problems.append(f"STAT[{index}] {stats[index]} {what}")
    if status & INT_PEER_FAIL or timeouts:
        problems.append(f"peer failure: INT_STATUS {status:#x}, PEER_TIMEOUT records {timeouts}")
    if env.scoreboard.error_ticks[EP_A]:
        problems.append(f"{len(env.scoreboard.error_ticks[EP_A])} bins delivered with the error "
                        f"flag, first {env.scoreboard.error_ticks[EP_A][0]}")
    report(name, lines, problems)
    env.scoreboard.error_ok.discard(EP_A)
    ticks.stop()
    await env.drain()


@cocotb.test()
async def test_release_steady_load(dut):
    await release_steady(dut, "release_steady_load", 0.4, 18000, seed=203)


@cocotb.test()
async def test_ack_latency_per_core_layout(dut):
    await ack_latency(dut, "per_core_layout", 0.2, 4000, seed=204, layout=True)
