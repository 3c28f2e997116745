import math
import os
from pathlib import Path

import cocotb

from dv.common.runner import BUILD
from dv.env.network import Router
from dv.env.pair_env import EP_A, EP_B, GROUP_TO_B, GROUP_TO_BOTH, PairEnv, bring_up
from dv.model.codec import TYPE_DATA, TYPE_TCLOSE, VC_CTRL, VC_DATA, decode, get_bits, tick_after
from dv.model.scoreboard import CheckError

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
RESULTS = Path(BUILD) / "results"

REG_BASE_TIMEOUT = 0x030
REG_TC_RESEND = 0x03C
TC_RESEND = 200
EVENTS_PER_PACKET = 14
INGRESS_QUEUE = 64
MAX_OPEN = 64
PIPELINE_ALLOWANCE = 16
WAIT_LIMIT = 3000


def tick_close_bound(cores, endpoints):
    """Cycles from a tick pulse to the first tick-close for each endpoint: copies ahead of the
    marker, closes ahead, next-sequence reads, flits ahead and a pipeline allowance."""
    copies = (INGRESS_QUEUE + cores) * endpoints
    closes = min(MAX_OPEN, cores * endpoints) + math.ceil(copies / EVENTS_PER_PACKET)
    reads = cores * endpoints
    flits = 8 + (1 + math.ceil(cores / 8)) * (endpoints - 1)
    return copies // 2 + closes + reads + flits + PIPELINE_ALLOWANCE


