"""Unit tests of the event-time reorder buffer against a Python model of its bins."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamSink

TICK_MOD = 1 << 16
NUM_BINS = 64
ROB_BLOCKS = 512
BLOCK_EVENTS = 16
CAPACITY = (ROB_BLOCKS - NUM_BINS) * BLOCK_EVENTS
TICK_AHEAD = 63
MAX_EVENTS = 14

ADM_OK, ADM_ROOM, ADM_WINDOW = 0, 1, 2
ERR_LATE_EVENT = 16
ERR_ROB_ECC = 21

WATCHDOG = 200_000


class DeliveryBus(AxiStreamBus):
    _signals = {"tdata": "tdata_o"}
    _optional_signals = {
        "tvalid": "tvalid_o",
        "tready": "tready_i",
        "tlast": "tlast_o",
        "tkeep": "tkeep_o",
        "tuser": "tuser_o",
    }


def signed16(value):
    value &= TICK_MOD - 1
    return value - TICK_MOD if value & 0x8000 else value


def unwrap(tick16, near):
    return near + signed16(tick16 - near)


def admission(emit, amax, nevents, rel, occupancy, reserve):
    beyond = signed16(emit + amax - rel)
    gating = 0 < signed16(rel - emit)
    limit = CAPACITY if gating else max(0, CAPACITY - reserve * BLOCK_EVENTS)
    if beyond > TICK_AHEAD:
        return ADM_WINDOW
    if occupancy + nevents > limit:
        return ADM_ROOM
    return ADM_OK


def pack_event(chip, core, uid, tick):
    neuron = (uid >> 23) & 0x3FFF
    payload = (uid >> 15) & 0xFF
    flags = uid & 0x7FFF
    return (chip << 60) | (core << 53) | (neuron << 39) | ((tick & 0xFFFF) << 23) | (payload << 15) | flags


def unpack_event(word):
    uid = (((word >> 39) & 0x3FFF) << 23) | (((word >> 15) & 0xFF) << 15) | (word & 0x7FFF)
    return uid, (word >> 23) & 0xFFFF, (word >> 60) & 0xF, (word >> 53) & 0x7F


def pack_adm(peer, nevents, emit, amin, amax):
    return (peer << 32) | (nevents << 28) | ((emit & 0xFFFF) << 12) | (amin << 6) | amax


def pack_cfg(reserve, threshold):
    # thr_cfg_t from its least significant field: low_mark, silence_timeout, rob_reserve,
    # rnr_pause, rnr_threshold
    return (32 | (16384 << 10)) | (reserve << 34) | (threshold << 60)


class Event:
    __slots__ = ("uid", "tick", "chip", "core", "word", "packet")

    def __init__(self, uid, tick, chip, core, packet):
        self.uid = uid
        self.tick = tick
        self.chip = chip
        self.core = core
        self.packet = packet
        self.word = pack_event(chip, core, uid, tick)


class Packet:
    __slots__ = ("emit", "events", "peer", "amin", "amax", "retry_at", "left", "gates", "tries")

    def __init__(self, emit, aheads, peer, tb, gates=True):
        self.emit = emit
        self.peer = peer
        self.amin = min(aheads)
        self.amax = max(aheads)
        self.retry_at = 0
        self.gates = gates
        self.tries = 0
        self.events = []
        for ahead in aheads:
            tb.uid += 1
            self.events.append(Event(tb.uid, emit + ahead, tb.rng.randrange(16), tb.rng.randrange(128), self))
        self.left = len(self.events)


class Tb:
    def __init__(self, dut, seed, reserve=64, threshold=96):
        self.dut = dut
        self.rng = random.Random(seed)
        self.reserve = reserve
        self.threshold = threshold
        self.uid = 0
        self.sink = AxiStreamSink(DeliveryBus(dut, "m_axis"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.stall_plan = None
        self.sink.set_pause_generator(self.pause_source())
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))

        # traffic knobs
        self.packet_rate = 0.0
        self.event_rate = 1.0
        self.ahead_range = (1, 8)
        self.tick_period = 200
        self.tick_running = True
        self.pause_rate = 0.0
        self.long_stall_rate = 0.0
        self.long_stall = (100, 400)
        self.stats_window = None
        self.obey_rnr = True
        self.rob_low = 0
        self.error_gates = set()
        self.flag_all_beats = set()
        self.loss_ticks = set()
        self.reset_model(0)

    # model state, cleared by every reset
    def reset_model(self, start_tick):
        self.cycle = 0
        self.local_tick = start_tick
        self.tick_seen = False
        self.seen_cycle = None
        self.first_rel_tick = None
        self.tick_timer = 0
        self.closed_upto = None
        self.first_release = None
        self.next_release = None
        self.rel_seen = 0
        self.release_cycle = {}
        self.last_released = None
        self.next_frame = None
        self.frame_events = []
        self.frame_beats = 0
        self.frame_err = False
        self.expected = {}
        self.delivered_uids = set()
        self.late_queue = deque()
        self.late_logged = 0
        self.ecc_logged = []
        self.err_frames = []
        self.corrupt_xor = 0
        self.corrupted = 0
        self.frames_done = 0
        self.frame_ticks = []
        self.lost = 0
        self.adm_queue = deque()
        self.adm_current = None
        self.adm_prev = None
        self.ev_queue = deque()
        self.ev_lanes = []
        self.outstanding = {}
        self.occupancy = 0
        self.late_prev = 0
        self.delivered_prev = 0
        self.tick_error_prev = 0
        self.init_seen = False
        self.init_cycle = None
        self.first_adm_cycle = None
        self.results = {ADM_OK: 0, ADM_ROOM: 0, ADM_WINDOW: 0}
        self.reserve_used = 0
        self.ev_in = 0
        self.ev_out = 0
        self.window_in = 0
        self.window_out = 0
        self.window_cycles = 0
        self.driven = dict(closed=0, closed_error=0, cur_tick=start_tick & 0xFFFF, tick_seen=0, init_done=0)
        self.init_done_in = 0

    def pause_source(self):
        stall = 0
        while True:
            if stall:
                stall -= 1
                yield True
                continue
            if self.long_stall_rate and self.rng.random() < self.long_stall_rate:
                stall = self.rng.randint(*self.long_stall)
            yield self.pause_rate > 0 and self.rng.random() < self.pause_rate

    async def reset(self, start_tick=100, cycles=4):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        dut.cfg_i.value = pack_cfg(self.reserve, self.threshold)
        dut.cur_tick_i.value = start_tick & 0xFFFF
        dut.tick_seen_i.value = 0
        dut.adm_valid_i.value = 0
        dut.adm_i.value = 0
        dut.ev_valid_i.value = 0
        dut.ev_i.value = 0
        dut.closed_i.value = 0
        dut.closed_error_i.value = 0
        dut.skip_flag_i.value = 0
        dut.inj_enable_i.value = 0
        dut.inj_mask_i.value = 0
        dut.link_inj_enable_i.value = 0
        dut.link_inj_mask_i.value = 0
        dut.inject_i.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            assert not int(dut.m_axis_tvalid_o.value), "stream valid during reset"
            assert not int(dut.adm_ready_o.value), "admission ready during reset"
        self.reset_model(start_tick)
        dut.rst_ni.value = 1

    # traffic sources
    def make_packet(self, emit=None, aheads=None, gates=True):
        if emit is None:
            emit = self.local_tick
        if aheads is None:
            low, high = self.ahead_range
            count = self.rng.randint(1, MAX_EVENTS)
            aheads = [self.rng.randint(low, high) for _ in range(count)]
        packet = Packet(emit, aheads, self.rng.randrange(64), self, gates)
        if gates:
            self.outstanding[emit] = self.outstanding.get(emit, 0) + 1
        self.adm_queue.append(packet)
        return packet

    def packet_done(self, packet):
        if packet.gates:
            self.outstanding[packet.emit] -= 1
            if not self.outstanding[packet.emit]:
                del self.outstanding[packet.emit]

    def closure_limit(self):
        limit = self.local_tick - 1
        if self.outstanding:
            limit = min(limit, min(self.outstanding) - 1)
        return limit

    # one clock cycle: sample what the cycle just ended carried, check it, then drive the next
    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self.cycle += 1
        c = self.cycle
        assert c < WATCHDOG, "cycle watchdog expired"
        init_done_out = int(dut.init_done_o.value)

        if not self.init_done_in:
            assert not int(dut.m_axis_tvalid_o.value), "stream valid before init"
            assert not int(dut.adm_ready_o.value), "admission ready before init"
            assert not int(dut.ev_ready_o.value), "events ready before init"
        elif self.init_cycle is None:
            self.init_cycle = c

        rel16 = int(dut.rel_tick_o.value)
        self.rob_low = int(dut.rob_low_o.value)
        self.check_release(c, rel16)
        self.check_admission(c, rel16)
        late_now = self.check_events(c)
        delivered = self.check_beat(c)
        self.check_errors(c)

        # occupancy seen by the next decision
        self.occupancy -= self.delivered_prev + self.late_prev
        self.late_prev = late_now
        self.delivered_prev = delivered
        if self.stats_window is not None:
            self.window_cycles += 1
            self.window_out += delivered

        self.drive(c, rel16, init_done_out)

    def check_release(self, c, rel16):
        dut = self.dut
        if self.next_release is not None:
            self.rel_seen = unwrap(rel16, self.next_release)
        if not int(dut.tick_released_o.value):
            return
        closed = self.driven["closed"]
        assert self.tick_seen, "release before the first tick"
        if self.first_release is None:
            self.first_release = self.next_release
            self.next_frame = self.next_release
        tick = self.next_release
        assert rel16 == tick & 0xFFFF, f"released tick {rel16} where {tick & 0xFFFF} was next"
        assert closed >> 16 & 1 and closed & 0xFFFF == (tick - 1) & 0xFFFF, "release without closure"
        assert self.closed_upto is not None and self.closed_upto >= tick - 1, "released an open tick"
        assert signed16(self.driven["cur_tick"] - tick) >= 0, "released before the local tick"
        self.release_cycle[tick] = c
        self.last_released = tick
        self.next_release = tick + 1

    def check_admission(self, c, rel16):
        dut = self.dut
        pending = self.adm_prev
        self.adm_prev = None
        if self.adm_current is not None and int(dut.adm_ready_o.value):
            self.adm_prev = self.adm_current
            self.adm_current = None
            if self.first_adm_cycle is None:
                self.first_adm_cycle = c
        rsp_valid = int(dut.adm_rsp_valid_o.value)
        if pending is None:
            assert not rsp_valid, "admission answer without a request"
            return
        assert rsp_valid, "admission answer missing one cycle after the handshake"
        packet = pending
        answer = int(dut.adm_rsp_o.value)

        # model decision
        gating = 0 < signed16(rel16 - packet.emit)
        needed = self.occupancy + len(packet.events)
        expect = admission(packet.emit, packet.amax, len(packet.events), rel16, self.occupancy, self.reserve)
        assert answer == expect, (
            f"cycle {c}: answer {answer}, model {expect} (occupancy {self.occupancy}, "
            f"nevents {len(packet.events)}, emit {packet.emit}, amax {packet.amax}, R {rel16})"
        )
        self.results[answer] += 1
        packet.tries += 1
        if answer == ADM_OK:
            if gating and needed > CAPACITY - self.reserve * BLOCK_EVENTS:
                self.reserve_used += 1
            self.occupancy += len(packet.events)
            self.ev_queue.extend(packet.events)
        else:
            packet.retry_at = c + self.rng.randint(20, 120)
            self.adm_queue.append(packet)

    def check_events(self, c):
        dut = self.dut
        late_now = 0
        if not self.ev_lanes:
            return 0
        ready = int(dut.ev_ready_o.value)
        accepted = []
        for lane, event in enumerate(self.ev_lanes):
            if ready >> lane & 1:
                accepted.append(event)
        assert ready & 0b10 == 0 or ready & 0b01, "lane 1 ready without lane 0"
        for event in accepted:
            self.ev_queue.popleft()
            self.ev_in += 1
            if self.stats_window is not None:
                self.window_in += 1
            if self.last_released is not None:
                late = event.tick <= self.last_released
            elif self.seen_cycle is not None and self.seen_cycle < c:
                late = event.tick < self.first_rel_tick
            else:
                late = event.tick <= self.local_tick
            if late:
                self.late_queue.append(event)
                late_now += 1
            else:
                self.expected.setdefault(event.tick, set()).add(event.uid)
            event.packet.left -= 1
            if not event.packet.left:
                self.packet_done(event.packet)
        return late_now

    def check_beat(self, c):
        dut = self.dut
        # delivered_o and tick_error_o show the beat of the cycle before
        assert int(dut.delivered_o.value) == self.delivered_prev
        assert int(dut.tick_error_o.value) == self.tick_error_prev
        self.tick_error_prev = 0
        if not (int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tready_i.value)):
            return 0
        data = int(dut.m_axis_tdata_o.value)
        keep = int(dut.m_axis_tkeep_o.value)
        last = int(dut.m_axis_tlast_o.value)
        user = int(dut.m_axis_tuser_o.value)
        tick = self.next_frame
        assert tick is not None, "beat before the first release"
        assert user & 0xFFFF == tick & 0xFFFF, f"beat of tick {user & 0xFFFF} where {tick & 0xFFFF} was due"
        assert tick in self.release_cycle and self.release_cycle[tick] < c, "beat of a tick not released"
        assert keep in (0xFFFF, 0x00FF, 0x0000), f"tkeep {keep:#x}"
        if keep == 0x00FF:
            assert data >> 64 == 0, "empty lane of a one-event beat is not zero"
        if keep == 0:
            assert data == 0, "empty beat with data"
        if tick in self.flag_all_beats:
            assert user >> 16 & 1, f"beat of tick {tick} without the error flag"
        if keep == 0:
            assert last and self.frame_beats == 0, "empty beat inside a tick"
        count = {0xFFFF: 2, 0x00FF: 1, 0x0000: 0}[keep]
        flagged = self.frame_err or user >> 16 & 1
        for lane in range(count):
            uid, etick, _, _ = unpack_event(data >> (64 * lane))
            # a word with an uncorrectable error is delivered as read, under the error flag
            if flagged and self.corrupt_xor and uid not in self.expected.get(tick, ()):
                if uid ^ self.corrupt_xor in self.expected.get(tick, ()):
                    uid ^= self.corrupt_xor
                    self.corrupted += 1
            assert etick == tick & 0xFFFF, f"event of tick {etick} in tick {tick & 0xFFFF}"
            assert uid in self.expected.get(tick, ()), f"event {uid} not expected in tick {tick}"
            assert uid not in self.delivered_uids, f"event {uid} delivered twice"
            self.delivered_uids.add(uid)
            self.frame_events.append(uid)
        self.frame_beats += 1
        if user >> 16 & 1:
            self.frame_err = True
        if last:
            missing = self.expected.pop(tick, set()) - set(self.frame_events)
            if tick in self.loss_ticks and self.frame_err:
                # rows behind a bad link are lost, and leave the occupancy when the sweep returns them
                self.lost += len(missing)
                self.occupancy -= len(missing)
                missing = set()
            assert not missing, f"tick {tick}: {len(missing)} events not delivered"
            if self.frame_err:
                self.err_frames.append(tick)
            self.tick_error_prev = int(self.frame_err)
            self.frame_ticks.append(tick)
            self.frame_events = []
            self.frame_beats = 0
            self.frame_err = False
            self.next_frame = tick + 1
            self.frames_done += 1
        self.ev_out += count
        return count

    def check_errors(self, c):
        dut = self.dut
        if not int(dut.err_valid_o.value):
            assert not int(dut.late_event_o.value)
            return
        rec = int(dut.err_rec_o.value)
        cause = rec >> 32 & 0x1F
        ident = rec >> 16 & 0xFFFF
        tick = rec & 0xFFFF
        if cause == ERR_LATE_EVENT:
            assert int(dut.late_event_o.value)
            assert self.late_queue, (
                f"cycle {c}: late event of tick {tick} core {ident} logged that the model accepted, "
                f"last released {self.last_released}, release tick {self.rel_seen}"
            )
            event = self.late_queue.popleft()
            assert ident == (event.chip << 7 | event.core) and tick == event.tick & 0xFFFF, "late record fields"
            self.late_logged += 1
        else:
            assert cause == ERR_ROB_ECC, f"unexpected error cause {cause}"
            assert int(dut.ecc_unc_o.value)
            self.ecc_logged.append((ident, tick))

    def drive(self, c, rel16, init_done_out):
        dut = self.dut
        rng = self.rng

        # init handshake as the top level does it, one cycle late
        if init_done_out != self.init_done_in:
            self.init_done_in = init_done_out
            dut.init_done_i.value = init_done_out

        # local tick
        if self.tick_running:
            self.tick_timer += 1
            if self.tick_timer >= self.tick_period:
                self.tick_timer = 0
                self.local_tick += 1
                dut.cur_tick_i.value = self.local_tick & 0xFFFF
                self.driven["cur_tick"] = self.local_tick & 0xFFFF
            if not self.tick_seen and self.init_done_in:
                self.tick_seen = True
                self.next_release = self.local_tick + 1
                self.first_rel_tick = self.next_release
                self.seen_cycle = c + 1
                self.rel_seen = self.next_release
                dut.tick_seen_i.value = 1

        # closure as the receive side reports it for rel_tick_o - 1
        if self.tick_seen:
            limit = self.closure_limit()
            if self.closed_upto is None or limit > self.closed_upto:
                self.closed_upto = limit
        closed = 0
        if self.closed_upto is not None and self.next_release is not None:
            gate = self.rel_seen - 1
            if gate <= self.closed_upto:
                closed = 1 << 16 | (gate & 0xFFFF)
        if closed != self.driven["closed"]:
            dut.closed_i.value = closed
            self.driven["closed"] = closed
        closed_error = int(bool(closed) and (self.rel_seen - 1) in self.error_gates)
        if closed_error != self.driven["closed_error"]:
            dut.closed_error_i.value = closed_error
            self.driven["closed_error"] = closed_error

        # new packets, paused by receiver-not-ready as the senders would be
        paused = self.obey_rnr and self.rob_low
        if self.packet_rate and self.tick_seen and not paused and rng.random() < self.packet_rate and len(self.adm_queue) < 8:
            self.make_packet()

        # admission request
        if self.adm_current is None:
            for _ in range(len(self.adm_queue)):
                packet = self.adm_queue.popleft()
                if packet.retry_at <= c:
                    self.adm_current = packet
                    dut.adm_i.value = pack_adm(packet.peer, len(packet.events), packet.emit, packet.amin, packet.amax)
                    break
                self.adm_queue.append(packet)
        dut.adm_valid_i.value = int(self.adm_current is not None)

        # events, lane 0 first
        lanes = []
        if self.ev_queue and rng.random() < self.event_rate:
            lanes = list(self.ev_queue)[:2] if rng.random() < self.event_rate else [self.ev_queue[0]]
        if lanes or self.ev_lanes:
            word = 0
            for lane, event in enumerate(lanes):
                word |= event.word << (64 * lane)
            dut.ev_i.value = word
            dut.ev_valid_i.value = (1 << len(lanes)) - 1
        self.ev_lanes = lanes

    def set_tick(self, tick):
        self.local_tick = tick
        self.dut.cur_tick_i.value = tick & 0xFFFF
        self.driven["cur_tick"] = tick & 0xFFFF

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=40_000):
        """Stop new traffic and run until every accepted event has left."""
        self.packet_rate = 0.0
        self.tick_running = True
        for _ in range(limit):
            await self.step()
            if not self.adm_queue and self.adm_current is None and not self.ev_queue and not self.outstanding:
                if not self.expected and self.next_frame is not None and self.next_frame > self.local_tick - 2:
                    break
        else:
            deliver = self.dut.u_dut.u_deliver
            assert False, (
                f"traffic did not drain: next frame {self.next_frame}, release tick {self.rel_seen}, "
                f"local tick {self.local_tick}, closed {self.closed_upto}, ticks left {sorted(self.expected)[:4]}, "
                f"queued packets {len(self.adm_queue)}, events {len(self.ev_queue)}, "
                f"pending {deliver.pending_q.value} armed {deliver.armed_q.value} state {deliver.state_q.value}, "
                f"occupancy {self.occupancy}, packets {[(p.emit, len(p.events), p.amax, p.tries) for p in self.adm_queue]}"
            )
        await self.run(20)
        assert not self.expected, f"ticks never delivered: {sorted(self.expected)[:5]}"
        assert not self.late_queue, f"{len(self.late_queue)} late events never logged"

    def check_idle(self):
        dut = self.dut
        assert int(dut.rob_free_o.value) == ROB_BLOCKS, "blocks not returned"
        assert self.occupancy == 0
        assert int(dut.u_dut.u_admit.occupancy_q.value) == 0, "admission count not back to zero"
        assert not int(dut.rob_low_o.value)

    def sink_frames(self):
        frames = []
        while not self.sink.empty():
            frames.append(self.sink.recv_nowait())
        return frames


async def start(dut, seed, start_tick=100, bench=None, ticking=True, **kwargs):
    tb = (bench or Tb)(dut, seed, **kwargs)
    tb.tick_running = ticking
    await tb.reset(start_tick)
    await tb.run(5)
    while not tb.init_done_in:
        await tb.step()
    return tb


@cocotb.test()
async def random_traffic(dut):
    """Random packets over many bins, random and long stalls, ticks wrapping at 2^16."""
    tb = await start(dut, 11, start_tick=TICK_MOD - 40)
    tb.packet_rate = 0.25
    tb.ahead_range = (1, 63)
    tb.tick_period = 150
    tb.pause_rate = 0.3
    tb.long_stall_rate = 0.0005
    await tb.run(15_000)
    tb.ahead_range = (1, 4)
    tb.packet_rate = 0.05
    await tb.run(3_000)
    await tb.drain()
    tb.check_idle()
    frames = tb.sink_frames()
    assert len(frames) == tb.frames_done
    assert sum(len(frame.tdata) for frame in frames) == 8 * tb.ev_out
    dut._log.info(
        "frames %d, events %d, answers %s, reserve used %d",
        tb.frames_done, tb.ev_out, tb.results, tb.reserve_used,
    )
    assert tb.results[ADM_OK] > 100


# Known issue: senders that ignore receiver-not-ready overload the buffer until reserve-admitted
# events for later ticks fill it and the packet that gates the next release finds no room.
@cocotb.test(expect_fail=True)
async def overload_without_rnr(dut):
    """Random traffic above the drain rate from senders that never pause."""
    tb = await start(dut, 11, start_tick=TICK_MOD - 40)
    tb.obey_rnr = False
    tb.packet_rate = 0.25
    tb.ahead_range = (1, 63)
    tb.tick_period = 150
    tb.pause_rate = 0.3
    tb.long_stall_rate = 0.0005
    await tb.run(15_000)
    await tb.drain(limit=20_000)
    tb.check_idle()


@cocotb.test()
async def empty_ticks_and_stalls(dut):
    """Sparse traffic leaves most ticks empty; every beat is stalled at random."""
    tb = await start(dut, 12)
    tb.packet_rate = 0.01
    tb.ahead_range = (1, 3)
    tb.tick_period = 20
    tb.pause_rate = 0.6
    await tb.run(4_000)
    await tb.drain()
    tb.check_idle()
    frames = tb.sink_frames()
    empty = sum(1 for frame in frames if len(frame.tdata) == 0)
    dut._log.info("frames %d, empty %d", len(frames), empty)
    assert empty > 20


@cocotb.test()
async def late_events(dut):
    """Events for released ticks are dropped and logged, never delivered."""
    tb = await start(dut, 13)
    tb.tick_period = 30
    tb.packet_rate = 0.1
    tb.ahead_range = (1, 3)
    await tb.run(1_000)
    for _ in range(20):
        released = tb.last_released
        emit = released - tb.rng.randint(1, 3)
        aheads = [tb.rng.randint(1, released - emit) for _ in range(tb.rng.randint(1, 6))]
        aheads += [tb.rng.randint(released - emit + 1, released - emit + 4)]
        tb.make_packet(emit=emit, aheads=aheads, gates=False)
        await tb.run(tb.rng.randint(5, 40))
    await tb.drain()
    tb.check_idle()
    dut._log.info("late events logged %d", tb.late_logged)
    assert tb.late_logged >= 20


@cocotb.test()
async def late_at_release(dut):
    """Events of tick R keep arriving in the cycles around its release."""
    tb = await start(dut, 21)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    held = tb.make_packet(emit=now, aheads=[1])
    tb.adm_queue.remove(held)
    tb.set_tick(now + 1)
    for _ in range(20):
        tb.make_packet(emit=now, aheads=[1] * MAX_EVENTS, gates=False)
    await tb.run(40)
    assert tb.last_released is None
    tb.packet_done(held)
    await tb.run(150)
    assert tb.last_released == now + 1
    dut._log.info("late events %d, delivered %d", len(tb.late_queue) + tb.late_logged, tb.ev_out)
    await tb.drain()
    tb.check_idle()
    assert tb.late_logged > 20 and tb.ev_out > 20


@cocotb.test()
async def window_limit(dut):
    """An event 63 ticks past the release tick is taken, 64 is refused."""
    tb = await start(dut, 14)
    tb.tick_running = False
    await tb.run(10)
    release = tb.local_tick + 1
    cases = ((release, 63, ADM_OK), (release + 1, 63, ADM_WINDOW), (release + 7, 63, ADM_WINDOW),
             (release, 1, ADM_OK), (release - 1, 63, ADM_OK))
    for emit, reach, expect in cases:
        packet = Packet(emit, [reach, 1], 0, tb, gates=False)
        tb.adm_queue.append(packet)
        before = dict(tb.results)
        await tb.run(4)
        assert tb.results[expect] == before[expect] + 1, f"emit {emit} ahead {reach}"
    # refused packets come back once the release tick has moved on
    tb.tick_period = 5
    await tb.drain()
    tb.check_idle()


@cocotb.test()
async def reserve_rule(dut):
    """Far-future events fill the buffer, then only packets emitted at R-1 use the reserve."""
    tb = await start(dut, 15, reserve=40)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    # a packet emitted at now + 1 is held back, so tick now + 1 stays open
    held = tb.make_packet(emit=now + 1, aheads=[tb.rng.randint(2, 30) for _ in range(MAX_EVENTS)])
    tb.adm_queue.remove(held)
    tb.set_tick(now + 3)
    await tb.run(30)
    assert tb.rel_seen == now + 2, f"release tick {tb.rel_seen}"
    # later packets fill the buffer up to the reserve
    while not tb.results[ADM_ROOM]:
        tb.make_packet(emit=now + 3, aheads=[tb.rng.randint(30, 62) for _ in range(MAX_EVENTS)], gates=False)
        await tb.run(4)
    assert tb.occupancy > CAPACITY - tb.reserve * BLOCK_EVENTS - MAX_EVENTS
    tb.adm_queue.clear()
    room = tb.results[ADM_ROOM]
    later = tb.make_packet(emit=now + 3, aheads=[40] * MAX_EVENTS, gates=False)
    await tb.run(4)
    assert tb.results[ADM_ROOM] == room + 1 and later.tries == 1, "a later packet took the reserve"
    tb.adm_queue.remove(later)
    # the held packet and more emitted at R-1 or before are admitted from the reserve
    ok = tb.results[ADM_OK]
    tb.adm_queue.append(held)
    await tb.run(4)
    for _ in range(9):
        tb.make_packet(emit=now + tb.rng.randint(-2, 1), aheads=[tb.rng.randint(4, 40) for _ in range(MAX_EVENTS)])
        await tb.run(4)
    assert tb.results[ADM_OK] == ok + 10, "gating packets refused"
    assert tb.reserve_used >= 9
    await tb.drain()
    tb.check_idle()


@cocotb.test()
async def full_while_arriving(dut):
    """The sink stops until the buffer is full; packets keep coming and are retried."""
    tb = await start(dut, 16, reserve=32)
    tb.obey_rnr = False
    tb.tick_period = 40
    tb.packet_rate = 0.5
    tb.ahead_range = (1, 20)
    await tb.run(300)
    tb.pause_rate = 1.0
    await tb.run(6_000)
    assert tb.results[ADM_ROOM] > 0, "the buffer never filled"
    low_free = int(dut.rob_free_o.value)
    assert int(dut.rob_low_o.value) == int(low_free < tb.threshold), "receiver-not-ready level"
    dut._log.info("free blocks at the limit %d, occupancy %d", low_free, tb.occupancy)
    tb.pause_rate = 0.2
    await tb.run(2_000)
    await tb.drain()
    tb.check_idle()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then an admission in the first cycle after init."""
    tb = await start(dut, 17)
    tb.packet_rate = 0.3
    tb.ahead_range = (1, 10)
    tb.tick_period = 40
    tb.pause_rate = 0.3
    await tb.run(2_500)
    assert tb.ev_in > 500
    tb.packet_rate = 0.0
    await tb.reset(start_tick=900)
    packet = tb.make_packet(emit=900, aheads=[1, 2, 3])
    tb.adm_current = tb.adm_queue.popleft()
    dut.adm_i.value = pack_adm(packet.peer, 3, 900, 1, 3)
    dut.adm_valid_i.value = 1
    while tb.init_cycle is None:
        await tb.step()
    await tb.run(3)
    assert tb.first_adm_cycle == tb.init_cycle, "admission not taken in the first cycle after init"
    assert tb.results[ADM_OK] == 1
    tb.packet_rate = 0.3
    await tb.run(2_000)
    await tb.drain()
    tb.check_idle()


