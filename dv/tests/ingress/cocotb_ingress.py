import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ingress_model import (
    DROP_DISABLED,
    DROP_POLICE,
    DROP_RANGE,
    MarkerOrder,
    Policer,
    check_event,
    pack_event,
    unpack_event,
)

LANES = 2
TICK_W = 16
EVENT_W = 64
WATCHDOG = 200_000


def police_off():
    return {"enable": 0, "peak_depth": 0, "burst": 0, "peak_rate": 0, "sustained_rate": 0}


class Env:
    """Drives the unit one cycle at a time and checks it against a model of its specification."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.n = len(dut.ev_ready_o)
        self.core_w = max(1, (self.n - 1).bit_length())
        self.cycle = 0
        # stimulus
        self.rst_n = 0
        self.init_done = 0
        self.cfg_enable = 1
        self.local_ep = 0x2D
        self.core_enable = (1 << self.n) - 1
        self.police = [police_off() for _ in range(self.n)]
        self.valid = 0
        self.data = [None] * self.n
        self.tick = 0
        self.tick_num = 0
        self.out_ready = 0
        self.offer = None
        self.ready_policy = lambda: 3
        self.written = {}
        self.reset_model()

    def reset_model(self):
        self.cur_tick = 0
        self.tick_seen = False
        self.policers = [Policer() for _ in range(self.n)]
        self.expected = [deque() for _ in range(self.n)]
        self.order = MarkerOrder()
        self.drops_due = None
        self.accepted_due = 0
        self.undropped = 0
        self.stored = 0
        self.dropped = [0, 0, 0]
        self.valid = 0
        self.freed_expected = 0
        self.entries_out = 0
        self.port_out = []
        self.ready_low = [0] * self.n
        self.max_ready_low = 0

    # inputs

    def set(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def apply_inputs(self):
        self.set("rst_ni", self.rst_n)
        self.set("init_done_i", self.init_done)
        self.set("cfg_enable_i", self.cfg_enable)
        self.set("cfg_local_ep_i", self.local_ep)
        self.set("cfg_core_enable_i", self.core_enable)
        for field, width in (
            ("enable", 1),
            ("peak_depth", 8),
            ("burst", 12),
            ("peak_rate", 16),
            ("sustained_rate", 16),
        ):
            value = 0
            for c in reversed(range(self.n)):
                value = (value << width) | self.police[c][field]
            self.set(f"police_{field}_i", value)
        self.set("tick_i", self.tick)
        self.set("tick_num_i", self.tick_num)
        self.set("ev_valid_i", self.valid)
        packed = 0
        for c in reversed(range(self.n)):
            packed = (packed << EVENT_W) | (pack_event(self.data[c]) if self.data[c] else 0)
        self.set("ev_data_i", packed)
        self.set("out_ready_i", self.out_ready)

    def random_event(self, ahead=None):
        if ahead is None:
            ahead = self.rng.randint(1, 63)
        return {
            "chip": self.rng.getrandbits(4),
            "core": self.rng.getrandbits(7),
            "neuron": self.rng.getrandbits(14),
            "tick": (self.cur_tick + ahead) & 0xFFFF,
            "payload": self.rng.getrandbits(8),
            "flags": self.rng.getrandbits(15),
        }

    # one cycle

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"
        if self.offer:
            self.offer(self)
        self.out_ready = self.ready_policy()
        assert self.out_ready in (0, 1, 3)
        self.apply_inputs()
        await ReadOnly()
        dut = self.dut

        # tick state seen at the ports
        assert int(dut.tick_seen_o.value) == int(self.tick_seen), self.cycle
        if self.tick_seen:
            assert int(dut.cur_tick_o.value) == self.cur_tick, self.cycle

        ready = int(dut.ev_ready_o.value)
        if not (self.init_done and self.tick_seen):
            assert ready == 0, f"ready before init and tick at cycle {self.cycle}"
        # a port that dropped its event last cycle is empty again
        assert ready & self.freed_expected == self.freed_expected, self.cycle
        for c in range(self.n):
            if (ready >> c) & 1:
                self.ready_low[c] = 0
            elif self.init_done and self.tick_seen:
                self.ready_low[c] += 1
                self.max_ready_low = max(self.max_ready_low, self.ready_low[c])

        # drops and count of the previous cycle
        drop_valid = int(dut.core_drop_valid_o.value)
        drop_cause = int(dut.core_drop_cause_o.value)
        expected_drops = self.drops_due or {}
        expected_mask = sum(1 << c for c in expected_drops)
        assert drop_valid == expected_mask, f"drops {drop_valid:x} expected {expected_mask:x} at {self.cycle}"
        for c, cause in expected_drops.items():
            assert (drop_cause >> (2 * c)) & 3 == cause, f"cause at port {c} cycle {self.cycle}"
        assert int(dut.accepted_o.value) == self.accepted_due, self.cycle

        # output lanes
        out_valid = int(dut.out_valid_o.value)
        assert out_valid in (0, 1, 3), out_valid
        moved = out_valid & self.out_ready
        if moved:
            markers = int(dut.out_marker_o.value)
            cores = int(dut.out_core_o.value)
            ticks = int(dut.out_emit_tick_o.value)
            events = int(dut.out_event_o.value)
            for lane in range(LANES):
                if (moved >> lane) & 1:
                    self.check_entry(
                        (markers >> lane) & 1,
                        (cores >> (lane * self.core_w)) & ((1 << self.core_w) - 1),
                        (ticks >> (lane * TICK_W)) & 0xFFFF,
                        (events >> (lane * EVENT_W)) & ((1 << EVENT_W) - 1),
                    )

        # acceptance, checked in order disabled, range, policer
        accepted = self.valid & ready
        drops = {}
        stored = 0
        takes = [False] * self.n
        for c in range(self.n):
            if not (accepted >> c) & 1:
                continue
            ev = self.data[c]
            enabled = self.cfg_enable and (self.core_enable >> c) & 1
            cause = check_event(enabled, ev["tick"], self.cur_tick, self.policers[c].conforms(self.police[c]))
            if cause is None:
                takes[c] = True
                stored += 1
                entry = dict(ev)
                entry["chip"] = self.local_ep >> 2
                entry["core"] = ((self.local_ep & 3) << 5) | c
                self.expected[c].append((pack_event(entry), self.cur_tick, self.order.store(self.cycle)))
            else:
                drops[c] = cause
                self.dropped[cause] += 1
            self.valid &= ~(1 << c)
            self.data[c] = None
        for c in range(self.n):
            self.policers[c].step(self.police[c], takes[c])
        self.stored += stored
        self.drops_due = drops
        self.accepted_due = stored
        self.freed_expected = sum(1 << c for c in drops)

        # tick pulse, the first one owes no marker
        if self.tick:
            if self.tick_seen:
                self.order.pulse(self.cycle, self.cur_tick)
            self.cur_tick = self.tick_num
            self.tick_seen = True
        return accepted, drops

    def check_entry(self, marker, core, emit_tick, event):
        if marker:
            assert core == 0 and event == 0
            self.order.marker_out(emit_tick, self.cycle)
            return
        assert self.expected[core], f"unexpected entry from port {core} at {self.cycle}: {unpack_event(event)}"
        want, stamp, epoch = self.expected[core].popleft()
        assert event == want, f"port {core}: got {unpack_event(event)} expected {unpack_event(want)}"
        assert emit_tick == stamp, (core, emit_tick, stamp)
        self.order.event_out(epoch, self.cycle)
        self.entries_out += 1
        self.port_out.append(core)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=2000):
        self.offer = None
        self.valid = 0
        self.ready_policy = lambda: 3
        for _ in range(limit):
            await self.step()
            if not any(self.expected) and self.order.done():
                return
        raise AssertionError("queue did not drain: " + str([len(q) for q in self.expected]))

    async def start(self, tick_num=0x100, init_delay=3):
        self.rst_n = 0
        self.init_done = 0
        self.tick = 0
        await self.run(3)
        self.rst_n = 1
        await self.run(init_delay)
        self.init_done = 1
        await self.pulse(tick_num)

    async def pulse(self, tick_num):
        self.tick = 1
        self.tick_num = tick_num & 0xFFFF
        await self.step()
        self.tick = 0


def bernoulli_offers(p, ahead=None):
    def offer(env):
        for c in range(env.n):
            if not (env.valid >> c) & 1 and env.rng.random() < p:
                env.valid |= 1 << c
                env.data[c] = env.random_event(ahead() if ahead else None)

    return offer


async def setup(dut, seed):
    Clock(dut.clk_i, 2, unit="ns").start(start_high=False)
    env = Env(dut, seed)
    await env.start()
    return env


def legal_ready(env):
    r = env.rng.random()
    return 3 if r < 0.5 else (1 if r < 0.8 else 0)


@cocotb.test()
async def traffic_with_ticks(dut):
    """Random traffic, backpressure, ticks every few hundred cycles, drops by range and enable."""
    env = await setup(dut, 11)
    env.ready_policy = lambda: legal_ready(env)

    def ahead():
        r = env.rng.random()
        if r < 0.04:
            return env.rng.choice((0, 64, 65, 0xFFFF, 0x8000))
        return env.rng.randint(1, 63)

    env.offer = bernoulli_offers(0.08, ahead)
    tick = 0x100
    for phase in range(24):
        if phase == 8:
            env.core_enable &= ~0x00F0_0005
        if phase == 14:
            env.cfg_enable = 0
        if phase == 15:
            env.cfg_enable = 1
            env.core_enable = (1 << env.n) - 1
        if phase == 18:
            env.local_ep = 0x12
        await env.run(env.rng.randint(150, 400))
        tick += 1 if phase != 20 else 7
        await env.pulse(tick)
    await env.drain()
    assert env.dropped[DROP_RANGE] > 20 and env.dropped[DROP_DISABLED] > 20, env.dropped
    assert len(env.order.out) == len(env.order.ticks) == 24
    dut._log.info(
        "stored %d, dropped range %d disabled %d, markers %d",
        env.stored,
        env.dropped[DROP_RANGE],
        env.dropped[DROP_DISABLED],
        len(env.order.out),
    )


@cocotb.test()
async def full_load_starvation(dut):
    """Every port offers in every cycle and the read side drains two per cycle."""
    env = await setup(dut, 12)
    env.offer = bernoulli_offers(1.0)
    await env.run(3000)
    await env.drain()
    # A waiting register is taken before any other register is taken twice. At two grants per
    # cycle that is at most n / 2 cycles without ready. The bounds checked are the looser ones of
    # the specification, n cycles and 2n other entries.
    last = {}
    worst = 0
    for index, core in enumerate(env.port_out):
        if core in last:
            worst = max(worst, index - last[core] - 1)
        last[core] = index
    dut._log.info("most other entries between two of one port %d, longest wait %d cycles", worst, env.max_ready_low)
    assert worst <= 2 * env.n, worst
    assert env.max_ready_low <= env.n, env.max_ready_low
    # the read side is the limit, so nearly two entries leave per cycle
    assert env.entries_out >= 2 * 3000 - 200, env.entries_out


@cocotb.test()
async def full_load_behind_port_registers(dut):
    """Every event pin offers in every cycle behind the block's port registers, which pass a port's
    event on two cycles after its ready ahead, and the read side takes two entries per cycle."""
    env = await setup(dut, 31)
    ahead = deque([0, 0], maxlen=2)
    passed = 0

    # a pin is taken one cycle after its ready ahead, never twice in a row, and its event reaches
    # the unit one cycle later
    def offer(env):
        nonlocal passed
        due = ahead[0] & ~passed
        for c in range(env.n):
            if (due >> c) & 1:
                assert not (env.valid >> c) & 1, (c, env.cycle)
                env.valid |= 1 << c
                env.data[c] = env.random_event()
        passed = due

    env.offer = offer
    cycles = 2000
    start = env.entries_out
    for _ in range(cycles):
        await env.step()
        ahead.append(int(dut.u_dut.ready_ahead_o.value))
    rate = (env.entries_out - start) / cycles
    dut._log.info("%.3f entries per cycle over %d cycles", rate, cycles)
    assert rate >= 1.9, rate
    await env.drain()


# the concentrator decides two registers of a set in its first cycle (README, Known issues)
@cocotb.test(expect_fail=True)
async def eight_offers_at_once(dut):
    """After a long idle time, eight ports transfer in one cycle into an empty queue. Four are
    taken in the cycle after the transfer, so their ready returns two cycles after it, and the
    other four one cycle later."""
    env = await setup(dut, 24)
    env.ready_policy = lambda: 3
    await env.run(300)
    ports = list(range(0, env.n, max(1, env.n // 8)))[:8]
    for c in ports:
        env.valid |= 1 << c
        env.data[c] = env.random_event()
    accepted, _ = await env.step()
    assert accepted == sum(1 << c for c in ports), f"{accepted:x}"
    returned = {}
    for delay in range(1, 10):
        await env.step()
        ready = int(dut.ev_ready_o.value)
        for c in ports:
            if c not in returned and (ready >> c) & 1:
                returned[c] = delay
    delays = sorted(returned.values())
    dut._log.info("ready returned after %s cycles", delays)
    assert delays == [2] * 4 + [3] * 4, returned
    await env.drain()


@cocotb.test()
async def close_ticks(dut):
    """Tick pulses closer together than a full snapshot drains, under backpressure."""
    env = await setup(dut, 13)
    env.ready_policy = lambda: legal_ready(env)
    env.offer = bernoulli_offers(0.7)
    tick = 0x100
    for burst in range(6):
        await env.run(env.rng.randint(30, 200))
        for _ in range(env.rng.randint(2, 6)):
            tick += 1
            await env.pulse(tick)
            await env.run(env.rng.randint(0, 3))
    env.offer = None
    tick += 1
    await env.pulse(tick)
    await env.drain()
    assert env.order.done()
    dut._log.info(
        "markers %d, merged %d, stored %d", len(env.order.out), len(env.order.merged), env.stored
    )


@cocotb.test()
async def policer_random(dut):
    """Random arrivals and settings against the two-bucket model, with settings changed on the fly."""
    env = await setup(dut, 14)
    env.ready_policy = lambda: 3

    def random_settings():
        for c in range(env.n):
            env.police[c] = {
                "enable": int(env.rng.random() < 0.85),
                "peak_depth": env.rng.randint(0, 12),
                "burst": env.rng.randint(0, 40),
                "peak_rate": env.rng.choice((0, 1, env.rng.getrandbits(16), 0xFFFF, 0x8000)),
                "sustained_rate": env.rng.choice((0, 7, env.rng.getrandbits(14), 0x4000)),
            }

    random_settings()
    tick = 0x100
    for phase in range(12):
        env.offer = bernoulli_offers(env.rng.choice((0.05, 0.2, 0.6, 1.0)))
        await env.run(env.rng.randint(300, 800))
        if phase % 3 == 2:
            random_settings()
        if phase % 4 == 3:
            tick += 1
            await env.pulse(tick)
    await env.drain()
    assert env.dropped[DROP_POLICE] > 100, env.dropped
    dut._log.info("stored %d, policed %d", env.stored, env.dropped[DROP_POLICE])


@cocotb.test()
async def policer_burst(dut):
    """A full sustained bucket of depth B passes exactly B back-to-back events."""
    env = await setup(dut, 15)
    burst = 10
    # the caps are written while the policer is off, which holds the buckets full
    env.police[0] = {"enable": 0, "peak_depth": 255, "burst": burst, "peak_rate": 0xFFFF, "sustained_rate": 0}
    env.police[1] = {"enable": 0, "peak_depth": 3, "burst": 4095, "peak_rate": 0x2000, "sustained_rate": 0xFFFF}
    await env.run(2)
    env.police[0]["enable"] = 1
    env.police[1]["enable"] = 1
    await env.run(2)
    passed = {0: 0, 1: 0}
    policed = {0: 0, 1: 0}
    sent = {0: 0, 1: 0}

    def offer(env):
        for c in (0, 1):
            if not (env.valid >> c) & 1 and sent[c] < 16:
                env.valid |= 1 << c
                env.data[c] = env.random_event()
                sent[c] += 1

    env.offer = offer
    for _ in range(120):
        accepted, drops = await env.step()
        for c in (0, 1):
            if (accepted >> c) & 1:
                if c in drops:
                    assert drops[c] == DROP_POLICE
                    policed[c] += 1
                else:
                    passed[c] += 1
    await env.drain()
    dut._log.info("passed %s policed %s", passed, policed)
    assert passed[0] == burst and policed[0] == 16 - burst, (passed, policed)
    # the peak bucket of three tokens gains a token every eight cycles
    assert passed[1] >= 3 and policed[1] > 0, (passed, policed)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic, then an offer waiting for the first cycle that ports accept."""
    env = await setup(dut, 16)
    env.ready_policy = lambda: legal_ready(env)
    env.offer = bernoulli_offers(0.3)
    await env.run(500)
    await env.pulse(0x101)
    await env.run(37)

    env.offer = None
    env.reset_model()
    env.rst_n = 0
    env.init_done = 0
    for _ in range(4):
        await env.step()
        assert int(dut.ev_ready_o.value) == 0
        assert int(dut.out_valid_o.value) == 0
        assert int(dut.core_drop_valid_o.value) == 0
    env.rst_n = 1

    # the offer is up before init_done and the tick
    env.valid = 1 << 5
    env.data[5] = env.random_event(ahead=3)
    env.data[5]["tick"] = 0x203
    for _ in range(6):
        await env.step()
        assert int(dut.ev_ready_o.value) == 0
    env.init_done = 1
    await env.step()
    assert int(dut.ev_ready_o.value) == 0
    env.tick = 1
    env.tick_num = 0x200
    await env.step()
    env.tick = 0
    assert int(dut.ev_ready_o.value) == 0
    accepted, drops = await env.step()
    assert accepted == 1 << 5 and not drops, (accepted, drops)
    await env.drain()
    assert env.entries_out == 1


