import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

STREAMS = 64
STEP = 8
# head read, head buffer and the due queue, one cycle more each for a busy head or link port
FIXED_LATENCY = 5
# one cycle for each stream walked ahead of it, one more where the walk moves to the next slot
PER_STREAM = 2
TIME_MASK = (1 << 22) - 1
# insertions further ahead are clamped, 1,024 - 128 slots of 8 cycles
MAX_AHEAD = (1024 - 128) * STEP


class WheelModel:
    """Deadlines as the send contexts keep them, with the wheel seen only through its ports."""

    def __init__(self, log, base_range, rng, check_latency=True):
        self.check_latency = check_latency
        self.log = log
        self.rng = rng
        self.base_range = base_range
        self.active = [False] * STREAMS
        self.deadline = [0] * STREAMS
        self.timeout = [0] * STREAMS
        self.base = [rng.randint(*base_range) for _ in range(STREAMS)]
        self.on_wheel = [False] * STREAMS
        self.last_insert = [0] * STREAMS
        self.pushed_at = [0] * STREAMS
        self.inserts = []
        self.history = []
        self.push_times = []
        self.last_pop = -100
        self.burst = 0
        self.expiries = 0
        self.checks = 0
        self.worst = 0
        self.errors = []

    def insert(self, stream, when):
        assert not self.on_wheel[stream]
        self.on_wheel[stream] = True
        self.last_insert[stream] = when
        self.inserts.append((stream, when & TIME_MASK))

    def arm(self, stream, now):
        self.active[stream] = True
        self.timeout[stream] = self.base[stream]
        self.deadline[stream] = now + self.base[stream]
        if not self.on_wheel[stream]:
            self.insert(stream, now + self.base[stream])

    def rearm(self, stream, now):
        self.timeout[stream] = self.base[stream]
        self.deadline[stream] = now + self.base[stream]

    def cancel(self, stream):
        self.active[stream] = False

    def due(self, stream, now):
        self.checks += 1
        if not self.on_wheel[stream]:
            self.errors.append(f"stream {stream} came off the wheel at {now} but was not on it")
            return
        self.on_wheel[stream] = False
        when, pushed = self.last_insert[stream], self.pushed_at[stream]
        if when - pushed <= MAX_AHEAD and now < when:
            self.errors.append(f"stream {stream} checked at {now}, before its time {when}")
        # streams walked just before this one, in its slot or in slots the walk ran late for
        if now - self.last_pop <= 6:
            self.burst += 1
        else:
            self.burst = 0
        self.last_pop = now
        ahead_of_it = self.burst
        if not self.active[stream]:
            return
        deadline = self.deadline[stream]
        base = self.base[stream]
        if deadline > now:
            self.insert(stream, min(deadline, now + base))
            return
        late = now - deadline
        # an insertion takes the head or link port for a cycle
        pushed = sum(1 for t in self.push_times if t >= deadline)
        bound = STEP + FIXED_LATENCY + PER_STREAM * ahead_of_it + pushed
        self.worst = max(self.worst, late)
        self.expiries += 1
        if self.check_latency and late > bound:
            self.errors.append(
                f"stream {stream} expired {late} cycles after its deadline {deadline} (bound {bound}, "
                f"inserted {self.last_insert[stream]})"
            )
        self.timeout[stream] = min(self.timeout[stream] * 2, base << 7)
        self.deadline[stream] = now + self.timeout[stream]
        self.insert(stream, now + base)

    def lost(self, now, slack):
        for s in range(STREAMS):
            if self.active[s] and now > self.deadline[s] + slack:
                return s
        return None


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 1, unit="ns").start(start_high=False))
    dut.rst_ni.value = 0
    dut.enable_i.value = 0
    dut.ins_valid_i.value = 0
    dut.flush_i.value = 0
    dut.inject_i.value = 0
    dut.ins_stream_i.value = 0
    dut.ins_time_i.value = 0
    dut.due_ready_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    while not int(dut.init_done_o.value):
        await RisingEdge(dut.clk_i)
    dut.enable_i.value = 1