async def ecc_case(dut, seed, flips):
    tb = await start(dut, seed)
    if len(flips) > 1:
        # event 0 of a row sits in data bits 63:0, and its flags hold the low uid bits
        tb.corrupt_xor = sum(1 << bit for bit in flips)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    # eight rows of tick now + 1 written with the mask forced on the data RAM
    mask = 0
    for bit in flips:
        mask |= 1 << bit
    dut.inj_mask_i.value = mask
    dut.inj_enable_i.value = 1
    tb.make_packet(emit=now, aheads=[1] * 14)
    tb.make_packet(emit=now, aheads=[1] * 14)
    tb.make_packet(emit=now, aheads=[1] * 4)
    await tb.run(60)
    dut.inj_enable_i.value = 0
    tb.tick_running = True
    tb.tick_period = 10
    cor = 0
    for _ in range(400):
        await tb.step()
        cor += int(dut.ecc_cor_o.value)
    await tb.drain()
    tb.check_idle()
    return tb, cor


@cocotb.test()
async def ecc_single(dut):
    """Single-bit errors are corrected: data intact, counted, no error flag."""
    tb, cor = await ecc_case(dut, 18, [5])
    assert cor >= 8, f"{cor} corrections"
    assert not tb.err_frames and not tb.ecc_logged