@cocotb.test()
async def short_resets_in_traffic(dut):
    """Resets of one to five cycles, falling half a cycle after an edge, with every port offering."""
    env = await setup(dut, 29)
    env.ready_policy = lambda: legal_ready(env)
    env.offer = bernoulli_offers(1.0, lambda: env.rng.randint(1, 8))
    tick = 0x100
    for width in (1, 2, 3, 4, 5, 1):
        await env.run(env.rng.randint(40, 120))
        tick += 1
        await env.pulse(tick)
        await env.run(env.rng.randint(2, 30))

        # the ports keep offering through the reset and after it
        env.reset_model()
        env.rst_n = 0
        env.init_done = 0
        await env.run(width)
        env.rst_n = 1
        await env.run(env.rng.randint(1, 4))
        env.init_done = 1
        await env.run(env.rng.randint(0, 3))
        tick += 1
        await env.pulse(tick)
        await env.run(20)
        assert env.stored > 0, f"nothing stored after the reset of {width} cycles"
    await env.run(100)
    await env.drain()


@cocotb.test()
async def stall_merges_markers(dut):
    """The queue stays full across 24 tick pulses, then drains, and the empty ticks merge."""
    env = await setup(dut, 17)
    env.offer = bernoulli_offers(1.0)
    env.ready_policy = lambda: 0
    await env.run(200)
    assert int(dut.ev_ready_o.value) == 0
    first_ended = env.cur_tick

    # Every register is full before the first pulse and nothing leaves, so no later tick has an
    # event. The marker of the second ended tick waits behind the first and takes every later one.
    tick = first_ended
    for _ in range(24):
        tick += 1
        await env.pulse(tick)
        await env.run(70)
        assert int(dut.ev_ready_o.value) == 0
    stall_ended = tick - 1
    stored_in_stall = env.stored

    env.ready_policy = lambda: 3
    for _ in range(2):
        await env.run(200)
        tick += 1
        await env.pulse(tick)
    await env.drain()

    ticks = env.order.ticks
    assert ticks[:24] == list(range(first_ended, stall_ended + 1)), [hex(t) for t in ticks]
    want = [first_ended, stall_ended, stall_ended + 1, stall_ended + 2]
    assert env.order.out_ticks() == want, [hex(t) for t in env.order.out_ticks()]
    assert env.order.merged == list(range(1, 23)), env.order.merged
    assert env.order.stamped[0] == stored_in_stall and not any(env.order.stamped[1:24])
    dut._log.info(
        "markers out %s, merged %d, stored %d",
        [hex(t) for t in env.order.out_ticks()],
        len(env.order.merged),
        env.stored,
    )


