import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from dv.env import stats as stat_check
from dv.env.network import NORMAL_CREDITS, PortIn, Router
from dv.model.codec import make_event
from dv.model.counters import CounterRecord
from dv.model.refmodel import InstanceModel, Sizes
from dv.model.scoreboard import CheckError, Scoreboard

PERIOD_PS = 2778

# register offsets
REG_ID = 0x000
REG_CONFIG = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_LOCAL_EP = 0x010
REG_EPOCH = 0x014
REG_CORE_ENABLE = 0x018
REG_SUB_MASK_LO = 0x020
REG_SUB_MASK_HI = 0x024
REG_PEER_MASK_LO = 0x028
REG_PEER_MASK_HI = 0x02C
REG_RELEASE_TICK = 0x04C
REG_CREDITS = 0x050
REG_FREE = 0x054
REG_PAIR_UP_LO = 0x058
REG_PAIR_UP_HI = 0x05C
REG_INT_STATUS = 0x060
REG_CORE_FLAGS = 0x068
REG_LOG_STATUS = 0x070
REG_TBL_ADDR = 0x080
REG_TBL_DATA_LO = 0x084
REG_TBL_DATA_HI = 0x088
REG_TBL_CMD = 0x08C
REG_STAT = 0x400
REG_CORE_DROP = 0x600

REG_SILENCE_TIMEOUT = 0x09C
REG_LOW_MARK = 0x0A0

ID_VALUE = 0x54485241
SILENCE_TIMEOUT_RESET = 16384
LOW_MARK_RESET = 32
RETX_SLOTS = 256
TBL_WRITE = 1

STAT_EV_ACCEPTED = 0
STAT_EV_DROPPED = 1
STAT_COPIES = 2
STAT_EMPTY_MAP = 3
STAT_DATA_SENT = 5
STAT_RETX_SENT = 6
STAT_RX_CRC = 11
STAT_RX_DUPLICATE = 17
STAT_RX_ROB_FULL = 20
STAT_EV_DELIVERED = 22
STAT_EV_LATE = 23
STAT_TICK_ERRORS = 34

EP_A = 4
EP_B = 9

# multicast groups (neuron bits 13:7) set up in every table
GROUP_TO_B = 0
GROUP_TO_A = 1
GROUP_TO_BOTH = 2
GROUP_EMPTY = 3
ALL_GROUPS = [GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH]


def cycles_of(sim_time):
    return round(sim_time / PERIOD_PS)