async def drive(dut, model, cycles, rng, arm_p, rearm_p, cancel_p, ready_p, check_latency):
    """Drive on the falling edge. A transfer happens at the next rising edge."""
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        now = int(dut.now_o.value)

        ready = 1 if rng.random() < ready_p else 0
        if ready and int(dut.due_valid_o.value):
            stream = int(dut.due_stream_o.value)
            # the transfer happens at the next edge, one cycle later
            model.history.append((now, "pop", stream, 0))
            model.due(stream, now + 1)
        dut.due_ready_i.value = ready

        for s in range(STREAMS):
            r = rng.random()
            if not model.active[s]:
                if r < arm_p:
                    model.arm(s, now + 1)
            elif r < cancel_p:
                model.cancel(s)
            elif r < cancel_p + rearm_p:
                model.rearm(s, now + 1)

        if model.inserts and int(dut.ins_ready_o.value):
            stream, when = model.inserts.pop(0)
            model.history.append((now, "push", stream, when))
            model.push_times.append(now)
            model.pushed_at[stream] = now
            if len(model.push_times) > 64:
                model.push_times.pop(0)
            dut.ins_valid_i.value = 1
            dut.ins_stream_i.value = stream
            dut.ins_time_i.value = when
        else:
            dut.ins_valid_i.value = 0

        if check_latency:
            slack = STEP + FIXED_LATENCY + 2 * STREAMS + 16
        else:
            slack = 4 * STEP * STREAMS
        lost = model.lost(now, slack)
        if lost is not None:
            model.errors.append(f"stream {lost} missed its deadline {model.deadline[lost]} (now {now})")
        if model.errors:
            for h in model.history[-40:]:
                dut._log.info(str(h))
            break
    await FallingEdge(dut.clk_i)
    dut.ins_valid_i.value = 0
    dut.flush_i.value = 0
    dut.inject_i.value = 0
    dut.due_ready_i.value = 0


@cocotb.test()
async def random_deadlines(dut):
    """Arm, re-arm and cancel at random with short timeouts: every expiry on time."""
    rng = random.Random(11)
    await start(dut)
    model = WheelModel(dut._log, (60, 600), rng)
    await drive(dut, model, 20000, rng, 0.002, 0.002, 0.001, 1.0, True)
    dut._log.info(f"checks {model.checks} expiries {model.expiries} worst lateness {model.worst}")
    assert not model.errors, model.errors[:5]
    assert model.expiries > 500


@cocotb.test()
async def acknowledged_streams(dut):
    """Streams whose deadline keeps moving out are re-inserted and never fire."""
    rng = random.Random(12)
    await start(dut)
    model = WheelModel(dut._log, (100, 300), rng)
    await drive(dut, model, 6000, rng, 0.05, 0.05, 0.0, 1.0, True)
    assert not model.errors, model.errors[:5]
    assert model.checks > 100