@cocotb.test()
async def ecc_double(dut):
    """Double-bit errors flag the tick and are logged."""
    tb, cor = await ecc_case(dut, 19, [5, 9])
    assert tb.err_frames == [tb.first_release], f"error flag on ticks {tb.err_frames}"
    assert len(tb.ecc_logged) >= 8 and tb.corrupted >= 8
    assert all(tick == tb.first_release & 0xFFFF for _, tick in tb.ecc_logged)


@cocotb.test()
async def throughput(dut):
    """Sustained events per cycle in and out with the sink always ready."""
    tb = await start(dut, 20)
    tb.tick_period = 120
    tb.packet_rate = 0.35
    tb.ahead_range = (1, 2)
    await tb.run(1_500)
    tb.stats_window = True
    tb.window_in = tb.window_out = tb.window_cycles = 0
    await tb.run(6_000)
    rate_in = tb.window_in / tb.window_cycles
    rate_out = tb.window_out / tb.window_cycles
    dut._log.info("sustained events per cycle: in %.3f, out %.3f (target 2.0 each)", rate_in, rate_out)
    tb.stats_window = None
    await tb.drain()

    # a backlog of 40 ticks released back to back, drained with the sink always ready
    tb.tick_running = False
    tb.packet_rate = 0.3
    tb.ahead_range = (1, 40)
    first = tb.local_tick + 1
    await tb.run(2_000)
    tb.packet_rate = 0.0
    while tb.adm_queue or tb.adm_current is not None or tb.ev_queue:
        await tb.step()
    await tb.run(10)
    backlog = sum(len(uids) for tick, uids in tb.expected.items())
    tb.set_tick(first + 45)
    while tb.next_frame is None or tb.next_frame <= first:
        await tb.step()
    start_out, cycles = tb.ev_out, 0
    while tb.next_frame <= first + 40:
        await tb.step()
        cycles += 1
    rate_drain = (tb.ev_out - start_out) / cycles
    dut._log.info("backlog of %d events over 40 ticks drained at %.3f events per cycle", backlog, rate_drain)
    await tb.drain()
    tb.check_idle()
    with open("reorder_throughput.txt", "w") as report:
        report.write(f"in {rate_in:.3f}\nout {rate_out:.3f}\ndrain {rate_drain:.3f}\n")