@cocotb.test()
async def slow_drain_holds_ports(dut):
    """The queue stays full and gives up an entry every 29 cycles across 30 tick pulses."""
    env = await setup(dut, 18)
    env.offer = bernoulli_offers(1.0)
    env.ready_policy = lambda: 1 if env.cycle % 29 == 0 else 0

    # Each entry read frees a register of the oldest tick, which refills in the current tick, so
    # every tick has events until the ports are held. The hold is internal and read through the
    # hierarchy only to show that the run reached it.
    held = 0
    tick = env.cur_tick
    for _ in range(30):
        for _ in range(81):
            await env.step()
            held += int(dut.u_dut.hold.value)
        tick += 1
        await env.pulse(tick)

    env.ready_policy = lambda: 3
    for _ in range(2):
        await env.run(300)
        tick += 1
        await env.pulse(tick)
    await env.drain(limit=5000)

    order = env.order
    assert len(order.out) + len(order.merged) == len(order.ticks) == 32
    assert held > 0 and order.merged, (held, order.merged)
    assert all(order.stamped[k] == 0 for k in order.merged)
    dut._log.info(
        "markers out %d, merged %d, cycles held %d, stored %d",
        len(order.out),
        len(order.merged),
        held,
        env.stored,
    )


@cocotb.test()
async def hold_for_owed_markers(dut):
    """A slow read side lets every tick owe a marker until the ports are held, then the read side
    resumes at two entries per cycle: how long the ports stay held, and no offer is lost."""
    env = await setup(dut, 19)
    env.offer = bernoulli_offers(1.0)
    env.ready_policy = lambda: 1 if env.cycle % 29 == 0 else 0
    pending = dut.u_dut.pending_count_q
    tick = env.cur_tick
    held_from = None
    for _ in range(12):
        for _ in range(81):
            await env.step()
            owed = int(pending.value)
            ready = int(dut.ev_ready_o.value)
            ahead = int(dut.u_dut.ready_ahead_o.value)
            if owed >= 7:
                assert ready == 0, f"ready with {owed} markers owed at cycle {env.cycle}"
                held_from = env.cycle if held_from is None else held_from
            if owed >= 6:
                assert ahead == 0 or int(dut.u_dut.marker_issue.value), (
                    f"ready ahead with {owed} markers owed at cycle {env.cycle}"
                )
        tick += 1
        await env.pulse(tick)
    assert held_from is not None, "the ports were never held"
    assert int(pending.value) >= 7

    # every register is full, so the first ready after the resume ends the hold
    env.ready_policy = lambda: 3
    resumed = env.cycle
    while True:
        await env.step()
        if int(dut.ev_ready_o.value):
            break
        assert env.cycle - resumed < 1000, "the hold did not end"
    release = env.cycle - resumed
    owed_at_release = int(pending.value)
    dut._log.info(
        "held from cycle %d over %d cycles, ready %d cycles after the resume with %d markers owed",
        held_from, resumed - held_from, release, owed_at_release,
    )
    assert owed_at_release < 7
    # the hold ends once two markers have left behind the queue and the registers of their ticks
    assert release <= (64 + 2 * env.n) // 2 + 16, release
    await env.run(300)
    tick += 1
    await env.pulse(tick)
    await env.drain(limit=5000)
    assert env.order.done()