class Side:
    """Signals, drivers and models around one instance."""

    def __init__(self, env, prefix, ep, sizes):
        dut = env.dut
        self.env = env
        self.prefix = prefix
        self.ep = ep
        self.sizes = sizes
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "rst_n", "ev_valid", "ev_ready", "ev_data", "tick", "tick_num", "irq", "link_down",
            "link_tx_valid", "link_tx_vc", "link_tx_last", "link_tx_flit", "link_tx_credit",
            "link_rx_valid", "link_rx_vc", "link_rx_last", "link_rx_flit", "link_rx_credit")}
        self.apb = ApbMaster(ApbBus.from_prefix(dut, f"{prefix}_apb"), dut.clk,
                             timeout_max=40000, seednum=env.seed)
        self.apb.log.setLevel(logging.WARNING)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"{prefix}_m_axis"), dut.clk,
                                  reset=self.sig["rst_n"], reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        self.model = InstanceModel(sizes, local_ep=ep)
        self.queues = [deque() for _ in range(sizes.cores)]
        self.valid = 0
        self.data = [0] * sizes.cores
        self.driven = None
        self.p_valid = 1.0
        self.tick_seen = False
        self.transfers = 0
        self.serial = 0
        self.tick_out = 0
        self.rx_driven = None
        self.credit_driven = None
        self.beats = 0
        self.ready_early = 0

    # stimulus
    def new_event(self, group, ahead, rng, core_neuron=None):
        """A unique event for a multicast group, due ahead ticks after the tick it is offered in."""
        self.serial += 1
        neuron = (group << 7) | (core_neuron if core_neuron is not None else rng.randrange(128))
        base = make_event(chip=rng.randrange(16), core=rng.randrange(128), neuron=neuron,
                          payload=(self.serial >> 15) & 0xFF, flags=self.serial & 0x7FFF)
        return ahead, base

    def offer(self, port, group, ahead, rng):
        self.queues[port].append(self.new_event(group, ahead, rng))

    def queued(self):
        return sum(len(q) for q in self.queues) + bin(self.valid).count("1")

    def sample_transfers(self, cycle):
        if not self.valid:
            return 0
        ready = int(self.sig["ev_ready"].value)
        done = ready & self.valid
        if ready and not self.tick_seen:
            self.ready_early += 1
            self.env.fail(f"{self.ep}: event port ready before the first tick pulse")
        port = 0
        bits = done
        while bits:
            if bits & 1:
                result = self.model.offer(port, self.data[port], cycle)
                self.env.scoreboard.accepted(self.ep, result)
                self.valid &= ~(1 << port)
                self.transfers += 1
            bits >>= 1
            port += 1
        return done

    def refill(self, rng):
        for port, queue in enumerate(self.queues):
            if self.valid >> port & 1 or not queue:
                continue
            if self.p_valid < 1.0 and rng.random() >= self.p_valid:
                continue
            if self.model.cur_tick is None:
                continue
            ahead, base = queue.popleft()
            tick = (self.model.cur_tick + ahead) % 65536
            self.data[port] = base | (tick << 23)
            self.valid |= 1 << port

    def drive_events(self):
        state = (self.valid, tuple(self.data))
        if state == self.driven:
            return
        self.driven = state
        word = 0
        for port in reversed(range(self.sizes.cores)):
            word = (word << 64) | self.data[port]
        self.sig["ev_data"].value = word
        self.sig["ev_valid"].value = self.valid

    def link_inputs(self):
        inp = PortIn(link_down=int(self.sig["link_down"].value))
        inp.tx_valid = int(self.sig["link_tx_valid"].value)
        if inp.tx_valid:
            inp.tx_vc = int(self.sig["link_tx_vc"].value)
            inp.tx_last = int(self.sig["link_tx_last"].value)
            inp.tx_flit = int(self.sig["link_tx_flit"].value)
        inp.rx_credit = int(self.sig["link_rx_credit"].value)
        return inp

    def drive_link(self, out):
        if out.rx_valid or self.rx_driven:
            self.sig["link_rx_valid"].value = out.rx_valid
            self.sig["link_rx_vc"].value = out.rx_vc
            self.sig["link_rx_last"].value = out.rx_last
            self.sig["link_rx_flit"].value = out.rx_flit
            self.rx_driven = out.rx_valid
        if out.tx_credit != self.credit_driven:
            self.sig["link_tx_credit"].value = out.tx_credit
            self.credit_driven = out.tx_credit

    # configuration
    async def write(self, addr, value):
        await self.apb.write(addr, value)

    async def read(self, addr):
        data = await self.apb.read(addr)
        return int.from_bytes(data, "little")

    async def raw_read(self, addr):
        """One APB read driven by hand, for a register that may not be built yet: returns the
        data and PSLVERR, where the bus functional model would stop on the error."""
        dut, clk = self.env.dut, self.env.dut.clk
        bus = {name: getattr(dut, f"{self.prefix}_apb_{name}") for name in (
            "psel", "penable", "pwrite", "paddr", "pready", "prdata", "pslverr")}
        await RisingEdge(clk)
        bus["psel"].value, bus["penable"].value = 1, 0
        bus["pwrite"].value, bus["paddr"].value = 0, addr
        await RisingEdge(clk)
        bus["penable"].value = 1
        while True:
            await RisingEdge(clk)
            if int(bus["pready"].value):
                break
        result = int(bus["prdata"].value), int(bus["pslverr"].value)
        bus["psel"].value, bus["penable"].value = 0, 0
        return result

    async def configure(self, sub_eps, peer_eps, epoch, groups):
        model = self.model
        sub = sum(1 << e for e in sub_eps)
        peer = sum(1 << e for e in peer_eps)
        await self.write(REG_LOCAL_EP, self.ep)
        await self.write(REG_EPOCH, epoch)
        await self.write(REG_SUB_MASK_LO, sub & 0xFFFFFFFF)
        await self.write(REG_SUB_MASK_HI, sub >> 32)
        await self.write(REG_PEER_MASK_LO, peer & 0xFFFFFFFF)
        await self.write(REG_PEER_MASK_HI, peer >> 32)
        model.local_ep, model.epoch, model.sub_mask, model.peer_mask = self.ep, epoch, sub, peer
        for group, eps in groups.items():
            bitmap = sum(1 << e for e in eps)
            await self.write(REG_TBL_DATA_LO, bitmap & 0xFFFFFFFF)
            await self.write(REG_TBL_DATA_HI, bitmap >> 32)
            for core in range(self.sizes.cores):
                await self.write(REG_TBL_ADDR, (core << 7) | group)
                await self.write(REG_TBL_CMD, TBL_WRITE)
                model.set_entry(core, group, bitmap)
        await self.write(REG_CTRL, 1)
        model.enable = True