@cocotb.test()
async def closed_with_error(dut):
    """A tick released on a closure with the error flag is flagged on every beat."""
    tb = await start(dut, 22)
    tb.packet_rate = 0.2
    tb.ahead_range = (1, 6)
    tb.tick_period = 60
    await tb.run(300)
    base = tb.local_tick
    tb.error_gates = {base + 3, base + 4, base + 9}
    tb.flag_all_beats = {gate + 1 for gate in tb.error_gates}
    await tb.run(1_500)
    await tb.drain()
    tb.check_idle()
    flagged = set(tb.err_frames)
    assert flagged == tb.flag_all_beats, f"flagged ticks {sorted(flagged)}, expected {sorted(tb.flag_all_beats)}"


@cocotb.test()
async def skip_flags_open_bins(dut):
    """An applied SKIP flags every bin not yet released, and no bin released before it."""
    tb = await start(dut, 23)
    tb.packet_rate = 0.2
    tb.ahead_range = (1, 40)
    tb.tick_period = 50
    await tb.run(600)
    required, allowed = set(), set()
    for _ in range(3):
        dut.skip_flag_i.value = 1
        before = tb.last_released
        await tb.step()
        after = tb.last_released
        dut.skip_flag_i.value = 0
        required |= set(range(after + 1, before + 64))
        allowed |= set(range(before + 1, after + 1)) | {before + 64}
        await tb.run(tb.rng.randint(100, 2_000))
    tb.tick_period = 10
    await tb.run(2_000)
    await tb.drain()
    tb.check_idle()
    flagged = set(tb.err_frames)
    delivered = set(tb.frame_ticks)
    assert required <= delivered, "flagged ticks were not all delivered"
    assert required <= flagged, f"ticks not flagged: {sorted(required - flagged)[:8]}"
    wrong = flagged - required - allowed
    assert not wrong, f"ticks flagged without a SKIP: {sorted(wrong)[:8]}"


async def fill_tick(tb, emit, tick, packets):
    for _ in range(packets):
        tb.make_packet(emit=emit, aheads=[tick - emit] * MAX_EVENTS)
    while tb.adm_queue or tb.adm_current is not None or tb.ev_queue:
        await tb.step()
    await tb.run(20)


