import cocotb
from cocotb.triggers import RisingEdge

from dv.env import stats as stat_check
from dv.env.network import ChannelFaults
from dv.env.pair_env import EP_A, EP_B, GROUP_TO_A, GROUP_TO_B, REG_FREE, REG_RELEASE_TICK, bring_up
from dv.model.codec import TYPE_DATA, TYPE_NAK, TYPE_NAMES, TYPE_RNR, TYPE_TCLOSE, event_tick
from cocotb_top_perf import record

GOODPUT_TARGET = 1.4
TICK_PERIOD = 1000
WARM_UP = 2000
SHORT_WINDOW = 20000
LONG_WINDOW = 100000
HALF_ROUND_TRIP = 270
FLIT_ERROR = 0.001
# offers waiting per port, so that every port offers in every cycle
DEPTH = 2

STAT_TIMEOUTS = 26
STAT_OUTSIDE = 19
STAT_NO_ROOM = 20
STAT_RNR_SENT = 35
STAT_RNR_RECEIVED = 36
STAT_FAILURES = 37
STAT_PAUSED = 43
WATCHED = (STAT_NO_ROOM, STAT_TIMEOUTS, STAT_FAILURES, STAT_PAUSED)

CONTROL_KINDS = [TYPE_NAMES[t] for t in sorted(TYPE_NAMES) if t != TYPE_DATA]
DIRECTIONS = ((EP_A, EP_B), (EP_B, EP_A))

# reorder buffer sizes and register defaults of the specification
ROB_BLOCKS = 512
BLOCK_EVENTS = 16
RNR_THRESHOLD = 160
ROB_RESERVE = 124
INGRESS_RATE = 1.75
# delivery ticks 1 or 2 ahead, so 1.5 ticks on average
LEAD_TICKS = 1.5
PROBE_POLL = 250
PROBE_ROWS = 20


def link_faults(lossy):
    flit_error = FLIT_ERROR if lossy else 0.0
    return [ChannelFaults(delay=HALF_ROUND_TRIP, corrupt_flit=flit_error) for _ in range(2)]


async def feed(env, stop):
    """Keep DEPTH offers waiting at every port of both instances until stop() holds."""
    groups = {env.a: GROUP_TO_B, env.b: GROUP_TO_A}
    while not stop():
        for side, group in groups.items():
            for port, queue in enumerate(side.queues):
                while len(queue) < DEPTH:
                    side.offer(port, group, env.rng.randint(1, 2), env.rng)
        await RisingEdge(env.dut.clk)


class Report:
    """Link use and recovery counts per direction over a window."""

    def __init__(self, env):
        self.env = env

    async def snapshot(self):
        env = self.env
        stats = {ep: await env.read_stats(side, WATCHED) for ep, side in env.sides.items()}
        return dict(cycle=env.cycle, stats=stats,
                    ports={ep: port.snapshot() for ep, port in env.wire.ports.items()},
                    delivered=dict(env.scoreboard.delivered))

    async def start(self):
        self.first = await self.snapshot()

    async def stop(self):
        self.last = await self.snapshot()
        self.cycles = self.last["cycle"] - self.first["cycle"]
        self.rows = {(src, dst): self.direction(src, dst) for src, dst in DIRECTIONS}
        return self.rows

    def direction(self, src, dst):
        first, last, cycles = self.first, self.last, self.cycles

        def port(snap, ep, key):
            return snap["ports"][ep][key]

        def delta(ep, key):
            return port(last, ep, key) - port(first, ep, key)

        def stat(ep, index):
            return last["stats"][ep][index] - first["stats"][ep][index]

        flits = port(last, src, "sent_flits") - port(first, src, "sent_flits")
        kinds = {stat_check.KIND_NEW: flits[stat_check.KIND_NEW],
                 stat_check.KIND_RETX: flits[stat_check.KIND_RETX]}
        kinds.update({kind: flits[kind] for kind in CONTROL_KINDS})
        rates = {kind: count / cycles for kind, count in kinds.items()}
        rates["idle"] = 1 - sum(rates.values())
        new_packets = delta(src, "new_data")
        replies = port(last, dst, "sent") - port(first, dst, "sent")
        return dict(
            delivered=(last["delivered"][dst] - first["delivered"][dst]) / cycles,
            flits=rates,
            events_per_packet=delta(src, "new_events") / new_packets if new_packets else 0.0,
            naks=replies[TYPE_NAK],
            expiries=stat(src, STAT_TIMEOUTS),
            paused_expiries=stat(src, STAT_PAUSED),
            failures=stat(src, STAT_FAILURES),
            rnrs=replies[TYPE_RNR],
            refusals=stat(dst, STAT_NO_ROOM),
            corrupted=delta(dst, "bad"),
        )

    def text(self, title):
        lines = [f"{title} ({self.cycles} cycles)",
                 f"{'':<28}" + "".join(f"{f'{s} to {d}':>12}" for s, d in DIRECTIONS)]

        def row(name, values, form):
            lines.append(f"{name:<28}" + "".join(f"{v:>12{form}}" for v in values))

        rows = [self.rows[d] for d in DIRECTIONS]
        row("delivered events/cycle", [r["delivered"] for r in rows], ".3f")
        for kind in rows[0]["flits"]:
            if kind == "idle" or any(r["flits"][kind] for r in rows):
                row(f"flits/cycle {kind}", [r["flits"][kind] for r in rows], ".4f")
        row("events per data packet", [r["events_per_packet"] for r in rows], ".2f")
        for name, key in (("NAKs", "naks"), ("expiries", "expiries"),
                          ("expiries while paused", "paused_expiries"), ("RNRs", "rnrs"),
                          ("refusals", "refusals"), ("stream failures", "failures"),
                          ("corrupted packets in", "corrupted")):
            row(name, [r[key] for r in rows], "d")
        return "\n".join(lines)