class CutRouter(Router):
    """Router that can drop every packet of one virtual channel between two endpoints."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.cuts = set()
        self.cut_packets = {}

    def _packet_in(self, src, vc, flits):
        dst = get_bits(flits[0], 4, 6)
        if (src, dst, vc) not in self.cuts:
            super()._packet_in(src, vc, flits)
            return
        pkt = decode(flits, vc)
        for callback in self.on_sent:
            callback(src, pkt, self.cycle)
        if pkt.errors:
            self.error(f"{src}: {pkt}: {', '.join(pkt.errors)}")
        key = (src, dst, vc)
        self.cut_packets[key] = self.cut_packets.get(key, 0) + 1


class LinkLog:
    """Headers at the link_tx port of each instance, timed at the edge they are read."""

    def __init__(self, env):
        self.env = env
        self.first = {ep: [True, True] for ep in env.sides}
        self.tcloses = []  # (edge, src, dst, tick, repeat)
        self.data = []  # (edge, src, dst, core, seq, emit tick)
        self.newest = {}
        self.seen = set()
        self.violations = []
        self.limit = None
        step = env.router.step

        def probed(inputs, cycle=None):
            out = step(inputs, cycle)
            for ep, inp in inputs.items():
                self.observe(ep, inp, env.router.cycle)
            return out

        env.router.step = probed

    def observe(self, ep, inp, edge):
        if not inp.tx_valid:
            return
        vc = inp.tx_vc
        if self.first[ep][vc]:
            head = inp.tx_flit
            kind = get_bits(head, 0, 4)
            if vc == VC_CTRL and kind == TYPE_TCLOSE:
                self.tclose(edge, ep, get_bits(head, 4, 6), get_bits(head, 37, 16))
            elif vc == VC_DATA and kind == TYPE_DATA:
                self.data.append((edge, ep, get_bits(head, 4, 6), get_bits(head, 20, 5),
                                  get_bits(head, 25, 16), get_bits(head, 48, 16)))
        self.first[ep][vc] = bool(inp.tx_last)

    def ended(self, ep, edge):
        """Newest tick ended at ep by a pulse sampled before edge."""
        pulses = [number for when, number in self.env.scoreboard.tick_times[ep] if when < edge]
        return (pulses[-1] - 1) % 65536 if pulses else None

    def tclose(self, edge, src, dst, tick):
        key = (src, dst)
        repeat = (key, tick) in self.seen
        self.seen.add((key, tick))
        self.tcloses.append((edge, src, dst, tick, repeat))
        kind = "re-sent" if repeat else "first"
        newest = self.newest.get(key)
        if newest is not None and tick_after(newest, tick):
            self.violations.append(f"edge {edge}: {kind} tick-close {src}->{dst} for tick {tick}, "
                                   f"older than tick {newest} on the wire before it")
        else:
            self.newest[key] = tick
        now = self.ended(src, edge)
        if now is None or tick_after(tick, now):
            self.violations.append(f"edge {edge}: {kind} tick-close {src}->{dst} for tick {tick}, "
                                   f"newest ended tick {now}")
        if self.limit is not None:
            then = self.ended(src, edge - self.limit)
            if then is not None and tick_after(then, tick):
                self.violations.append(f"edge {edge}: {kind} tick-close {src}->{dst} for tick "
                                       f"{tick}, tick {then} had ended {self.limit} cycles before")

    def lag(self, src, dst, since):
        """Worst cycles by which a tick-close trailed the end of a newer tick."""
        pulses = self.env.scoreboard.tick_times[src]
        worst = 0
        for edge, s, d, tick, _ in self.tcloses:
            if (s, d) != (src, dst) or edge < since:
                continue
            newer = [when for when, number in pulses
                     if when < edge and tick_after((number - 1) % 65536, tick)]
            if newer:
                worst = max(worst, edge - newer[0])
        return worst


def write_results(name, lines):
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / name).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


async def pulse_plan(env, plan, on_tick):
    """Drive one tick per entry of plan; the entry is the cycles to the next pulse."""
    times = env.scoreboard.tick_times[EP_A]
    seen = len(times)
    for index, period in enumerate(plan):
        await env.wait_until(lambda: len(times) > seen, 4 * max(plan) + 1000, "tick pulse")
        seen = len(times)
        edge = times[-1][0]
        env.next_tick = edge + period
        on_tick(index, edge)


# tick-closes leave later than the bound while closes of a full ingress queue are ahead
@cocotb.test(expect_fail=True)
async def test_tick_close_behind_closes(dut):
    """A tick pulse during a burst from every core to both endpoints; cycles to the tick-closes."""
    env = await bring_up(dut, seed=72, layout=LAYOUT, period=4000)
    log = LinkLog(env)
    cores = env.sizes.cores
    bound = tick_close_bound(cores, 2)
    cases = [(4, 8), (4, 30), (13, 8), (13, 30), (40, 10), (40, 40), (100, 20), (100, 60)]
    env.a.p_valid = 1.0
    rows = []
    for count, lead in cases:
        await env.wait_offers()
        await env.cycles(300)
        for port in range(cores):
            for _ in range(count):
                env.a.offer(port, GROUP_TO_BOTH, env.rng.randint(2, 4), env.rng)
        await env.cycles(lead)
        times = env.scoreboard.tick_times[EP_A]
        seen = len(times)
        env.next_tick = env.cycle + 1
        await env.wait_until(lambda: len(times) > seen, 100, "tick pulse")
        pulse, number = times[-1]
        tick = (number - 1) % 65536
        env.next_tick = pulse + 4000
        firsts = {}
        for dst in (EP_A, EP_B):
            def sent(dst=dst):
                return [t[0] for t in log.tcloses if t[0] > pulse and t[1] == EP_A and t[2] == dst
                        and t[3] == tick]
            try:
                await env.wait_until(lambda: sent(), WAIT_LIMIT, f"tick-close for tick {tick} to {dst}")
                firsts[dst] = sent()[0] - pulse
            except CheckError:
                # a missing tick-close is reported in the table and fails the test at the end
                firsts[dst] = None
        packets = [d for d in log.data if d[1] == EP_A and d[5] == tick]
        after = sum(d[0] > pulse for d in packets)
        rows.append((count, lead, firsts[EP_A], firsts[EP_B], len(packets), after))
        env.log.info(f"burst {count} per core, pulse {lead} cycles in: tick-close to {EP_A} after "
                     f"{firsts[EP_A]}, to {EP_B} after {firsts[EP_B]} cycles; {len(packets)} "
                     f"packets of the tick, {after} sent after the pulse")

    await env.drain()
    await env.check_counters()

    worst = max(max(v if v is not None else WAIT_LIMIT + 1 for v in r[2:4]) for r in rows)
    lines = [f"tick-close latency: tick pulse at a to the first tick-close header out of a "
             f"(bound {bound} cycles)",
             f"{'burst/core':>10} {'lead':>5} {'to ' + str(EP_A):>6} {'to ' + str(EP_B):>6} "
             f"{'packets':>8} {'after pulse':>12}"]
    for count, lead, to_a, to_b, packets, after in rows:
        to_a, to_b = (f"{v}" if v is not None else f">{WAIT_LIMIT}" for v in (to_a, to_b))
        lines.append(f"{count:>10} {lead:>5} {to_a:>6} {to_b:>6} {packets:>8} {after:>12}")
    lines.append(f"worst {worst if worst <= WAIT_LIMIT else f'more than {WAIT_LIMIT}'} cycles")
    write_results("tick_close_latency.txt", lines)
    if log.violations:
        raise CheckError(f"{len(log.violations)} tick-close violations, first: {log.violations[0]}")
    if worst > bound:
        raise CheckError(f"tick-close {worst} cycles after the tick pulse, bound {bound}")


@cocotb.test()
async def test_stale_tick_close(dut):
    """Control packets from b to a are dropped for many ticks across the tick wrap."""
    fast, slow, rounds = 64, 500, 6
    env = PairEnv(dut, seed=71, layout=LAYOUT)
    env.router = CutRouter([EP_A, EP_B], seed=71)
    env.new_life()
    log = LinkLog(env)
    cores = env.sizes.cores
    log.limit = tick_close_bound(cores, 2)
    await env.start()
    await env.configure()
    await env.wait_pairs_up()
    for side in env.sides.values():
        await side.write(REG_TC_RESEND, TC_RESEND)
    # no expiry during the cut, so that no retransmission holds the tick-closes back
    await env.a.write(REG_BASE_TIMEOUT, 30000)
    env.start_ticks(65530, slow)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")

    env.router.cuts.add((EP_B, EP_A, VC_CTRL))
    cut_start = env.cycle
    plan = ([fast] * 8 + [slow] * 2) * rounds
    slow_spans = []

    def on_tick(index, edge):
        if plan[index] == slow:
            slow_spans.append((edge, edge + slow))
        for port in ((2 * index) % cores, (2 * index + 1) % cores):
            for _ in range(3):
                env.a.offer(port, GROUP_TO_B, env.rng.randint(2, 5), env.rng)

    env.a.p_valid = 1.0
    await pulse_plan(env, plan, on_tick)
    await env.cycles(slow)
    env.router.cuts.clear()
    cut_end = env.cycle
    cut = dict(env.router.cut_packets)

    for port in range(cores):
        for _ in range(4):
            env.a.offer(port, GROUP_TO_B, env.rng.randint(2, 4), env.rng)
    env.next_tick = env.cycle + 200
    env.set_tick_period(200)
    await env.drain()
    await env.check_counters()

    during = [t for t in log.tcloses if cut_start <= t[0] < cut_end]
    lines = [f"stale tick-close case: control from b to a dropped for {cut_end - cut_start} cycles, "
             f"TC_RESEND {TC_RESEND}, latency allowance {log.limit} cycles",
             f"{'direction':<10} {'first':>6} {'re-sent':>8} {'ticks':>14} {'worst lag':>10}"]
    for src, dst in ((EP_A, EP_B), (EP_B, EP_A), (EP_A, EP_A)):
        rows = [t for t in during if (t[1], t[2]) == (src, dst)]
        ticks = [t[3] for t in rows]
        lines.append(f"{src}->{dst:<7} {sum(not t[4] for t in rows):>6} {sum(t[4] for t in rows):>8} "
                     f"{(f'{ticks[0]}..{ticks[-1]}' if ticks else '-'):>14} "
                     f"{log.lag(src, dst, cut_start):>10}")
    lines.append(f"control packets dropped: {cut}")
    lines += [f"violation: {v}" for v in log.violations[:20]]
    write_results("stale_tick_close.txt", lines)

    # the case must have happened as planned
    to_b = [t for t in during if (t[1], t[2]) == (EP_A, EP_B)]
    if not cut.get((EP_B, EP_A, VC_CTRL)):
        raise CheckError("no control packet from b to a was dropped")
    ticks = {t[3] for t in to_b}
    if not ticks & set(range(65530, 65536)) or not ticks & set(range(0, 20)):
        raise CheckError(f"tick-closes from a to b did not cross the tick wrap: {sorted(ticks)[:8]}")
    missing = []
    for start, end in slow_spans:
        for src, dst in ((EP_A, EP_B), (EP_B, EP_A)):
            if not any(start <= t[0] < end and t[4] for t in during if (t[1], t[2]) == (src, dst)):
                missing.append(f"{src}->{dst} in [{start}, {end})")
    if missing:
        raise CheckError(f"no tick-close re-sent within {slow} cycles without acknowledgment: "
                         f"{', '.join(missing[:4])}")
    if log.violations:
        raise CheckError(f"{len(log.violations)} tick-close violations, first: {log.violations[0]}")