async def bad_links_in_bin(dut, seed):
    """Ticks stopped, then four packets for tick now + 2 whose every link written has two
    flipped bits."""
    tb = await start(dut, seed)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    dut.link_inj_mask_i.value = 0b101
    dut.link_inj_enable_i.value = 1
    await fill_tick(tb, now, now + 2, 4)
    dut.link_inj_enable_i.value = 0
    return tb, now


@cocotb.test()
async def link_ecc_in_bin(dut):
    """A bad link in a bin's list ends the tick with the error flag and returns the lost blocks."""
    tb, now = await bad_links_in_bin(dut, 24)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS - 4
    tb.loss_ticks = {now + 2}
    tb.tick_running = True
    tb.tick_period = 40
    await tb.run(400)
    assert tb.err_frames == [now + 2], f"error flag on ticks {tb.err_frames}"
    assert tb.lost == 4 * MAX_EVENTS - 16 - 4 * MAX_EVENTS % 4, f"{tb.lost} events lost"
    assert tb.ecc_logged and all(ident >> 15 for ident, _ in tb.ecc_logged), f"records {tb.ecc_logged}"
    await tb.run(2_200)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS, "blocks behind the bad link were not returned"
    # the buffer keeps working afterwards
    tb.loss_ticks = set()
    errors = len(tb.err_frames)
    tb.packet_rate = 0.3
    tb.ahead_range = (1, 20)
    await tb.run(3_000)
    await tb.drain()
    tb.check_idle()
    assert len(tb.err_frames) == errors


@cocotb.test()
async def delivery_during_sweep(dut):
    """The ticks after a bin cut by a bad link are delivered while the sweep returns its blocks."""
    tb, now = await bad_links_in_bin(dut, 28)
    await fill_tick(tb, now, now + 3, 4)
    await fill_tick(tb, now, now + 4, 2)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS - 10
    tb.loss_ticks = {now + 2}
    tb.tick_running = True
    tb.tick_period = 64
    while now + 2 not in tb.frame_ticks:
        await tb.step()
    cut = tb.cycle
    assert tb.err_frames == [now + 2], f"error flag on ticks {tb.err_frames}"

    # the next two ticks and their events leave before the sweep could have ended
    while now + 4 not in tb.frame_ticks:
        await tb.step()
        assert tb.cycle - cut < 400, "delivery waited for the sweep"
    assert int(dut.u_dut.u_store.sweep_q.value) != 0, "the sweep ended before the check"
    await tb.run(2_200)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS, "blocks behind the bad link were not returned"
    assert tb.err_frames == [now + 2], f"error flag on ticks {tb.err_frames}"
    tb.loss_ticks = set()
    await tb.drain()
    tb.check_idle()


@cocotb.test()
async def two_lists_in_one_sweep(dut):
    """Two bins cut by bad links 64 cycles apart: the second list joins the running sweep, both
    lists come back within 2,048 cycles of their cut, and the next tick is not held."""
    tb, now = await bad_links_in_bin(dut, 29)
    dut.link_inj_mask_i.value = 0b101
    dut.link_inj_enable_i.value = 1
    await fill_tick(tb, now, now + 3, 4)
    dut.link_inj_enable_i.value = 0
    await fill_tick(tb, now, now + 4, 2)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS - 10
    tb.loss_ticks = {now + 2, now + 3}
    tb.tick_running = True
    tb.tick_period = 64
    cuts = {}
    both = False
    while now + 4 not in tb.frame_ticks:
        await tb.step()
        for tick in (now + 2, now + 3):
            if tick in tb.frame_ticks and tick not in cuts:
                cuts[tick] = tb.cycle
        if now + 2 in cuts and int(dut.u_dut.u_store.link_unc_o.value):
            both = int(dut.u_dut.u_store.sweep_q.value) != 0
        if now + 3 in cuts:
            assert tb.cycle - cuts[now + 3] < 400, "delivery waited for the sweep"
    assert both, "the two lists were never swept together"
    assert tb.err_frames == [now + 2, now + 3], f"error flag on ticks {tb.err_frames}"

    while int(dut.rob_free_o.value) != ROB_BLOCKS:
        await tb.step()
        assert tb.cycle - cuts[now + 3] <= 2_048, "the second list came back late"
    assert tb.lost == 2 * (4 * MAX_EVENTS - 16 - 4 * MAX_EVENTS % 4), f"{tb.lost} events lost"
    tb.loss_ticks = set()
    await tb.drain()
    tb.check_idle()
    assert int(dut.rob_free_o.value) == ROB_BLOCKS


@cocotb.test()
async def link_ecc_in_free_list(dut):
    """A bad link in the free list drops the list, and the sweep finds its blocks again."""
    tb = await start(dut, 25)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    await fill_tick(tb, now, now + 1, 24)
    # the blocks of the drained bin go onto the free list with damaged links
    dut.link_inj_mask_i.value = 0b11
    dut.link_inj_enable_i.value = 1
    tb.set_tick(now + 1)
    while tb.next_frame is None or tb.next_frame <= now + 1:
        await tb.step()
    await tb.run(10)
    dut.link_inj_enable_i.value = 0
    assert not tb.err_frames
    tb.tick_running = True
    tb.tick_period = 40
    tb.packet_rate = 0.4
    tb.ahead_range = (1, 20)
    await tb.run(3_000)
    assert tb.ecc_logged, "the bad free-list link was not read"
    await tb.drain()
    await tb.run(2_200)
    tb.check_idle()
    assert not tb.err_frames, f"events flagged after a free-list error: {tb.err_frames}"


@cocotb.test()
async def drain_while_open(dut):
    """Released ticks drain at two events per cycle while new events arrive and the oldest tick is open."""
    tb = await start(dut, 26)
    tb.tick_running = False
    await tb.run(10)
    first = tb.local_tick + 1
    # 16 ticks of backlog
    for tick in range(first, first + 16):
        await fill_tick(tb, first - 1, tick, 12)
    held = tb.make_packet(emit=first + 16, aheads=[1])
    tb.adm_queue.remove(held)
    tb.set_tick(first + 30)
    tb.packet_rate = 0.45
    tb.ahead_range = (2, 12)
    while tb.next_frame is None or tb.next_frame <= first:
        await tb.step()
    start_in, start_out, cycles = tb.ev_in, tb.ev_out, 0
    while tb.next_frame < first + 15:
        await tb.step()
        cycles += 1
    rate_in = (tb.ev_in - start_in) / cycles
    rate_out = (tb.ev_out - start_out) / cycles
    dut._log.info("with tick %d open: in %.3f, out %.3f events per cycle over %d cycles",
                  first + 17, rate_in, rate_out, cycles)
    assert tb.rel_seen <= first + 17
    tb.adm_queue.append(held)
    await tb.drain()
    tb.check_idle()
    with open("reorder_open_tick.txt", "w") as report:
        report.write(f"in {rate_in:.3f}\nout {rate_out:.3f}\n")
    assert rate_out >= 1.9 and rate_in >= 1.9, f"in {rate_in:.3f}, out {rate_out:.3f}"


MEM_ROB_LINK = 9


@cocotb.test()
async def link_ecc_by_injection(dut):
    """A double-bit error armed on the link RAM through the injection port hits the next link."""
    tb = await start(dut, 27)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    dut.inject_i.value = 1 << 5 | MEM_ROB_LINK << 1 | 1
    await fill_tick(tb, now, now + 2, 3)
    assert tb.dut.inject_i.value == 1 << 5 | MEM_ROB_LINK << 1 | 1
    dut.inject_i.value = 0
    tb.loss_ticks = {now + 2}
    tb.tick_running = True
    tb.tick_period = 40
    await tb.run(400)
    assert tb.err_frames == [now + 2], f"error flag on ticks {tb.err_frames}"
    assert tb.lost == 3 * MAX_EVENTS - 16 - 3 * MAX_EVENTS % 4, f"{tb.lost} events lost"
    await tb.run(2_200)
    tb.loss_ticks = set()
    await tb.drain()
    tb.check_idle()


def owned_blocks(dut):
    used = int(dut.u_dut.u_store.used_q.value)
    return {block for block in range(ROB_BLOCKS) if used >> block & 1}