class PairEnv:
    """Two instances over the network model, with their drivers, sinks and scoreboard."""

    def __init__(self, dut, layout=True, seed=1, credits=NORMAL_CREDITS, faults=None,
                 drain=1.0, watchdog=20000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.pair")
        self.seed = seed
        self.rng = random.Random(seed)
        self.sizes = Sizes.build(layout)
        self.sides = {EP_A: Side(self, "a", EP_A, self.sizes), EP_B: Side(self, "b", EP_B, self.sizes)}
        self.a = self.sides[EP_A]
        self.b = self.sides[EP_B]
        self.credits = credits
        self.faults = faults
        self.drain_rate = drain
        self.watchdog = watchdog
        self.errors = []
        self.cycle = 0
        self.progress = 0
        self.tick_period = None
        self.next_tick = None
        self.tick_number = None
        self.tick_hold = False
        self.ticks_sent = 0
        self.in_reset = True
        self.loop = None
        self.collectors = []
        self.stats = {"flits": {EP_A: 0, EP_B: 0}, "beats": {EP_A: 0, EP_B: 0}}
        self.silence_timeout = {ep: SILENCE_TIMEOUT_RESET for ep in self.sides}
        self.new_life()

    def new_life(self):
        if not hasattr(self, "router"):
            self.router = Router([EP_A, EP_B], credits=self.credits, faults=self.faults,
                                 seed=self.seed, drain=self.drain_rate)
        self.scoreboard = Scoreboard({ep: s.model for ep, s in self.sides.items()}, log=self.log)
        self.router.on_sent[:] = [self.scoreboard.packet_sent, self._count_flits]
        self.router.on_arrived[:] = [self.scoreboard.packet_arrived]
        self.wire = stat_check.WireCount(self)
        self.wire.attach(self.router)
        self.counters = CounterRecord(self)

    def _count_flits(self, src, pkt, cycle):
        self.stats["flits"][src] += len(pkt.flits)

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)

    # bring-up
    async def start(self, reset_cycles=10):
        # a definite falling edge of the reset before the first clock edge, so that flops
        # started from random values are cleared by the asynchronous reset
        self.dut.clk.value = 0
        for level in (1, 0):
            for side in self.sides.values():
                side.sig["rst_n"].value = level
            await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start(start_high=False))
        for side in self.sides.values():
            for name in ("ev_valid", "ev_data", "tick", "tick_num", "link_tx_credit",
                         "link_rx_valid", "link_rx_vc", "link_rx_last", "link_rx_flit"):
                side.sig[name].value = 0
        await self.reset(reset_cycles)
        self.progress = cycles_of(get_sim_time())
        self.loop = cocotb.start_soon(self._run())
        for side in self.sides.values():
            self.collectors.append(cocotb.start_soon(self._collect(side)))

    async def reset(self, cycles=10, on_release=None, offset=False):
        """With offset the reset falls and rises half a cycle after a rising edge."""
        self.in_reset = True
        edge = FallingEdge if offset else RisingEdge
        if offset:
            await FallingEdge(self.dut.clk)
        for side in self.sides.values():
            side.sig["rst_n"].value = 0
        for _ in range(cycles):
            await edge(self.dut.clk)
        for side in self.sides.values():
            side.sig["rst_n"].value = 1
        if on_release:
            on_release()
        self.in_reset = False

    async def configure(self, epoch=3, groups=None, sub=(), peer=()):
        """Both instances have both endpoints in their masks, and sub and peer besides."""
        groups = groups or {GROUP_TO_B: [EP_B], GROUP_TO_A: [EP_A], GROUP_TO_BOTH: [EP_A, EP_B],
                            GROUP_EMPTY: []}
        both = [EP_A, EP_B]
        tasks = [cocotb.start_soon(s.configure(both + list(sub), both + list(peer), epoch, groups))
                 for s in self.sides.values()]
        for task in tasks:
            await task

    async def wait_pairs_up(self, limit=20000):
        """Wait until every instance has its pair with each endpoint of the system up."""
        want = sum(1 << ep for ep in self.sides)
        for side in self.sides.values():
            start = self.cycle
            while True:
                low, error = await side.raw_read(REG_PAIR_UP_LO)
                if error:
                    # before the resync handshake is built every pair is up
                    self.log.warning(f"{side.ep}: PAIR_UP_LO not mapped, pairs taken as up")
                    break
                high, _ = await side.raw_read(REG_PAIR_UP_HI)
                if ((high << 32) | low) & want == want:
                    break
                if self.cycle - start > limit:
                    raise CheckError(f"{side.ep}: pairs up {(high << 32) | low:#x} after {limit} "
                                     f"cycles, expected {want:#x}")
                await self.cycles(20)

    def start_ticks(self, first=1000, period=400):
        self.tick_number = (first - 1) % 65536
        self.tick_period = period
        self.next_tick = self.cycle + 2

    def set_tick_period(self, period):
        self.tick_period = period

    # main loop
    async def _run(self):
        clk = self.dut.clk
        tick_driven = 0
        while True:
            await RisingEdge(clk)
            self.cycle = cycles_of(get_sim_time())
            cycle = self.cycle
            self.scoreboard.now = cycle

            # transfers at this edge belong to the tick before any pulse of this edge
            for side in self.sides.values():
                if side.sample_transfers(cycle):
                    self.progress = cycle
            if tick_driven:
                for side in self.sides.values():
                    side.model.tick(self.tick_number)
                    side.tick_seen = True
                    self.scoreboard.tick_pulse(side.ep, cycle, self.tick_number)

            inputs = {ep: s.link_inputs() for ep, s in self.sides.items()}
            for inp in inputs.values():
                if inp.tx_valid:
                    self.progress = cycle
            outputs = self.router.step(inputs, cycle)
            for ep, side in self.sides.items():
                side.drive_link(outputs[ep])

            tick_driven = 0
            if self.next_tick is not None and cycle + 1 >= self.next_tick and not self.tick_hold:
                tick_driven = 1
                self.tick_number = (self.tick_number + 1) % 65536
                self.next_tick = cycle + 1 + self.tick_period
                self.ticks_sent += 1
            for side in self.sides.values():
                side.sig["tick"].value = tick_driven
                if tick_driven:
                    side.sig["tick_num"].value = self.tick_number
                side.refill(self.rng)
                side.drive_events()

            if self.router.errors:
                for message in self.router.errors:
                    self.fail(f"router: {message}")
                self.router.errors.clear()
            if cycle - self.progress > self.watchdog and not self.in_reset:
                self.fail(f"watchdog: no progress for {self.watchdog} cycles")
                self.progress = cycle

    async def _collect(self, side):
        while True:
            frame = await side.sink.recv(compact=False)
            self.take_frame(side, frame)

    def take_frame(self, side, frame):
        lanes = 16
        beats = []
        for k in range(0, len(frame.tdata), lanes):
            data = int.from_bytes(bytes(frame.tdata[k:k + lanes]), "little")
            keep = sum(bit << i for i, bit in enumerate(frame.tkeep[k:k + lanes]))
            user = frame.tuser[k]
            beats.append((data, keep, user, k + lanes >= len(frame.tdata)))
        user = beats[0][2]
        if any(b[2] != user for b in beats):
            self.fail(f"{side.ep}: TUSER changes inside tick {user & 0xFFFF}")
        side.beats += len(beats)
        self.stats["beats"][side.ep] += len(beats)
        self.progress = max(self.progress, cycles_of(frame.sim_time_end))
        self.scoreboard.tick_delivered(side.ep, user & 0xFFFF, beats,
                                       cycles_of(frame.sim_time_start), bool(user >> 16 & 1),
                                       end=cycles_of(frame.sim_time_end))

    # helpers for tests
    def check(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} failures, first: {self.errors[0]}")
        self.scoreboard.check()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            if self.errors or self.scoreboard.errors:
                self.check()

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
            if self.errors or self.scoreboard.errors:
                self.check()
        raise CheckError(f"{what} not reached within {limit} cycles")

    async def wait_offers(self, limit=50000):
        await self.wait_until(lambda: all(s.queued() == 0 for s in self.sides.values()),
                              limit, "all offers taken")

    def last_delivered(self, ep):
        done = self.scoreboard.delivered_ticks[ep]
        return done[-1] if done else None

    async def drain(self, ticks=66, period=100, limit=60000):
        """Tick fast until every accepted event has been delivered, then run the final checks."""
        await self.wait_offers()
        self.set_tick_period(period)
        start = self.ticks_sent
        await self.wait_until(
            lambda: all(self.scoreboard.pending[ep] == 0 for ep in self.sides)
            or self.ticks_sent - start >= ticks,
            limit, "delivery of every pending event")
        await self.cycles(3 * period)
        self.scoreboard.finish()
        if self.errors or self.scoreboard.errors:
            await self.diagnostics()
        self.check()

    async def diagnostics(self):
        """Log the receive-side counters that explain a loss."""
        names = {STAT_EV_LATE: "late events", STAT_RX_ROB_FULL: "rx no room",
                 STAT_RX_DUPLICATE: "rx duplicate", STAT_RETX_SENT: "retransmissions",
                 STAT_RX_CRC: "rx crc", STAT_EV_DELIVERED: "events delivered"}
        for ep, side in self.sides.items():
            stats = await self.read_stats(side, list(names))
            text = ", ".join(f"{names[i]} {v}" for i, v in stats.items())
            self.log.error(f"{ep}: counters {text}, scoreboard delivered {self.scoreboard.delivered[ep]}")

    def offer_random(self, side, count, groups, ahead=(1, 3), ports=None):
        ports = list(range(self.sizes.cores)) if ports is None else ports
        for _ in range(count):
            port = self.rng.choice(ports)
            side.offer(port, self.rng.choice(groups), self.rng.randint(*ahead), self.rng)

    def random_ready(self, side, busy):
        """Pause the delivery port in runs so that TREADY is low for about busy of the cycles."""
        rng = random.Random(self.seed * 7 + side.ep)

        def pauses():
            while True:
                paused = rng.random() < busy
                for _ in range(rng.randint(1, 40)):
                    yield paused

        side.sink.set_pause_generator(pauses())

    async def restart(self, reset_cycles=20, on_release=None, offset=False):
        """Reset both instances in mid-traffic; what was in flight is lost with them."""
        self.next_tick = None
        for side in self.sides.values():
            while not side.sink.empty():
                self.take_frame(side, side.sink.recv_nowait(compact=False))
        self.scoreboard.finish(drained=False)
        self.check()
        self.in_reset = True
        for side in self.sides.values():
            side.model = InstanceModel(self.sizes, local_ep=side.ep)
            side.tick_seen = False
            side.queues = [deque() for _ in range(self.sizes.cores)]
            side.valid = 0
        self.new_life()
        await self.reset(reset_cycles, on_release, offset)

    async def read_across_reset(self, addr, reset_cycles, limit=200):
        """An APB read on every instance whose first access cycle starts a restart of both. The
        master is not reset and holds the access until PREADY, as APB4 requires. Returns per
        endpoint the cycles from the release of the reset to PREADY with PRDATA and PSLVERR, or
        None when PREADY stayed low for limit cycles, after which the access is dropped."""
        clk = self.dut.clk
        buses = {ep: {name: getattr(self.dut, f"{side.prefix}_apb_{name}") for name in (
            "psel", "penable", "pwrite", "paddr", "pready", "prdata", "pslverr")}
            for ep, side in self.sides.items()}
        await RisingEdge(clk)
        for bus in buses.values():
            bus["psel"].value, bus["penable"].value = 1, 0
            bus["pwrite"].value, bus["paddr"].value = 0, addr
        await RisingEdge(clk)
        for bus in buses.values():
            bus["penable"].value = 1
        await self.restart(reset_cycles)
        results = {ep: None for ep in buses}
        for count in range(1, limit + 1):
            await RisingEdge(clk)
            for ep, bus in buses.items():
                if results[ep] is None and bus["psel"].value and int(bus["pready"].value):
                    results[ep] = (count, int(bus["prdata"].value), int(bus["pslverr"].value))
                    bus["psel"].value, bus["penable"].value = 0, 0
            if all(result is not None for result in results.values()):
                break
        for bus in buses.values():
            bus["psel"].value, bus["penable"].value = 0, 0
        return results

    async def read_stats(self, side, indices):
        return {i: await side.read(REG_STAT + 4 * i) for i in indices}

    async def quiesce(self, quiet=1500, limit=40000):
        """Hold the tick pulses and wait until the link has been idle for quiet cycles."""
        self.tick_hold = True
        last = self.cycle
        flits = None
        for _ in range(limit):
            # an endpoint without an instance never acknowledges, so what is re-sent to it
            # does not count
            now = (self.wire.flits_to_instances(EP_A), self.wire.flits_to_instances(EP_B))
            if now != flits or not self.router.idle(ignore_sinks=True):
                flits, last = now, self.cycle
            elif self.cycle - last >= quiet:
                return
            await self.cycles(1)
        raise CheckError(f"link not idle for {quiet} cycles within {limit} cycles")

    async def check_counters(self, overrides=None):
        """Compare every statistics counter and the drop counters with the model and the wire.

        overrides maps an endpoint to {counter: value} for values that a test knows better.
        """
        await self.quiesce()
        failures = []
        for ep, side in self.sides.items():
            before = stat_check.expected(self, ep)
            stats = await self.read_stats(side, range(stat_check.NUM_STATS))
            self.log.info(f"{ep}: counters " + " ".join(f"{i}:{v}" for i, v in stats.items() if v))
            failures += [f"{ep}: {m}" for m in stat_check.compare(
                self, ep, stats, (overrides or {}).get(ep), before=before)]
            model = side.model
            for core in range(self.sizes.cores):
                word0 = await side.read(REG_CORE_DROP + 8 * core)
                word1 = await side.read(REG_CORE_DROP + 8 * core + 4)
                d = model.drops[core]
                seen = (word0 & 0xFFFF, word0 >> 16, word1 & 0xFFFF)
                if seen != (d["police"], d["tick range"], d["disabled"]):
                    failures.append(f"{ep}: CORE_DROP of core {core} reads {seen}, expected "
                                    f"{(d['police'], d['tick range'], d['disabled'])}")
        free = {ep: await side.read(REG_FREE) & 0x1FF for ep, side in self.sides.items()}
        failures += [f"{ep}: {n} free retransmit slots after the link went idle, expected "
                     f"{RETX_SLOTS}" for ep, n in free.items() if n != RETX_SLOTS]
        if failures:
            for message in failures:
                self.fail(message)
            raise CheckError(f"{len(failures)} counter failures: " + "; ".join(failures))
        self.tick_hold = False
        self.check()


async def bring_up(dut, seed=1, first_tick=1000, period=400, **kwargs):
    env = PairEnv(dut, seed=seed, **kwargs)
    await env.start()
    await env.configure()
    await env.wait_pairs_up()
    env.start_ticks(first_tick, period)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    return env


async def random_traffic(dut, seed, period, p_valid, per_core=0, total=0, ahead=(1, 3),
                         busy=None, groups=ALL_GROUPS, **kwargs):
    """Both instances offer total events, or per_core for each port, at random ports and groups,
    then drain."""
    env = await bring_up(dut, seed=seed, period=period, **kwargs)
    for side in env.sides.values():
        if busy is not None:
            env.random_ready(side, busy)
        side.p_valid = p_valid
        env.offer_random(side, total or per_core * env.sizes.cores, groups, ahead=ahead)
    await env.drain()
    await env.check_counters()
    return env
