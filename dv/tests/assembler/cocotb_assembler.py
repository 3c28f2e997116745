import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from asm_model import (
    COPY_W,
    NUM_SLOTS,
    AssemblerChecker,
    pack_copy,
)

WATCHDOG = 200_000
WINDOW_SLOTS = 4


class Bench:
    """Drives copies, models the slot free list and the retransmit memories."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.check = AssemblerChecker()
        self.queue = deque()  # (marker, stream, tick, event)
        self.free = deque()
        self.held = deque()  # slots closed, returned to the free list later
        self.cycle = 0
        self.slots_enabled = True
        self.row_policy = "always"
        self.desc_ready_rate = 1.0
        self.close_ready_rate = 1.0
        self.row_ready_rate = 1.0
        self.release_delay = (20, 80)
        self.accepted_per_cycle = []
        self.stall_cycles = 0
        self.row_toggle = 0
        self.next_event = 1
        self.row_slots = 0
        self.row_used = 0
        # age-close gate and window answers of the send side
        self.paused = set()
        self.below_mark = True
        self.slots_low = False
        self.closed_windows = set()
        self.win_stream = None
        self.reset_free_list()
        for sig in ("in_valid_i", "in_copy_i", "slot_valid_i", "slot_id_i", "row_wr_ready_i",
                    "desc_wr_ready_i", "close_ready_i", "close_gate_i", "win_open_i"):
            getattr(dut, sig).value = 0
        dut.cfg_i.value = 0

    def reset_free_list(self):
        slots = list(range(NUM_SLOTS))
        self.rng.shuffle(slots)
        self.free = deque(slots)
        self.held.clear()

    def event(self):
        value = (self.next_event << 20) | self.rng.getrandbits(20)
        self.next_event += 1
        return value & ((1 << 64) - 1)

    def send(self, stream, tick, count=1):
        for _ in range(count):
            self.queue.append((0, stream, tick, self.event()))

    def marker(self, tick):
        self.queue.append((1, 0, tick, 0))

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        self.check.reset()
        self.queue.clear()
        self.reset_free_list()
        await FallingEdge(dut.clk_i)

    async def step(self):
        dut = self.dut
        rng = self.rng
        # drive
        lanes = list(self.queue)[:2]
        valid = 0
        copies = 0
        for i, (marker, stream, tick, event) in enumerate(lanes):
            valid |= 1 << i
            copies |= pack_copy(marker, stream, tick, event) << (COPY_W * i)
        dut.in_valid_i.value = valid
        dut.in_copy_i.value = copies
        slot_ok = self.slots_enabled and bool(self.free)
        dut.slot_valid_i.value = int(slot_ok)
        dut.slot_id_i.value = self.free[0] if slot_ok else 0
        if self.row_policy == "alternate":
            row_ready = self.row_toggle
            self.row_toggle ^= 1
        else:
            row_ready = int(rng.random() < self.row_ready_rate)
        dut.row_wr_ready_i.value = row_ready
        dut.desc_wr_ready_i.value = int(rng.random() < self.desc_ready_rate)
        dut.close_ready_i.value = int(rng.random() < self.close_ready_rate)
        paused = sum(1 << ep for ep in self.paused)
        dut.close_gate_i.value = (paused << 2) | (int(self.below_mark) << 1) | int(self.slots_low)
        # the window answer is for the stream queried in the cycle before
        dut.win_open_i.value = int(self.win_stream not in self.closed_windows)
        await ReadOnly()
        if not int(dut.win_keep_o.value):
            self.win_stream = int(dut.win_stream_o.value)
        # sample
        ready = int(dut.in_ready_o.value)
        moved = 0
        for i in range(len(lanes)):
            if (ready >> i) & 1:
                moved += 1
        assert not (ready & ~valid & 3), "ready on an idle lane"
        if moved == 0 and valid:
            self.stall_cycles += 1
        self.accepted_per_cycle.append(moved)
        for _ in range(moved):
            marker, stream, tick, event = self.queue.popleft()
            self.check.copy_in(marker, stream, tick, event, self.cycle)
        if int(dut.slot_take_o.value):
            assert slot_ok, "slot taken while none offered"
            self.check.slot_taken(self.free.popleft())
        if row_ready:
            self.row_slots += 1
            self.row_used += int(dut.row_wr_valid_o.value)
        if int(dut.row_wr_valid_o.value) and row_ready:
            self.check.row_write(int(dut.row_wr_o.value))
        if int(dut.desc_wr_valid_o.value) and int(dut.desc_wr_ready_i.value):
            self.check.desc_write(int(dut.desc_wr_o.value))
        closed = int(dut.pkt_closed_o.value)
        if int(dut.close_valid_o.value) and int(dut.close_ready_i.value):
            packet = self.check.close(int(dut.close_o.value), self.cycle)
            assert closed == (packet is not None), "pkt_closed_o does not match the close"
            if packet is not None:
                low, high = self.release_delay
                self.held.append((self.cycle + rng.randint(low, high), packet["slot"]))
        else:
            assert not closed, "pkt_closed_o without a close"
        while self.held and self.held[0][0] <= self.cycle:
            self.free.append(self.held.popleft()[1])
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog expired"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, tick=0xFFFF, limit=5000):
        """Sends a marker and runs until it comes out and every copy is accounted for."""
        self.marker(tick)
        markers = (self.check.markers_out + len(self.check.marker_ticks) +
                   sum(1 for item in self.queue if item[0]))
        start = self.cycle
        while self.queue or self.check.markers_out < markers:
            await self.step()
            assert self.cycle - start < limit, "drain did not finish"
        assert self.check.pending_events() == 0, "events left unclosed"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


def stream_of(core, ep):
    return (core << 6) | ep


async def sustained_rate(bench):
    """Copies taken per cycle until five or fewer wait, and the cycles measured."""
    await bench.run(5)
    begin = len(bench.accepted_per_cycle)
    while len(bench.queue) > 5:
        await bench.step()
    window = bench.accepted_per_cycle[begin:]
    return sum(window) / len(window), len(window)


@cocotb.test()
async def full_close(dut):
    """14 events fill a packet; two copies per cycle to one stream are sustained."""
    bench = await start(dut, 1)
    stream = stream_of(3, 17)
    bench.send(stream, 0x10, 14 * 40 + 5)
    rate, cycles = await sustained_rate(bench)
    dut._log.info("one stream: %.3f copies per cycle over %d cycles", rate, cycles)
    assert rate >= 1.95, f"one stream sustained {rate:.3f} copies per cycle"
    await bench.drain()
    sizes = [p["n"] for p in bench.check.packets if not p["marker"]]
    assert sizes == [14] * 40 + [5], sizes


@cocotb.test()
async def two_streams(dut):
    """Copies alternate between two streams at two per cycle."""
    bench = await start(dut, 2)
    a, b = stream_of(1, 2), stream_of(1, 40)
    for _ in range(14 * 40):
        bench.send(a, 0x22)
        bench.send(b, 0x22)
    rate, cycles = await sustained_rate(bench)
    dut._log.info("two streams: %.3f copies per cycle over %d cycles", rate, cycles)
    assert rate >= 1.9, f"two streams sustained {rate:.3f} copies per cycle"
    await bench.drain()
    sizes = [p["n"] for p in bench.check.packets if not p["marker"]]
    assert sizes.count(14) == 80, sizes


async def row_port_rate(dut, seed, fanout, packets):
    bench = await start(dut, seed)
    bench.row_policy = "alternate"
    streams = [stream_of(c % 32, 5 + c // 32) for c in range(fanout)]
    for i in range(14 * packets * fanout):
        bench.send(streams[i % fanout], 0x31)
    await bench.run(20)
    begin = len(bench.accepted_per_cycle)
    slots, used = bench.row_slots, bench.row_used
    while len(bench.queue) > 20:
        await bench.step()
    window = bench.accepted_per_cycle[begin:]
    rate = sum(window) / len(window)
    dut._log.info("fan-out %d, rows every other cycle: %.3f copies per cycle, %d of %d row slots used",
                  fanout, rate, bench.row_used - used, bench.row_slots - slots)
    await bench.drain()
    return rate


# Rows bound the rate at 1.75 copies per cycle (14 events per four rows, one row every
# other cycle). The checks allow 3% for the edges of the measuring window.
LINK_BOUND = 1.75
MARGIN = 0.97


@cocotb.test()
async def link_rate_two_streams(dut):
    """Copies of each event to two streams, a row accepted every other cycle."""
    rate = await row_port_rate(dut, 3, 2, 40)
    assert rate >= LINK_BOUND * MARGIN, f"{rate:.3f} copies per cycle"


@cocotb.test()
async def link_rate_six_streams(dut):
    """Copies of each event to six streams, a row accepted every other cycle."""
    rate = await row_port_rate(dut, 3, 6, 15)
    assert rate >= LINK_BOUND * MARGIN, f"{rate:.3f} copies per cycle"


@cocotb.test()
async def link_rate_ten_streams(dut):
    """Copies of each event to ten streams, a row accepted every other cycle."""
    rate = await row_port_rate(dut, 3, 10, 8)
    assert rate >= LINK_BOUND * MARGIN, f"{rate:.3f} copies per cycle"


# known issue: lockstep rows from 24 streams overrun the eight-row write queue
@cocotb.test(expect_fail=True)
async def link_rate_many_streams(dut):
    """Copies of each event to 24 streams, a row accepted every other cycle."""
    rate = await row_port_rate(dut, 3, 24, 4)
    assert rate >= LINK_BOUND * MARGIN, f"{rate:.3f} copies per cycle"


@cocotb.test()
async def age_close(dut):
    """A packet left open closes 64 cycles after it opened."""
    bench = await start(dut, 4)
    stream = stream_of(7, 7)
    bench.send(stream, 0x40, 5)
    await bench.run(120)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert len(packets) == 1 and packets[0]["n"] == 5, packets
    latency = packets[0]["cycle"] - packets[0]["first_cycle"]
    dut._log.info("age close seen %d cycles after the first copy", latency)
    # decided 64 cycles after the open, then three stages and the close queue
    assert 64 <= latency <= 64 + 8, f"age close after {latency} cycles"
    await bench.drain()


@cocotb.test()
async def age_close_back_to_back(dut):
    """Packets opened in consecutive cycles close by age in consecutive cycles, 64 after the open."""
    bench = await start(dut, 14)
    streams = [stream_of(c, 3) for c in range(24)]
    for s in streams:
        bench.send(s, 0x41, 1)
    await bench.run(150)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert [p["stream"] for p in packets] == streams, [hex(p["stream"]) for p in packets]
    latencies = [p["cycle"] - p["first_cycle"] for p in packets]
    gaps = {b["cycle"] - a["cycle"] for a, b in zip(packets, packets[1:])}
    dut._log.info("age close of 24 packets opened one per cycle: %s cycles after the copy, "
                  "close gaps %s", latencies, sorted(gaps))
    assert gaps == {1}, f"age closes {sorted(gaps)} cycles apart"
    assert all(64 <= latency <= 64 + 8 for latency in latencies), latencies
    await bench.drain()


def open_packets(bench):
    return {s for s, q in bench.check.expected.items() if q}


@cocotb.test()
async def age_close_paused_endpoint(dut):
    """A packet to a paused endpoint stays open past its age and closes once the pause ends."""
    bench = await start(dut, 15)
    held, free = stream_of(7, 9), stream_of(8, 10)
    bench.paused = {9}
    bench.send(held, 0x42, 5)
    bench.send(free, 0x42, 5)
    await bench.run(200)
    assert open_packets(bench) == {held}, "only the paused endpoint's packet stays open"
    bench.paused = set()
    start_cycle = bench.cycle
    while open_packets(bench):
        await bench.step()
        assert bench.cycle - start_cycle < 20, "packet not closed after the pause ended"
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert [(p["stream"], p["n"]) for p in packets] == [(free, 5), (held, 5)]
    await bench.drain()


@cocotb.test()
async def age_close_window_closed(dut):
    """A stream whose next close would park stays open, and others still close by age."""
    bench = await start(dut, 16)
    parked = stream_of(2, 4)
    others = [stream_of(c, 5) for c in range(3, 12)]
    bench.closed_windows = {parked}
    bench.send(parked, 0x43, 3)
    for s in others:
        bench.send(s, 0x43, 2)
    await bench.run(250)
    assert open_packets(bench) == {parked}, "only the parked stream stays open"
    # the parked packet keeps taking events until it is full
    bench.send(parked, 0x43, 11)
    await bench.run(40)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert packets[-1]["stream"] == parked and packets[-1]["n"] == 14, packets[-1]
    bench.send(parked, 0x43, 1)
    await bench.run(100)
    assert open_packets(bench) == {parked}
    bench.closed_windows = set()
    await bench.run(20)
    assert not open_packets(bench), "packet not closed after the window opened"
    await bench.drain()


@cocotb.test()
async def age_close_above_mark(dut):
    """Above the low mark or at low free slots no packet closes by age; a marker still closes it."""
    bench = await start(dut, 17)
    a, b = stream_of(4, 1), stream_of(5, 1)
    bench.below_mark = False
    bench.send(a, 0x44, 4)
    await bench.run(150)
    assert open_packets(bench) == {a}
    bench.below_mark = True
    bench.slots_low = True
    bench.send(b, 0x44, 2)
    await bench.run(150)
    assert open_packets(bench) == {a, b}
    bench.slots_low = False
    await bench.run(10)
    assert not open_packets(bench), "packets not closed after the gate opened"
    bench.below_mark = False
    bench.send(a, 0x45, 3)
    await bench.run(100)
    assert open_packets(bench) == {a}
    await bench.drain(0x45)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert [(p["stream"], p["n"]) for p in packets] == [(a, 4), (b, 2), (a, 3)]


@cocotb.test()
async def eviction_while_held(dut):
    """With 64 packets held open by the gate, a 65th stream evicts the oldest."""
    bench = await start(dut, 18)
    bench.below_mark = False
    streams = [stream_of(c % 32, c // 32 + 20) for c in range(65)]
    for s in streams:
        bench.send(s, 0x46, 1)
    await bench.run(150)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert [p["stream"] for p in packets] == [streams[0]], "the oldest was not evicted"
    assert len(open_packets(bench)) == 64
    await bench.drain()


def signal(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return int(handle.value)


@cocotb.test()
async def age_close_lane_b_collision(dut):
    """Lane 1 copies reach packets in the cycle of their age close, with lane 0 on another stream."""
    bench = await start(dut, 19)
    schedule = {}
    for n in range(40):
        aged, other = stream_of(n % 32, 40 + n // 32), stream_of(n % 32, 50 + n // 32)
        schedule.setdefault(3 * n, []).append([aged])
        schedule.setdefault(3 * n + 60 + n % 16, []).append([other, aged])
    waits = 0
    beside = 0
    while bench.cycle < 400:
        for group in schedule.pop(bench.cycle, []):
            for s in group:
                bench.send(s, 0x47, 1)
        await bench.step()
        if signal(dut, "u_decide.age_close_o"):
            waits += signal(dut, "u_decide.age_match_b") and signal(dut, "u_decide.head_valid_i") == 3
            beside += signal(dut, "u_decide.consumed_o") == 3
    dut._log.info("age closes: %d with lane 1 held for its packet, %d beside two copies",
                  waits, beside)
    assert waits > 0, "no lane 1 copy met the age close of its packet"
    assert beside > 0, "no age close beside two copies"
    await bench.drain()
    assert bench.check.events_out == 120


@cocotb.test()
async def marker_then_same_stream(dut):
    """Copies right behind a marker, on every lane alignment, never join a packet of the tick before."""
    bench = await start(dut, 20)
    streams = [stream_of(9, e) for e in range(4)]
    tick = 0x48
    for lead in range(8):
        for s in streams:
            bench.send(s, tick, 3)
        bench.send(stream_of(10, 1), tick, lead)
        bench.marker(tick)
        tick += 1
        for s in streams:
            bench.send(s, tick, 2)
        await bench.run(lead)
    await bench.drain(tick, limit=10000)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert bench.check.markers_out == 9 and bench.check.events_out == 8 * 20 + sum(range(8))


@cocotb.test()
async def age_closes_beside_two_lanes(dut):
    """40 packets opened one per cycle close by age one per cycle while copies enter at two per cycle."""
    bench = await start(dut, 21)
    aged = [stream_of(c % 32, 30 + c // 32) for c in range(40)]
    for s in aged:
        bench.send(s, 0x49, 1)
    for s in aged:
        bench.send(s, 0x49, 3)
    c, d = stream_of(11, 2), stream_of(12, 2)
    for _ in range(14 * 12):
        bench.send(c, 0x49)
        bench.send(d, 0x49)

    def aged_closed():
        return [p for p in bench.check.packets if not p["marker"] and p["stream"] in aged]

    while not aged_closed():
        await bench.step()
        assert bench.cycle < 200, "no age close"
    begin = len(bench.accepted_per_cycle)
    first = bench.cycle
    while len(aged_closed()) < 40:
        await bench.step()
        assert bench.cycle < 400, "age closes did not finish"
    window = bench.accepted_per_cycle[begin:]
    rate = sum(window) / len(window)
    span = bench.cycle - first
    dut._log.info("40 age closes over %d cycles beside %.3f copies per cycle", span, rate)
    assert span <= 40 + 2, f"40 age closes took {span} cycles"
    assert rate >= 1.9, f"{rate:.3f} copies per cycle beside the age closes"
    await bench.drain()


@cocotb.test()
async def marker_with_all_open(dut):
    """A marker closes all 64 open packets, one per cycle, and leaves behind them."""
    bench = await start(dut, 5)
    # no age close, so that all 64 packets are open when the marker arrives
    bench.below_mark = False
    streams = [stream_of(c % 32, c // 32 + 8) for c in range(64)]
    for s in streams:
        bench.send(s, 0x50, 3)
    bench.marker(0x50)
    for s in streams[:8]:
        bench.send(s, 0x51, 2)
    # 64 opens at one per cycle, then the marker
    while bench.check.epoch == 0:
        await bench.step()
        assert bench.cycle < 2000
    marker_in = bench.cycle
    await bench.drain(0x51)
    packets = bench.check.packets
    first_marker = next(i for i, p in enumerate(packets) if p["marker"])
    before = packets[:first_marker]
    assert len(before) == 64 and all(p["tick"] == 0x50 for p in before)
    assert sorted(p["stream"] for p in before) == sorted(streams)
    after = [p for p in packets[first_marker + 1:] if not p["marker"]]
    assert len(after) == 8 and all(p["tick"] == 0x51 for p in after)
    gaps = {b["cycle"] - a["cycle"] for a, b in zip(before, before[1:])}
    span = packets[first_marker]["cycle"] - marker_in
    dut._log.info("marker sweep of 64 open packets: marker out %d cycles after it was taken, "
                  "close gaps %s", span, sorted(gaps))
    assert gaps == {1}, f"sweep closes {sorted(gaps)} cycles apart"
    assert span <= 64 + 8, f"sweep took {span} cycles"


@cocotb.test()
async def eviction(dut):
    """A copy for a 65th stream while 64 are open closes the oldest first.

    Opens take one cycle each, so the oldest has reached its age limit by the time the 65th
    stream arrives and the age close, not the eviction, closes it.
    """
    bench = await start(dut, 6)
    streams = [stream_of(c % 32, c // 32 + 20) for c in range(65)]
    for s in streams:
        bench.send(s, 0x60, 1)
    await bench.run(80)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert packets, "no packet closed"
    assert packets[0]["stream"] == streams[0], "the oldest packet did not close first"
    await bench.drain()
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert len(packets) == 65


@cocotb.test()
async def free_list_empty(dut):
    """New streams stall while the free list is empty and nothing is lost."""
    bench = await start(dut, 7)
    bench.slots_enabled = False
    streams = [stream_of(c, 1) for c in range(4)]
    for s in streams:
        bench.send(s, 0x70, 6)
    await bench.run(50)
    # the input window takes four copies, then ready stays low
    assert bench.check.copies_in == WINDOW_SLOTS, f"{bench.check.copies_in} copies accepted"
    assert int(dut.slot_take_o.value) == 0 and not bench.check.taken, "slot taken while none offered"
    assert bench.stall_cycles >= 50 - WINDOW_SLOTS // 2
    bench.slots_enabled = True
    await bench.drain(0x70)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert sorted(p["n"] for p in packets) == [6, 6, 6, 6]


@cocotb.test()
async def backpressure_random(dut):
    """Random streams, markers, backpressure on every output and a scarce free list."""
    bench = await start(dut, 8)
    rng = bench.rng
    bench.row_ready_rate = 0.4
    bench.desc_ready_rate = 0.6
    bench.close_ready_rate = 0.5
    bench.release_delay = (50, 300)
    tick = 0x100
    streams = [stream_of(rng.randrange(32), rng.randrange(64)) for _ in range(90)]
    for burst in range(30):
        for _ in range(rng.randint(10, 120)):
            bench.send(rng.choice(streams[: rng.choice([2, 10, 90])]), tick)
        if rng.random() < 0.5:
            bench.marker(tick)
            tick += 1
        if rng.random() < 0.2:
            bench.slots_enabled = False
        await bench.run(rng.randint(5, 60))
        bench.slots_enabled = True
    await bench.drain(tick, limit=20000)
    dut._log.info("%d packets, %d events", len(bench.check.packets), bench.check.events_out)
    assert bench.check.events_out == bench.check.copies_in - len(
        [p for p in bench.check.packets if p["marker"]])


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic, then a copy in the first cycle after it."""
    bench = await start(dut, 9)
    bench.row_ready_rate = 0.5
    for i in range(300):
        bench.send(stream_of(i % 5, 9), 0x90)
    await bench.run(60)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.in_ready_o.value) == 0, "ready while in reset"
    assert int(dut.slot_take_o.value) == 0
    assert int(dut.row_wr_valid_o.value) == 0
    assert int(dut.close_valid_o.value) == 0
    await bench.reset(1)
    # the first cycle after reset
    bench.send(stream_of(2, 2), 0x91, 3)
    bench.send(stream_of(2, 3), 0x91, 1)
    await bench.drain(0x91)
    packets = [p for p in bench.check.packets if not p["marker"]]
    assert sorted(p["n"] for p in packets) == [1, 3]