class OccupancyProbe:
    """Reorder buffer occupancy of both instances over the window, read through FREE,
    RELEASE_TICK and the statistics, beside the events per bin that the wire shows.

    Events held per bin count each data packet once, from its first intact arrival until its
    tick is delivered, so a refused packet counts from its first try and the figure is an upper
    bound while packets are refused."""

    def __init__(self, env):
        self.env = env
        self.samples = []
        self.arrived_keys = set()
        self.held = {ep: {} for ep in env.sides}
        self.sends = {}
        self.recovery = []
        self.tclose = {}
        self.tclose_latency = {ep: [] for ep in env.sides}
        env.router.on_sent.append(self.sent)
        env.router.on_arrived.append(self.arrived)

    def sent(self, src, pkt, cycle):
        if pkt.ptype == TYPE_DATA:
            h = pkt.header
            self.sends.setdefault((src, h["core"], h["seq"]), []).append(cycle)

    def pulse_of(self, tick):
        """Cycle of the pulse that began tick, from the periodic tick driver."""
        env = self.env
        current = env.next_tick - 1 - env.tick_period
        return current - ((env.tick_number - tick) % 65536) * env.tick_period

    def arrived(self, dst, pkt, edge):
        if pkt.errors:
            return
        src = pkt.header["src"]
        if pkt.ptype == TYPE_DATA:
            key = (src, pkt.header["core"], pkt.header["seq"])
            if key in self.arrived_keys:
                return
            self.arrived_keys.add(key)
            sends = self.sends.get(key, [])
            if len(sends) > 1:
                self.recovery.append(edge - sends[0] - HALF_ROUND_TRIP)
            bins = self.held[dst]
            for event in pkt.events:
                tick = event_tick(event)
                bins[tick] = bins.get(tick, 0) + 1
        elif pkt.ptype == TYPE_TCLOSE:
            tick = pkt.body["tick"]
            if (dst, tick) not in self.tclose:
                self.tclose[(dst, tick)] = edge
                # tick t ends at the pulse that begins t + 1
                self.tclose_latency[dst].append(edge - self.pulse_of((tick + 1) % 65536))

    def bins(self, ep):
        delivered = self.env.scoreboard.delivered_at[ep]
        bins = self.held[ep]
        for tick in [t for t in bins if t in delivered]:
            del bins[tick]
        return {t: n for t, n in sorted(bins.items())}

    async def sample(self):
        env = self.env
        row = {"cycle": env.cycle}
        for ep, side in env.sides.items():
            free = await side.read(REG_FREE)
            release = await side.read(REG_RELEASE_TICK) & 0xFFFF
            stats = await env.read_stats(side, (STAT_OUTSIDE, STAT_NO_ROOM, STAT_RNR_SENT,
                                                STAT_RNR_RECEIVED))
            bins = self.bins(ep)
            row[ep] = dict(free=free >> 16 & 0x3FF, release=release, stats=stats,
                           events=sum(bins.values()),
                           blocks=sum(-(-n // BLOCK_EVENTS) for n in bins.values()),
                           bins=len(bins))
        self.samples.append(row)

    async def run(self, cycles):
        end = self.env.cycle + cycles
        while self.env.cycle < end:
            await self.sample()
            await self.env.cycles(PROBE_POLL)
        await self.sample()

    def need(self, ep, tick_period):
        """Blocks that the traffic needs: INGRESS_RATE events per cycle over the lead less half a
        tick, the tick-close latency, the one-way delay and the loss recovery, plus one partly
        filled block per bin."""
        latency = self.tclose_latency[ep]
        recovery = self.recovery
        tcl = sum(latency) / len(latency) if latency else 0.0
        rec = sum(recovery) / len(recovery) if recovery else 0.0
        span = (LEAD_TICKS - 0.5) * tick_period + tcl + HALF_ROUND_TRIP + rec
        events = INGRESS_RATE * span
        bins = max((row[ep]["bins"] for row in self.samples), default=0)
        return dict(tcl=tcl, tcl_max=max(latency, default=0), recovery=rec,
                    recovery_max=max(recovery, default=0), span=span, events=events,
                    blocks=events / BLOCK_EVENTS + bins)

    def text(self, tick_period=TICK_PERIOD):
        first, last = self.samples[0], self.samples[-1]
        interval = (last["cycle"] - first["cycle"]) / max(1, len(self.samples) - 1)
        lines = [f"reorder buffer occupancy, sampled every {interval:.0f} cycles (held: blocks "
                 "for the events per bin seen on the wire, rounded up per bin)",
                 f"{'cycle':>8}" + "".join(
                     f"{f'{ep} free':>9}{f'{ep} held':>9}{f'{ep} R':>7}{f'{ep} refused':>11}"
                     f"{f'{ep} RNRs':>8}" for ep in self.env.sides)]
        step = max(1, len(self.samples) // PROBE_ROWS)
        for row in self.samples[::step]:
            cells = ""
            for ep in self.env.sides:
                r = row[ep]
                cells += (f"{r['free']:>9}{r['blocks']:>9}{r['release']:>7}"
                          f"{r['stats'][STAT_NO_ROOM] - first[ep]['stats'][STAT_NO_ROOM]:>11}"
                          f"{r['stats'][STAT_RNR_SENT] - first[ep]['stats'][STAT_RNR_SENT]:>8}")
            lines.append(f"{row['cycle']:>8}{cells}")
        for ep in self.env.sides:
            free = [row[ep]["free"] for row in self.samples]
            held = [row[ep]["blocks"] for row in self.samples]
            need = self.need(ep, tick_period)
            s0, s1 = first[ep]["stats"], last[ep]["stats"]
            lines += [
                f"into {ep}: free blocks min {min(free)} mean {sum(free) / len(free):.0f} max "
                f"{max(free)} of {ROB_BLOCKS} (RNR below {RNR_THRESHOLD}, reserve {ROB_RESERVE}); "
                f"blocks held on the wire mean {sum(held) / len(held):.0f} max {max(held)}",
                f"  refusals for room {s1[STAT_NO_ROOM] - s0[STAT_NO_ROOM]}, outside the window "
                f"{s1[STAT_OUTSIDE] - s0[STAT_OUTSIDE]}, RNRs sent {s1[STAT_RNR_SENT] - s0[STAT_RNR_SENT]}, "
                f"received {s1[STAT_RNR_RECEIVED] - s0[STAT_RNR_RECEIVED]}",
                f"  need: {INGRESS_RATE} events/cycle x ({LEAD_TICKS - 0.5:.1f} ticks + tick-close "
                f"latency {need['tcl']:.0f} (max {need['tcl_max']}) + one-way {HALF_ROUND_TRIP} + "
                f"loss recovery {need['recovery']:.0f} (max {need['recovery_max']})) = "
                f"{need['events']:.0f} events, {need['blocks']:.0f} blocks"]
        return "\n".join(lines)


async def goodput_run(dut, name, seed, window, lossy=True, busy_b=None, title=None,
                      watch=None):
    """Both instances offer above the link rate for a window; returns the report rows, which
    also go to build/results/goodput_NAME.txt.

    watch, when given, is built from the environment before the window and its run(cycles)
    is awaited in place of the window; it must sample watcher.probe as it goes. Without a
    watcher the occupancy probe runs the window."""
    env = await bring_up(dut, seed=seed, layout=False, period=TICK_PERIOD,
                         faults=link_faults(lossy))
    if busy_b is not None:
        env.random_ready(env.b, busy_b)
    watcher = watch(env) if watch else None
    probe = OccupancyProbe(env)
    done = []
    feeder = cocotb.start_soon(feed(env, lambda: done))
    env.a.p_valid = env.b.p_valid = 1.0
    await env.cycles(WARM_UP)
    report = Report(env)
    await report.start()
    # the watcher samples the probe itself, so that two readers never share the APB port
    if watcher:
        watcher.probe = probe
        await watcher.run(window)
    else:
        await probe.run(window)
    rows = await report.stop()
    done.append(True)
    await feeder
    text = report.text(title)
    if watcher:
        text += "\n" + watcher.text()
    text += "\n" + probe.text()
    record(text, f"goodput_{name}.txt")
    await env.drain(limit=400000)
    await env.check_counters()
    return env, rows, watcher


def assert_goodput(rows):
    short = {f"into {dst}": round(rows[(src, dst)]["delivered"], 3) for src, dst in DIRECTIONS
             if rows[(src, dst)]["delivered"] < GOODPUT_TARGET}
    assert not short, f"goodput {short} events per cycle, target {GOODPUT_TARGET} into each"