async def lists_in_one_sweep(dut, seed, lists):
    """Bins of consecutive ticks, every link bad, released 64 cycles apart, so that each later
    list is cut while the blocks of the earlier ones are still being swept. The tick after them
    must not wait for the sweep."""
    tb = await start(dut, seed)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    ticks = [now + 2 + index for index in range(lists)]
    blocks = {}
    dut.link_inj_mask_i.value = 0b101
    dut.link_inj_enable_i.value = 1
    for tick in ticks:
        before = owned_blocks(dut)
        await fill_tick(tb, now, tick, 4)
        blocks[tick] = owned_blocks(dut) - before
        assert len(blocks[tick]) == 4
    dut.link_inj_enable_i.value = 0
    await fill_tick(tb, now, ticks[-1] + 1, 2)
    assert int(dut.rob_free_o.value) == ROB_BLOCKS - 4 * lists - 2
    tb.loss_ticks = set(ticks)
    tb.tick_running = True
    tb.tick_period = 64

    # the errors come in cut order, one per list, at the first link read of each bin
    errors = []
    swept_at_error = []
    returned = {}
    store = dut.u_dut.u_store
    after = ticks[-1] + 1
    while len(returned) < lists or after not in tb.frame_ticks:
        await tb.step()
        # each cut tick ends, and the tick after them leaves, without waiting for the sweep
        for index, error in enumerate(errors):
            if (ticks + [after])[index + 1] not in tb.frame_ticks:
                assert tb.cycle - error < 400, f"tick {(ticks + [after])[index + 1]} waited for the sweep"
        if int(store.link_unc_o.value):
            errors.append(tb.cycle)
            swept_at_error.append(int(store.sweep_q.value) != 0)
        owned = owned_blocks(dut)
        for index, tick in enumerate(ticks[:len(errors)]):
            if tick not in returned and not blocks[tick] & owned:
                returned[tick] = tb.cycle
                delay = tb.cycle - errors[index]
                dut._log.info("list of tick %d back %d cycles after its error", tick, delay)
        for index, error in enumerate(errors):
            if ticks[index] not in returned:
                assert tb.cycle - error <= 2_048, f"the list of tick {ticks[index]} came back late"
    assert len(errors) == lists, f"{len(errors)} link errors for {lists} lists"
    assert all(swept_at_error[1:]), "a list was cut after the sweep of the one before it had ended"
    assert tb.err_frames == ticks, f"error flag on ticks {tb.err_frames}"
    assert tb.lost == lists * (4 * MAX_EVENTS - 16 - 4 * MAX_EVENTS % 4), f"{tb.lost} events lost"
    tb.loss_ticks = set()
    await tb.drain()
    await tb.run(2_200)
    tb.check_idle()
    return errors, returned


@cocotb.test()
async def three_lists_in_one_sweep(dut):
    """Three bins cut by bad links 64 cycles apart: every list is back within 2,048 cycles of
    its error, and no block is lost or returned twice."""
    await lists_in_one_sweep(dut, 30, 3)


@cocotb.test()
async def four_lists_in_one_sweep(dut):
    """Four bins cut by bad links 64 cycles apart, with the same checks."""
    await lists_in_one_sweep(dut, 31, 4)


async def damage_free_list_pushes(dut, until):
    """Two flipped bits in every link written in a read cycle, which holds only free-list pushes,
    until the rebuild starts."""
    store = dut.u_dut.u_store
    dut.link_inj_mask_i.value = 0b11
    while not until():
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        read_cycle = not int(store.write_phase_q.value)
        await Timer(1, unit="ns")
        dut.link_inj_enable_i.value = int(read_cycle)
    dut.link_inj_enable_i.value = 0


async def backlog_during_rebuild(dut, seed, cut=None):
    """A 12-tick backlog drains onto the free list with damaged links while new rows take blocks
    from it, so the refill reads a bad link early in the backlog. The bin of tick now + cut, if
    given, has bad links of its own and is cut while the free list is rebuilt."""
    tb = await start(dut, seed)
    tb.tick_running = False
    await tb.run(10)
    now = tb.local_tick
    for tick in range(now + 1, now + 13):
        if cut is not None and tick == now + cut:
            dut.link_inj_mask_i.value = 0b101
            dut.link_inj_enable_i.value = 1
        await fill_tick(tb, now, tick, 12)
        dut.link_inj_enable_i.value = 0
    store = dut.u_dut.u_store
    if cut is not None:
        tb.loss_ticks = {now + cut}

    injector = cocotb.start_soon(damage_free_list_pushes(dut, lambda: int(store.rebuild_q.value)))
    tb.set_tick(now + 13)
    tb.packet_rate = 0.3
    tb.ahead_range = (15, 30)
    error = None
    last_error = None
    cut_in_rebuild = False
    start_out = cycles = 0
    while tb.next_frame is None or tb.next_frame < now + 12:
        await tb.step()
        if int(store.link_unc_o.value):
            last_error = tb.cycle
        if int(store.cut_q.value) and int(store.rebuild_q.value):
            cut_in_rebuild = True
        if error is None and int(store.rebuild_q.value):
            error = tb.cycle
            start_out = tb.ev_out
        elif error is not None:
            assert int(store.rebuild_q.value), "the rebuild ended before the backlog was delivered"
            cycles += 1
    await injector
    assert error is not None, "the bad free-list link was not read during the backlog"
    rate = (tb.ev_out - start_out) / cycles
    dut._log.info("during the rebuild: %.3f events per cycle over %d cycles", rate, cycles)
    assert cycles > 200, f"only {cycles} cycles of backlog left during the rebuild"
    assert rate >= 1.9, f"{rate:.3f} events per cycle during the rebuild"
    if cut is None:
        assert not tb.err_frames
    else:
        assert cut_in_rebuild, "the bin was not cut while the free list was rebuilt"
        assert tb.err_frames == [now + cut], f"error flag on ticks {tb.err_frames}"
        assert tb.lost == 12 * MAX_EVENTS - 16, f"{tb.lost} events lost"

    while int(store.sweep_q.value):
        await tb.step()
        assert tb.cycle - last_error <= 2_048, "the sweep took longer than 2,048 cycles"
    tb.packet_rate = 0.0
    tb.loss_ticks = set()
    errors = len(tb.err_frames)
    await tb.drain()
    await tb.run(2_200)
    tb.check_idle()
    assert tb.ecc_logged, "the bad links were not logged"
    assert len(tb.err_frames) == errors, f"events flagged after the errors: {tb.err_frames}"


@cocotb.test()
async def delivery_during_rebuild(dut):
    """A backlog of released ticks drains at two events per cycle while the free list is
    rebuilt after a bad link read by the refill, and every block comes back."""
    await backlog_during_rebuild(dut, 32)


@cocotb.test()
async def cut_during_rebuild(dut):
    """A bin of the backlog is cut by a bad link while the free list is rebuilt: its tick is
    flagged, its lost events leave the count, and every block comes back once."""
    await backlog_during_rebuild(dut, 33, cut=8)


class EdgeTb(Tb):
    """The bench with a log of every admission decision and a check of R at rel_tick_o: it
    follows the tick input, one cycle later, up to the cycle after tick_seen_i is first high,
    and then moves only by one after a release."""

    def reset_model(self, start_tick):
        super().reset_model(start_tick)
        self.decisions = []
        self.occupancy_at = {}
        self.probes = set()
        self.rel_at = {}
        self.rel_changes = []
        self.rel_prev = None
        self.tick_prev = None
        self.seen_prev = 0
        self.frozen = False
        self.releases = 0
        self.advances = 0

    def rel_now(self):
        return unwrap(self.rel_prev, self.local_tick + 1)

    def check_release(self, c, rel16):
        if self.init_cycle is not None and self.tick_prev is not None:
            released = int(self.dut.tick_released_o.value)
            if not self.frozen:
                assert rel16 == (self.tick_prev + 1) & 0xFFFF, (
                    f"cycle {c}: R {rel16} with tick {self.tick_prev} in the cycle before")
                self.frozen = bool(self.seen_prev)
            else:
                step = (rel16 - self.rel_prev) & 0xFFFF
                assert step in (0, 1), f"cycle {c}: R moved from {self.rel_prev} to {rel16}"
                self.advances += step
            self.releases += released
            assert self.advances <= self.releases, f"cycle {c}: R advanced without a release"
            assert self.releases <= self.advances + 1, f"cycle {c}: a release before R advanced"
        if self.rel_prev is not None and rel16 != self.rel_prev:
            self.rel_changes.append(c)
        self.rel_at[c] = rel16
        self.rel_prev = rel16
        self.tick_prev = self.driven["cur_tick"]
        self.seen_prev = int(self.dut.tick_seen_i.value)
        super().check_release(c, rel16)

    def check_admission(self, c, rel16):
        pending = self.adm_prev
        occupancy = self.occupancy
        self.occupancy_at[c] = occupancy
        try:
            super().check_admission(c, rel16)
        except AssertionError as error:
            raise AssertionError(f"{error}, R of the request cycle {self.rel_at.get(c - 1)}") from None
        if pending is None:
            return
        answer = int(self.dut.adm_rsp_o.value)
        self.decisions.append((c, rel16, occupancy, self.reserve, pending, answer))
        # refused probes are dropped, not retried
        if pending in self.probes and answer != ADM_OK:
            self.adm_queue.remove(pending)

    def probe(self, emit, aheads):
        packet = Packet(emit, aheads, self.rng.randrange(64), self, gates=False)
        self.probes.add(packet)
        self.adm_queue.append(packet)
        return packet

    def busy(self):
        return self.adm_queue or self.adm_current is not None or self.adm_prev is not None

    def edge_counts(self):
        """Decisions whose answer would change with the R of the request cycle (stale), with the
        R of the cycle after the decision (early), without the admission answered in the cycle
        before (chained), or with the events that left the count last in it still counted
        (leaving)."""
        stale = early = chained = leaving = 0
        admitted = {}
        for c, rel, occupancy, reserve, packet, answer in self.decisions:
            rule = (packet.emit, packet.amax, len(packet.events))
            if c - 1 in self.rel_at and admission(*rule, self.rel_at[c - 1], occupancy, reserve) != answer:
                stale += 1
            if c + 1 in self.rel_at and admission(*rule, self.rel_at[c + 1], occupancy, reserve) != answer:
                early += 1
            if c - 1 in admitted and admission(*rule, rel, occupancy - admitted[c - 1], reserve) != answer:
                chained += 1
            if c - 1 in self.occupancy_at:
                left = self.occupancy_at[c - 1] + admitted.get(c - 1, 0) - occupancy
                if left and admission(*rule, rel, occupancy + left, reserve) != answer:
                    leaving += 1
            if answer == ADM_OK:
                admitted[c] = len(packet.events)
        return stale, early, chained, leaving

    def request_offsets(self, decisions):
        """Request cycles relative to the nearest change of R, as the bench sees it."""
        offsets = set()
        for c, *_ in decisions:
            if self.rel_changes:
                change = min(self.rel_changes, key=lambda cycle: abs(c - 1 - cycle))
                offsets.add(c - 1 - change)
        return offsets