def between_entries(env):
    """The most entries of other ports between two entries of one port."""
    last = {}
    worst = 0
    for index, core in enumerate(env.port_out):
        if core in last:
            worst = max(worst, index - last[core] - 1)
        last[core] = index
    return worst


async def phased_offers(dut, seed, period, cycles):
    """Port c raises offers only in cycles c modulo period and the read side takes two entries in
    every period-th cycle, so the credits come to one set in period. Returns the environment, the
    most entries of other ports between two of one port, and the waits of the ports."""
    env = await setup(dut, seed)

    def offer(env):
        for c in range(env.n):
            if c % period == env.cycle % period and not (env.valid >> c) & 1:
                env.valid |= 1 << c
                env.data[c] = env.random_event()

    env.offer = offer
    env.ready_policy = lambda: 3 if env.cycle % period == 0 else 0
    await env.run(cycles)
    waits = list(env.ready_low)
    await env.drain()
    counts = [env.port_out.count(c) for c in range(env.n)]
    worst = between_entries(env)
    dut._log.info(
        "entries per port %s, most other entries between two of one port %d, longest wait %d cycles",
        counts, worst, env.max_ready_low,
    )
    assert min(counts) > 0, f"ports never served: {[c for c in range(env.n) if not counts[c]]}"
    return env, worst, waits


