import cocotb
from cocotb.triggers import RisingEdge

from dv.env import stats as stat_check
from dv.env.network import ChannelFaults
from dv.env.pair_env import EP_A, EP_B, GROUP_TO_A, GROUP_TO_B, bring_up
from dv.model.codec import TYPE_DATA, TYPE_NAK, TYPE_NAMES, TYPE_RNR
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
STAT_NO_ROOM = 20
STAT_FAILURES = 37
STAT_PAUSED = 43
WATCHED = (STAT_NO_ROOM, STAT_TIMEOUTS, STAT_FAILURES, STAT_PAUSED)

CONTROL_KINDS = [TYPE_NAMES[t] for t in sorted(TYPE_NAMES) if t != TYPE_DATA]
DIRECTIONS = ((EP_A, EP_B), (EP_B, EP_A))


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


async def goodput_run(dut, name, seed, window, lossy=True, busy_b=None, title=None,
                      watch=None):
    """Both instances offer above the link rate for a window; returns the report rows, which
    also go to build/results/goodput_NAME.txt.

    watch, when given, is built from the environment before the window and its run(cycles)
    is awaited in place of the window."""
    env = await bring_up(dut, seed=seed, layout=False, period=TICK_PERIOD,
                         faults=link_faults(lossy))
    if busy_b is not None:
        env.random_ready(env.b, busy_b)
    watcher = watch(env) if watch else None
    done = []
    feeder = cocotb.start_soon(feed(env, lambda: done))
    env.a.p_valid = env.b.p_valid = 1.0
    await env.cycles(WARM_UP)
    report = Report(env)
    await report.start()
    if watcher:
        await watcher.run(window)
    else:
        await env.cycles(window)
    rows = await report.stop()
    done.append(True)
    await feeder
    text = report.text(title)
    if watcher:
        text += "\n" + watcher.text()
    record(text, f"goodput_{name}.txt")
    await env.drain(limit=400000)
    await env.check_counters()
    return env, rows, watcher


def assert_goodput(rows):
    short = {f"into {dst}": round(rows[(src, dst)]["delivered"], 3) for src, dst in DIRECTIONS
             if rows[(src, dst)]["delivered"] < GOODPUT_TARGET}
    assert not short, f"goodput {short} events per cycle, target {GOODPUT_TARGET} into each"