def raise_tick_seen(tb, advance):
    """The first tick pulse, with the tick number moving on in the same cycle or not."""
    if advance:
        tb.set_tick(tb.local_tick + 1)
    tb.tick_seen = True
    tb.next_release = tb.local_tick + 1
    tb.first_rel_tick = tb.next_release
    tb.seen_cycle = tb.cycle + 1
    tb.rel_seen = tb.next_release
    tb.dut.tick_seen_i.value = 1


async def fill_to(tb, target, emit, low, high):
    """Packets emitted at emit with events low to high ticks after it, until exactly target
    events are promised and every one of them has entered."""
    refused = tb.results[ADM_ROOM] + tb.results[ADM_WINDOW]
    left = target - tb.occupancy
    assert left >= 0
    while left:
        count = min(MAX_EVENTS, left)
        aheads = [tb.rng.randint(low, high) for _ in range(count)]
        tb.adm_queue.append(Packet(emit, aheads, tb.rng.randrange(64), tb, gates=False))
        left -= count
    while tb.busy() or tb.ev_queue:
        await tb.step()
    await tb.run(4)
    assert tb.occupancy == target
    assert tb.results[ADM_ROOM] + tb.results[ADM_WINDOW] == refused, "a filling packet was refused"


# probes whose answer turns at the step of R to R + 1 + later: the window one from ADM_WINDOW
# to whatever room gives, the reserve one from ADM_ROOM to ADM_OK once the non-gating limit is
# reached
def window_probe(tb, rel, later=0):
    return tb.probe(rel + 1 + later, [TICK_AHEAD])


def reserve_probe(tb, rel, later=0):
    return tb.probe(rel + later, [50])


async def around_change(tb, probes, trigger, lead=4, count=16):
    """One probe a cycle, with trigger called after lead cycles; returns the decisions."""
    rel = tb.rel_now()
    first = len(tb.decisions)
    for index in range(count):
        kind, later = probes[index % len(probes)]
        kind(tb, rel, later)
    await tb.run(lead)
    outcome = trigger()
    if outcome is not None:
        await outcome
    while tb.busy():
        await tb.step()
    await tb.run(10)
    return tb.decisions[first:]


def advance_by(tb, ticks):
    def trigger():
        tb.set_tick(tb.local_tick + ticks)
    return trigger


SINGLE_STEPS = (
    [(window_probe, 0)],
    [(reserve_probe, 0)],
    [(window_probe, 0), (reserve_probe, 0)],
    [(reserve_probe, 0), (window_probe, 0)],
)
TRIPLE_STEPS = [(window_probe, 0), (window_probe, 1), (reserve_probe, 1), (window_probe, 2),
                (reserve_probe, 2), (reserve_probe, 0)]


def assert_edges(tb, decisions, label):
    offsets = tb.request_offsets(decisions)
    assert {-2, -1, 0, 1} <= offsets, f"{label}: request offsets from the change of R {sorted(offsets)}"