@cocotb.test()
async def long_timeouts(dut):
    """Timeouts beyond the wheel horizon and slow draining of the due queue."""
    rng = random.Random(13)
    await start(dut)
    model = WheelModel(dut._log, (3000, 12000), rng, check_latency=False)
    await drive(dut, model, 40000, rng, 0.002, 0.0001, 0.0002, 0.5, False)
    dut._log.info(f"checks {model.checks} expiries {model.expiries} worst lateness {model.worst}")
    assert not model.errors, model.errors[:5]
    assert model.expiries > 20


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with streams on the wheel, then an insertion in the first cycle after init."""
    rng = random.Random(14)
    await start(dut)
    model = WheelModel(dut._log, (100, 600), rng)
    await drive(dut, model, 3000, rng, 0.004, 0.002, 0.001, 1.0, True)
    assert not model.errors, model.errors[:5]
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.enable_i.value = 0
    while not int(dut.init_done_o.value):
        await RisingEdge(dut.clk_i)
    dut.enable_i.value = 1
    await FallingEdge(dut.clk_i)
    assert int(dut.now_o.value) <= 1
    model = WheelModel(dut._log, (100, 600), rng)
    for s in range(8):
        model.arm(s, int(dut.now_o.value) + 1)
    await drive(dut, model, 3000, rng, 0.004, 0.002, 0.001, 1.0, True)
    assert not model.errors, model.errors[:5]
    assert model.expiries > 10


@cocotb.test()
async def flush_drops_everything(dut):
    """A flush drops the lists and both queues, and insertions after it are checked as usual."""
    await start(dut)
    due = []

    async def cycle(ins=None, flush=0, ready=1):
        await FallingEdge(dut.clk_i)
        now = int(dut.now_o.value)
        if ready and int(dut.due_valid_o.value):
            due.append((now, int(dut.due_stream_o.value)))
        dut.due_ready_i.value = ready
        dut.flush_i.value = flush
        if ins is None:
            dut.ins_valid_i.value = 0
        else:
            dut.ins_valid_i.value = 1
            dut.ins_stream_i.value = ins[0]
            dut.ins_time_i.value = (now + ins[1]) & TIME_MASK
        return now

    while not int(dut.ins_space_o.value):
        await cycle()
    for stream in range(8):
        await cycle(ins=(stream, 40 + 3 * stream))
    await cycle()
    # some streams are due and queued while the flush comes, none may leave after it
    for _ in range(60):
        await cycle(ready=0)
    shown = int(dut.due_valid_o.value)
    flushed_at = await cycle(flush=1, ins=(9, 10), ready=0)
    for _ in range(100):
        await cycle()
    # a due stream already shown stays until it is taken, the rest are dropped
    assert shown and len(due) == 1, due
    due.clear()
    start_at = await cycle(ins=(12, 30))
    for _ in range(60):
        await cycle()
    assert [s for _, s in due] == [12]
    assert start_at + 30 <= due[0][0] <= start_at + 30 + 20, (start_at, due)
    assert flushed_at < start_at


async def flush_pair(dut, rng, gap):
    """Fill both queues, flush, insert for gap cycles, flush again, then insert afresh. Only the
    streams inserted after the second flush, and a due stream shown through it, may come off."""
    due = []

    async def cycle(ins=None, flush=0, ready=1):
        await FallingEdge(dut.clk_i)
        now = int(dut.now_o.value)
        if ready and int(dut.due_valid_o.value):
            due.append((now + 1, int(dut.due_stream_o.value)))
        dut.due_ready_i.value = ready
        dut.flush_i.value = flush
        if ins is None or not int(dut.ins_ready_o.value):
            dut.ins_valid_i.value = 0
            return now, False
        dut.ins_valid_i.value = 1
        dut.ins_stream_i.value = ins[0]
        dut.ins_time_i.value = (now + ins[1]) & TIME_MASK
        return now, True

    # due streams held back in the due queue and the walk
    for stream in range(6):
        await cycle(ins=(stream, 12), ready=0)
    for _ in range(40):
        await cycle(ready=0)
    # insertions into one slot take two cycles each, so the insertion queue fills
    for stream in range(6, 14):
        await cycle(ins=(stream, 300), ready=0)
    assert int(dut.due_valid_o.value), "no due stream shown before the flush"

    await cycle(flush=1, ready=0)
    late = 20
    for k in range(gap):
        await cycle(ins=(late + k, 200 + 8 * k) if rng.random() < 0.7 else None,
                    ready=1 if rng.random() < 0.3 else 0)
    before = len(due)
    await cycle(flush=1, ready=0)
    # a stream shown in the cycle of the flush is kept until it is taken
    await ReadOnly()
    kept = int(dut.due_valid_o.value)
    kept_stream = int(dut.due_stream_o.value)
    del due[:before]

    expected = {}
    for stream in range(40, 48):
        for _ in range(20):
            now, taken = await cycle(ins=(stream, 30 + 5 * (stream - 40)), ready=rng.random() < 0.8)
            if taken:
                expected[stream] = now + 1 + 30 + 5 * (stream - 40)
                break
        else:
            raise AssertionError(f"insertion of {stream} not taken")
    for _ in range(200):
        await cycle()
    got = [s for _, s in due]
    want = sorted(expected) + ([kept_stream] if kept else [])
    assert sorted(got) == sorted(want), (gap, got, want)
    for when, stream in due:
        if stream in expected:
            assert expected[stream] <= when <= expected[stream] + STEP + 20, (gap, stream, when,
                                                                              expected[stream])
    return kept


@cocotb.test()
async def flushes_in_a_row(dut):
    """Second flushes while entries of the first are still queued, back to back and a few cycles
    apart: nothing queued before either flush comes back."""
    rng = random.Random(15)
    await start(dut)
    kept = 0
    for gap in (0, 0, 1, 2, 3, 4, 6, 9, 12):
        kept += await flush_pair(dut, rng, gap)
    assert kept, "no due stream was shown through a second flush"