# registers offered in one set sit out the next (README, Known issues)
@cocotb.test(expect_fail=True)
async def alternating_offers_starvation(dut):
    """Even ports offer in even cycles and odd ports in odd cycles, and the read side takes two
    entries in every other cycle. Every port must still be served, within the wait bound."""
    env, worst, waits = await phased_offers(dut, 20, 2, 4000)
    # A waiting register is taken after at most 2 (n - 1) other grants, the bound of the
    # specification. A port of this pattern offers again up to four cycles after its take, in
    # which at most eight more entries can be granted. At one entry per cycle on average that is
    # also the bound in cycles.
    assert worst <= 2 * (env.n - 1) + 8, worst
    assert env.max_ready_low <= 2 * (env.n - 1) + 8, (env.max_ready_low, waits)


@cocotb.test()
async def third_cycle_offers_starvation(dut):
    """Port c offers in cycles c modulo 3, and the read side takes two entries in every third
    cycle. Every port must be served within the wait bound."""
    env, worst, waits = await phased_offers(dut, 23, 3, 6000)
    # As above, with a port offering again up to six cycles after its take, in which at most
    # eight more entries can be granted at two in three cycles. Entries leave at two per three
    # cycles, which gives the bound in cycles.
    assert worst <= 2 * (env.n - 1) + 8, worst
    assert env.max_ready_low <= (2 * (env.n - 1) + 8) * 3 // 2, (env.max_ready_low, waits)