@cocotb.test()
async def admit_around_release(dut):
    """Requests in every cycle around single and triple steps of R across the tick wrap, with
    the buffer at the non-gating limit, then the last events up to 7,168 in back-to-back
    requests."""
    tb = await start(dut, 34, start_tick=TICK_MOD - 6, bench=EdgeTb, ticking=False)
    raise_tick_seen(tb, advance=False)
    await tb.run(10)
    rel = tb.rel_now()
    limit = CAPACITY - tb.reserve * BLOCK_EVENTS
    await fill_to(tb, limit, rel, 40, TICK_AHEAD)

    for probes in SINGLE_STEPS:
        rel = tb.rel_now()
        decisions = await around_change(tb, probes, advance_by(tb, 1))
        assert tb.rel_now() == rel + 1
        assert_edges(tb, decisions, "single step")
    rel = tb.rel_now()
    decisions = await around_change(tb, TRIPLE_STEPS, advance_by(tb, 3), count=24)
    assert tb.rel_now() == rel + 3
    assert_edges(tb, decisions, "triple step")
    assert tb.rel_now() > TICK_MOD, "R did not cross the wrap"

    # the reserve filled to the last event by packets in consecutive cycles
    rel = tb.rel_now()
    room = CAPACITY - tb.occupancy
    sizes = [MAX_EVENTS] * (room // MAX_EVENTS) + ([room % MAX_EVENTS] if room % MAX_EVENTS else [])
    for size in sizes:
        tb.probe(rel - 1, [tb.rng.randint(45, 60) for _ in range(size)])
    last = tb.probe(rel - 1, [50])
    later = tb.probe(rel, [50])
    while tb.busy():
        await tb.step()
    assert tb.occupancy == CAPACITY
    tail = tb.decisions[-3:]
    assert [answer for *_, answer in tail] == [ADM_OK, ADM_ROOM, ADM_ROOM]
    assert tail[2][0] - tail[0][0] == 2 and tail[1][4] is last and tail[2][4] is later
    decisions = await around_change(tb, SINGLE_STEPS[2], advance_by(tb, 1))
    assert_edges(tb, decisions, "full buffer")

    stale, early, chained, _ = tb.edge_counts()
    dut._log.info("answers %s, turning on the R of the request cycle %d, of the next cycle %d, "
                  "on the answer before %d", tb.results, stale, early, chained)
    assert stale >= 6 and early >= 6 and chained >= 1
    tb.tick_period = 10
    await tb.drain()
    tb.check_idle()


@cocotb.test()
async def admit_before_tick(dut):
    """R follows the tick number across the wrap until the first tick pulse, is set by it and
    then stays while the tick moves on; requests in every cycle around each change. Run with
    the pulse on a tick step, and after resets around the first enabled cycle with the tick
    stepping one cycle after the pulse."""
    tb = await start(dut, 35, start_tick=TICK_MOD - 3, bench=EdgeTb, ticking=False, reserve=440)
    # the bench counts the first cycle with init_done_i high as the next one
    enable = tb.cycle + 1
    for advance in (True, False):
        if not advance:
            # requests wait through the reset for the first enabled cycle, and the tick steps
            # in the cycle before it, in it or in one of the two after it
            for offset in (-1, 0, 1, 2):
                tb.tick_running = False
                await tb.reset(TICK_MOD - 3)
                rel = tb.local_tick + 1
                first = [window_probe(tb, rel) for _ in range(3)]
                while tb.cycle < enable + offset - 1:
                    await tb.step()
                tb.set_tick(tb.local_tick + 1)
                while tb.busy():
                    await tb.step()
                assert tb.init_cycle == enable
                decisions = tb.decisions[-3:]
                assert [decision[4] for decision in decisions] == first
                assert decisions[0][0] == enable + 1, "a request was not taken in the first enabled cycle"
            await tb.run(4)
            while tb.ev_queue:
                await tb.step()
            await tb.run(4)
        rel = tb.rel_now()
        limit = CAPACITY - tb.reserve * BLOCK_EVENTS
        await fill_to(tb, limit, rel, 40, TICK_AHEAD)

        for probes in SINGLE_STEPS:
            rel = tb.rel_now()
            decisions = await around_change(tb, probes, advance_by(tb, 1))
            assert tb.rel_now() == rel + 1 and not tb.tick_seen
            assert_edges(tb, decisions, "R following the tick")
        assert tb.rel_now() > TICK_MOD, "R did not cross the wrap"
        rel = tb.rel_now()
        decisions = await around_change(tb, TRIPLE_STEPS, advance_by(tb, 3), count=24)
        assert tb.rel_now() == rel + 3
        assert_edges(tb, decisions, "tick step of three")

        # the first pulse, with a hold on the closure so that only the tick moves afterwards
        async def first_pulse():
            raise_tick_seen(tb, advance)
            tb.outstanding[tb.local_tick] = 1
            if not advance:
                await tb.step()
                tb.set_tick(tb.local_tick + 1)

        rel = tb.rel_now()
        changes = len(tb.rel_changes)
        decisions = await around_change(tb, SINGLE_STEPS[2], first_pulse, count=20)
        held = tb.rel_now()
        assert held == rel + int(advance), f"R {held} after the first pulse, {rel} before it"
        if advance:
            assert_edges(tb, decisions, "first pulse")
        else:
            assert len(tb.rel_changes) == changes, "R moved at the first pulse"
        await around_change(tb, SINGLE_STEPS[3], advance_by(tb, 2))
        assert tb.rel_now() == held and not tb.releases, "R followed the tick after the first pulse"

        # the hold ends and R steps up to the tick
        hold = held - 1

        def end_hold():
            del tb.outstanding[hold]

        decisions = await around_change(tb, TRIPLE_STEPS, end_hold, count=24)
        assert tb.rel_now() == tb.local_tick + 1 > held + 1
        assert_edges(tb, decisions, "steps after the hold")

        stale, early, _, _ = tb.edge_counts()
        dut._log.info("answers %s, turning on the R of the request cycle %d, of the next cycle %d",
                      tb.results, stale, early)
        assert stale >= 6 and early >= 6
        tb.tick_period = 10
        await tb.drain()
        tb.check_idle()


async def expect_answers(tb, cases):
    """Requests in consecutive cycles, each (emit, aheads, answer)."""
    first = len(tb.decisions)
    for emit, aheads, _ in cases:
        tb.probe(emit, aheads)
    while tb.busy():
        await tb.step()
    decisions = tb.decisions[first:]
    assert decisions[-1][0] - decisions[0][0] == len(cases) - 1, "requests not in consecutive cycles"
    for (emit, aheads, expect), decision in zip(cases, decisions):
        assert decision[-1] == expect, f"emit {emit}, aheads {aheads}: answer {decision[-1]}, wanted {expect}"


async def set_reserve(tb, reserve):
    tb.reserve = reserve
    tb.dut.cfg_i.value = pack_cfg(reserve, tb.threshold)
    await tb.run(4)


@cocotb.test()
async def admit_rule_edges(dut):
    """Window and room edges at R = 0xFFFF and R = 0: events 62 to 65 ticks past R, the
    signed wrap of the window at 2^15, emit ticks R - 1 and R at both limits, a reserve above
    the limit, and requests in consecutive cycles that meet at the limit."""
    tb = await start(dut, 38, start_tick=TICK_MOD - 8, bench=EdgeTb, ticking=False, reserve=2)
    tb.set_tick(TICK_MOD - 2)
    await tb.run(3)
    raise_tick_seen(tb, advance=False)
    await tb.run(6)
    rel = tb.rel_now()
    assert rel & 0xFFFF == 0xFFFF
    far = 0x7FFF - TICK_AHEAD

    # window, empty buffer
    await expect_answers(tb, [
        (rel, [TICK_AHEAD], ADM_OK),
        (rel + 1, [TICK_AHEAD], ADM_WINDOW),
        (rel + 1, [62, 3], ADM_OK),
        (rel + 2, [TICK_AHEAD, 1], ADM_WINDOW),
        (rel - 1, [TICK_AHEAD], ADM_OK),
        (rel + far, [TICK_AHEAD], ADM_WINDOW),
        (rel + 1, [TICK_AHEAD], ADM_WINDOW),
        (rel, [1, 2, TICK_AHEAD], ADM_OK),
    ])

    # a reserve of 448 blocks or more leaves nothing to packets that do not gate
    for reserve in (460, 448):
        await set_reserve(tb, reserve)
        await expect_answers(tb, [
            (rel, [30], ADM_ROOM),
            (rel - 1, [30], ADM_OK),
            (rel + 1, [30], ADM_ROOM),
            (rel - 2, [30, 31], ADM_OK),
        ])
    await set_reserve(tb, 447)
    room = CAPACITY - 447 * BLOCK_EVENTS - tb.occupancy
    assert 0 < room <= MAX_EVENTS
    await expect_answers(tb, [(rel, [30] * (room + 1), ADM_ROOM), (rel, [30] * room, ADM_OK),
                              (rel, [30], ADM_ROOM)])
    await set_reserve(tb, 2)

    # emit R - 1 and R at the non-gating limit
    limit = CAPACITY - tb.reserve * BLOCK_EVENTS
    await fill_to(tb, limit - 3, rel, 41, 62)
    await expect_answers(tb, [
        (rel, [45] * 4, ADM_ROOM),
        (rel - 1, [45] * 4, ADM_OK),
        (rel, [45], ADM_ROOM),
        (rel + 1, [45], ADM_ROOM),
        (rel - 1, [45], ADM_OK),
        (rel + far + 1, [TICK_AHEAD], ADM_ROOM),
        (rel + far, [TICK_AHEAD], ADM_WINDOW),
        (rel + 1, [TICK_AHEAD], ADM_WINDOW),
    ])

    # one step of R to 0, then emit R - 1 and R at 7,168
    decisions = await around_change(tb, SINGLE_STEPS[2], advance_by(tb, 1))
    assert_edges(tb, decisions, "step to 0")
    rel = tb.rel_now()
    assert rel & 0xFFFF == 0
    await fill_to(tb, CAPACITY - MAX_EVENTS - 2, rel - 1, 41, 62)
    await expect_answers(tb, [
        (rel, [50] * 2, ADM_ROOM),
        (rel - 1, [50] * 2, ADM_OK),
        (rel - 1, [50] * MAX_EVENTS, ADM_OK),
        (rel - 1, [50], ADM_ROOM),
        (rel - 2, [50], ADM_ROOM),
        (rel, [50], ADM_ROOM),
        (rel + 1, [TICK_AHEAD], ADM_WINDOW),
        (rel - 1, [TICK_AHEAD], ADM_ROOM),
    ])
    assert tb.occupancy == CAPACITY
    _, _, chained, _ = tb.edge_counts()
    assert chained >= 1
    tb.tick_period = 10
    await tb.drain()
    tb.check_idle()


def random_request(tb):
    """A packet against the R the bench last saw: bulk far ahead, at the window edge of R or
    of one of the next two values, or a few events emitted around R."""
    rng = tb.rng
    rel = tb.rel_now()
    roll = rng.random()
    if roll < 0.4:
        emit = rel + rng.randint(0, 1)
        aheads = [rng.randint(20, 62) for _ in range(MAX_EVENTS)]
    elif roll < 0.7:
        amax = rng.randint(40, TICK_AHEAD)
        emit = rel + rng.randint(0, 2) + 64 + rng.randint(-1, 1) - amax
        aheads = [amax] + [rng.randint(1, amax) for _ in range(rng.randint(0, MAX_EVENTS - 1))]
    else:
        emit = rel + rng.randint(-2, 2)
        aheads = [rng.randint(1, 12) for _ in range(rng.randint(1, 6))]
    tb.probe(emit, aheads)


@cocotb.test()
async def admit_random_edges(dut):
    """Random requests at the window and reserve edges in every cycle, across the tick wrap,
    while R steps at random times behind a slow, fast or stopped sink, under five reserves."""
    # the run's seed moves the stream, and seed 1 gives the stream of 39
    tb = await start(dut, 38 + cocotb.RANDOM_SEED, start_tick=TICK_MOD - 60, bench=EdgeTb, reserve=124)
    tb.obey_rnr = False
    phases = ((5_000, 12, 0.6, 124), (1_000, 12, 1.0, 124), (5_000, 6, 0.0, 440), (5_000, 8, 0.2, 400),
              (4_000, 16, 0.1, 300))
    for cycles, period, pause, reserve in phases:
        while tb.busy():
            await tb.step()
        await set_reserve(tb, reserve)
        tb.tick_period = period
        tb.pause_rate = pause
        for _ in range(cycles):
            # the tick waits while R is far behind, so that the drain at the end stays short
            tb.tick_running = tb.local_tick - tb.rel_now() < 12
            if len(tb.adm_queue) < 2 and len(tb.ev_queue) < 64:
                random_request(tb)
            await tb.step()
    stale, early, chained, leaving = tb.edge_counts()
    dut._log.info("answers %s, reserve used %d, R changes %d, turning on the R of the request "
                  "cycle %d, of the next cycle %d, on the answer before %d, on the events that "
                  "left last %d", tb.results, tb.reserve_used, len(tb.rel_changes), stale, early,
                  chained, leaving)
    tb.tick_period = 10
    await tb.drain()
    tb.check_idle()
    assert stale >= 100 and early >= 100 and chained >= 50 and leaving >= 50 and tb.reserve_used >= 100
    assert tb.rel_now() > TICK_MOD, "R did not cross the wrap"
