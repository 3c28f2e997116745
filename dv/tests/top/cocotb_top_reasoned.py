import cocotb
from cocotb.triggers import RisingEdge

from dv.env.network import ChannelFaults, SilentEndpoint
from dv.env.pair_env import (EP_A, EP_B, GROUP_TO_B, REG_STAT, REG_SUB_MASK_LO, PairEnv,
                             bring_up)
from dv.env.stats import tick_before
from dv.model.codec import (SEQ_MOD, TYPE_DATA, TYPE_RS_ACK, TYPE_RS_CONF, TYPE_RS_REQ,
                            TYPE_SACK, TYPE_TCLOSE, VC_CTRL)
from dv.model.scoreboard import CheckError, unwrap

from cocotb_top_corner import write_results
from cocotb_top_fail import REG_RESET_ID, REG_RESYNC, check_resync, offer_both, pairs_up, start_pair
from cocotb_top_model_cases import LinkLog

REG_ACK_CTRL = 0x034
REG_TC_RESEND = 0x03C
ACK_AGE_RESET = 128
STAT_PAIR_RESTARTS = 41

# tick markers owed at the ingress when the ports stop being ready: the ingress section of the
# specification says six, its ticks section seven
MARKERS_LOW = 6
MARKERS_HIGH = 7
# cycles from a tick pulse at the pins to the marker at the ingress, and from there to a ready
# change at the pins
MARKER_REACTION = 4
# idle cores that each stamp one event in one of the ticks while the ingress is held back
STAMPING_CORES = 10

# a pulse period at the minimum of the specification keeps a tick-close build in progress
SHORTEST_PERIOD = 64
# the reads of a build take 117 to 163 cycles under load, so a build is in progress most of the
# time at this period, while fewer markers pass during one build than at the shortest period
BUSY_PERIOD = 128

EP_GONE = 14
GONE_TC_RESEND = 300
# the latency of a tick-close on a lightly loaded link varies by a few cycles with the phase of
# the closes and reads ahead of it; the testbench allows this much above the best case
CLOSE_SLACK = 8

# the specification gives no rate at which control packets are taken, so the testbench allows a
# full control receive buffer at the router for this many cycles in a row
CONTROL_STALL = 64


def mask_of(*endpoints):
    return sum(1 << e for e in endpoints)


async def write_sub_mask(env, side, endpoints):
    await side.write(REG_SUB_MASK_LO, mask_of(*endpoints) & 0xFFFFFFFF)
    side.model.sub_mask = mask_of(*endpoints)


class ReadyLog:
    """Every cycle's ready and valid words of one instance's event ports."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.samples = []  # (cycle, ready, valid)
        self.last = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        ready = self.side.sig["ev_ready"]
        valid = self.side.sig["ev_valid"]
        while True:
            await RisingEdge(self.env.dut.clk)
            sample = (self.env.cycle, int(ready.value), int(valid.value))
            self.samples.append(sample)
            if sample[1] & sample[2]:
                self.last = sample[0]

    def last_transfer(self):
        return self.last

    def ready_at(self, cycle, port):
        for c, r, _ in reversed(self.samples):
            if c <= cycle:
                return r >> port & 1
        return None


@cocotb.test()
async def test_markers_hold_ports(dut):
    """The link of a takes no flit, so the backlog bound stops the assembler and the ingress
    queue fills while ticks go on. In each tick after that one more idle core offers one event,
    which its empty input register takes and stamps, so every tick that ends has a tick-close
    owed at the ingress. With six or seven owed, a port whose input register is empty must stop
    being ready; after the link resumes every event is delivered once, in its bin."""
    env = await bring_up(dut, seed=91, layout=False, period=400)
    a = env.a
    cores = env.sizes.cores
    busy = cores - STAMPING_CORES - 1
    idle = cores - 1
    log = ReadyLog(env, a)

    # a flit of a that the router never takes returns no credit
    held = [True]
    drain = env.router._drain
    env.router._drain = lambda port: None if held[0] and port.ep == EP_A else drain(port)

    a.p_valid = 1.0
    for port in range(busy):
        for _ in range(100):
            a.offer(port, GROUP_TO_B, env.rng.randint(30, 45), env.rng)

    for _ in range(20000):
        last = log.last_transfer()
        if last is not None and env.cycle - last > 300:
            break
        await env.cycles(1)
    else:
        raise CheckError("the ports of a never stopped taking events with the link held")
    stuck = log.last_transfer()
    waiting = sum(len(q) for q in a.queues)

    # one event stamped in every tick, then a pulse; the last transfer was stamped too, so a
    # regular pulse after it also ends a tick that owes a tick-close
    times = env.scoreboard.tick_times[EP_A]
    env.tick_hold = True
    stamped = []
    for number in range(STAMPING_CORES):
        port = busy + number
        offered = env.cycle
        a.offer(port, GROUP_TO_B, 30, env.rng)
        await env.cycles(30)
        stamped.append(next((c for c, r, v in log.samples
                             if c >= offered and (r & v) >> port & 1), None))
        seen = len(times)
        env.next_tick = env.cycle + 1
        env.tick_hold = False
        await env.wait_until(lambda: len(times) > seen, 10, "tick pulse")
        env.tick_hold = True
        await env.cycles(69)
    pulses = [edge for edge, _ in times if edge > stuck]
    fell = next((n for n, edge in enumerate(pulses, 1)
                 if not log.ready_at(edge + MARKER_REACTION, idle)), None)
    held_low = fell is not None and all(
        not r >> idle & 1 for c, r, _ in log.samples
        if pulses[fell - 1] + MARKER_REACTION <= c <= pulses[-1] + 60)
    ready_before = log.ready_at(pulses[0] - 1, idle)

    # the idle core offers while it is held, and the link resumes
    a.offer(idle, GROUP_TO_B, 20, env.rng)
    await env.cycles(50)
    held[0] = False
    env.tick_hold = False
    env.set_tick_period(400)
    await env.drain(ticks=120)
    lines = [f"link of a held from the start; last transfer at the event ports at {stuck}, "
             f"{waiting} events still queued in the testbench",
             f"pulses after it at {pulses}",
             f"stamping transfers before each pulse at {stamped}",
             f"idle port {idle} ready before the first pulse {ready_before}, not ready from pulse "
             f"{fell} on, held low to the last pulse {held_low}"]
    write_results("markers_hold_ports.txt", lines)
    await env.check_counters()
    log.task.cancel()
    if not ready_before:
        raise CheckError(f"idle port {idle} of a not ready before the tick markers were owed")
    if fell is None or fell > MARKERS_HIGH or fell < MARKERS_LOW or not held_low:
        raise CheckError(f"idle port {idle} of a not ready from pulse {fell} on (held low "
                         f"{held_low}), expected from pulse {MARKERS_LOW} or {MARKERS_HIGH} after "
                         f"the ingress stopped")


class ClosesOut:
    """First tick-closes from a to b for each tick, as sent, with the pulse times of a."""

    def __init__(self, env):
        self.env = env
        self.first = {}  # tick -> (cycle, {core: next sequence})
        env.router.on_sent.append(self.sent)

    def sent(self, src, pkt, cycle):
        if (src == EP_A and not pkt.errors and pkt.ptype == TYPE_TCLOSE and pkt.header["dst"] == EP_B
                and pkt.body["tick"] not in self.first):
            self.first[pkt.body["tick"]] = (cycle, dict(pkt.next_seqs))

    def pulse_of(self, number):
        return next((edge for edge, n in self.env.scoreboard.tick_times[EP_A] if n == number), None)

    def late(self):
        """Ticks whose first tick-close left after the pulses that ended the two ticks after it."""
        found = []
        for tick, (cycle, _) in sorted(self.first.items()):
            pulse = self.pulse_of((tick + 3) % 65536)
            if pulse is not None and pulse < cycle:
                found.append(tick)
        return found

    def wrong(self):
        """(tick, cycle, core, listed, expected) for every listed core whose next sequence is not
        the one after the last packet of the stream emitted in tick t or before."""
        found = []
        for tick, (cycle, seqs) in sorted(self.first.items()):
            for core, seq in seqs.items():
                st = self.env.scoreboard.stream(EP_A, core, EP_B)
                listed = unwrap(seq, st.next_new)
                want = 1 + max((i for i, e in st.emit.items() if not tick_before(tick, e)),
                               default=-1)
                if listed != want:
                    found.append((tick, cycle, core, listed, want))
        return found


@cocotb.test()
async def test_tick_close_two_markers(dut):
    """Every core of a sends to b in every cycle with tick pulses 64 cycles apart, and b
    acknowledges every packet by a SACK, so two tick markers pass during the reads of one build. The first tick-close for t must list, for each
    listed core, the sequence after the last packet emitted in tick t or before, no earlier and
    none of a later tick."""
    env = await bring_up(dut, seed=92, layout=False, period=400)
    closes = ClosesOut(env)
    await env.b.write(REG_ACK_CTRL, 1 | ACK_AGE_RESET << 8)
    env.a.p_valid = 1.0
    env.set_tick_period(SHORTEST_PERIOD)
    end = env.cycle + 3000
    while env.cycle < end:
        for port, queue in enumerate(env.a.queues):
            while len(queue) < 2:
                env.a.offer(port, GROUP_TO_B, env.rng.randint(2, 4), env.rng)
        await RisingEdge(env.dut.clk)
    env.set_tick_period(400)
    await env.drain()
    late = closes.late()
    wrong = closes.wrong()
    write_results("tick_close_two_markers.txt", [
        f"first tick-closes from a to b: {len(closes.first)}, left after two later pulses: "
        f"{len(late)}, listed cores with a wrong next sequence: {len(wrong)}"] + [
            f"  tick {tick} sent at {cycle}: core {core} lists {listed}, expected {want}"
            for tick, cycle, core, listed, want in wrong[:10]])
    await env.check_counters()
    if not late:
        raise CheckError("no tick-close left after two later pulses, the case was not reached")
    if wrong:
        tick, cycle, core, listed, want = wrong[0]
        raise CheckError(f"{len(wrong)} listed cores with a wrong next sequence, first the "
                         f"tick-close for {tick} at {cycle}: core {core} lists {listed % SEQ_MOD}, "
                         f"expected {want % SEQ_MOD}")


@cocotb.test()
async def test_rebuild_left_sub_mask(dut):
    """A tick-close to an endpoint that never acknowledges is built again after TC_RESEND, and the
    endpoint leaves SUB_MASK of a around the rebuild, just before a tick pulse. The tick-close to
    b for that tick must leave as soon as it does without the departed endpoint."""
    env = PairEnv(dut, seed=93, layout=False)
    env.router.add_silent(SilentEndpoint(EP_GONE, epoch=3, answer_resync=True))
    await env.start()
    await env.configure(sub=[EP_GONE])
    await env.wait_pairs_up()
    a = env.a
    await a.write(REG_TC_RESEND, GONE_TC_RESEND)
    log = LinkLog(env)
    env.start_ticks(1000, 1000)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    times = env.scoreboard.tick_times[EP_A]

    def first_close(dst, tick, after):
        return next((t[0] for t in log.tcloses if t[0] > after and t[1] == EP_A and t[2] == dst
                     and t[3] == tick and not t[4]), None)

    async def pulse_at(cycle, before=None):
        """One pulse at cycle; before runs first, ending no later than the pulse."""
        env.tick_hold = True
        seen = len(times)
        if before is not None:
            await env.wait_until(lambda: env.cycle >= cycle - 12, 4000, "write before the pulse")
            await before()
        env.next_tick = cycle
        env.tick_hold = False
        await env.wait_until(lambda: len(times) > seen, 4000, "tick pulse")
        env.tick_hold = True
        edge, number = times[-1]
        return edge, (number - 1) % 65536

    async def light_traffic():
        for core in range(8):
            a.offer(core, GROUP_TO_B, 2, env.rng)

    async def latency_to_b(edge, tick):
        await env.wait_until(lambda: first_close(EP_B, tick, edge) is not None, 3000,
                             f"tick-close for {tick} to b")
        return first_close(EP_B, tick, edge) - edge

    # without the endpoint
    await write_sub_mask(env, a, (EP_A, EP_B))
    base = []
    for _ in range(4):
        await light_traffic()
        edge, tick = await pulse_at(env.cycle + 400)
        base.append(await latency_to_b(edge, tick))
        await env.cycles(200)

    # the endpoint rejoins for one tick, and leaves around the rebuild of its tick-close
    rows = []
    for offset in (-60, -15, -5, 0, 5, 15, 30, 60):
        await write_sub_mask(env, a, (EP_A, EP_B, EP_GONE))
        await light_traffic()
        edge, tick = await pulse_at(env.cycle + 400)
        await env.wait_until(lambda: first_close(EP_GONE, tick, edge) is not None, 3000,
                             f"tick-close for {tick} to {EP_GONE}")
        sent = first_close(EP_GONE, tick, edge)
        await light_traffic()
        edge2, tick2 = await pulse_at(
            sent + GONE_TC_RESEND + offset,
            before=lambda: write_sub_mask(env, a, (EP_A, EP_B)))
        latency = await latency_to_b(edge2, tick2)
        repeats = [t[0] for t in log.tcloses if t[1] == EP_A and t[2] == EP_GONE and t[4]
                   and t[0] > sent]
        rows.append((offset, sent, edge2, latency, repeats[:2]))
        await env.cycles(600)

    env.tick_hold = False
    env.set_tick_period(400)
    await env.drain()
    bound = min(base) + CLOSE_SLACK
    lines = [f"tick-close latency from a to b without endpoint {EP_GONE}: {base} cycles, bound "
             f"{bound}",
             f"{'offset':>6} {'copy out':>9} {'pulse':>7} {'to b':>5}  rebuilds out"]
    lines += [f"{o:>6} {s:>9} {e:>7} {l:>5}  {r}" for o, s, e, l, r in rows]
    write_results("rebuild_left_sub_mask.txt", lines)
    await env.check_counters()
    slow = [row for row in rows if row[3] > bound]
    if slow:
        offset, _, edge, latency, _ = slow[0]
        raise CheckError(f"{len(slow)} tick-closes to b delayed after {EP_GONE} left SUB_MASK, "
                         f"first {latency} cycles after the pulse at {edge} (offset {offset}), "
                         f"bound {bound}")


class ControlIntake:
    """Cycles in which a control packet for a waits at the router while a's control receive
    buffer is full, and the delay of each SACK from b to a."""

    def __init__(self, env):
        self.env = env
        self.stalls = []  # (first cycle, cycles) of each run of stalled cycles
        self.sack_delay = []  # (cycle in, cycles from b's port to a's)
        self.left = {}  # flits -> cycles at which such a SACK left b
        self.run = None
        env.router.on_sent.append(self.sent)
        env.router.on_arrived.append(self.arrived)
        step = env.router.step

        def probed(inputs, cycle=None):
            out = step(inputs, cycle)
            self.sample(env.router.cycle)
            return out

        env.router.step = probed

    def sample(self, cycle):
        port = self.env.router.ports[EP_A]
        waiting = port.sending[VC_CTRL] is not None or (
            port.waiting[VC_CTRL] and port.waiting[VC_CTRL][0].ready <= cycle)
        if waiting and not port.credits[VC_CTRL]:
            if self.run is None:
                self.run = [cycle, 0]
                self.stalls.append(self.run)
            self.run[1] += 1
        else:
            self.run = None

    def sent(self, src, pkt, cycle):
        if src == EP_B and pkt.ptype == TYPE_SACK and pkt.header["dst"] == EP_A:
            self.left.setdefault(tuple(pkt.flits), []).append(cycle)

    def arrived(self, dst, pkt, cycle):
        left = self.left.get(tuple(pkt.flits)) if dst == EP_A else None
        if pkt.ptype == TYPE_SACK and left:
            self.sack_delay.append((cycle, cycle - left.pop(0)))

    def worst(self, since, until):
        runs = [n for start, n in self.stalls if since <= start < until]
        delays = [d for c, d in self.sack_delay if since <= c < until]
        return max(runs, default=0), sum(runs), max(delays, default=0), len(delays)


@cocotb.test()
async def test_acks_during_tick_close_builds(dut):
    """Every core of a sends to b and b acknowledges every packet by a SACK, first with tick
    pulses 400 cycles apart and then 128 apart, so that a builds tick-closes most of the time.
    The SACKs must keep reaching a: its control receive buffer may not hold them back for longer
    than the testbench allowance."""
    env = await bring_up(dut, seed=94, layout=False, period=400)
    intake = ControlIntake(env)
    await env.b.write(REG_ACK_CTRL, 1 | ACK_AGE_RESET << 8)
    env.a.p_valid = 1.0
    rows = []
    for period in (400, BUSY_PERIOD):
        env.set_tick_period(period)
        start = env.cycle
        end = start + 3000
        while env.cycle < end:
            for port, queue in enumerate(env.a.queues):
                while len(queue) < 2:
                    env.a.offer(port, GROUP_TO_B, env.rng.randint(2, 4), env.rng)
            await RisingEdge(env.dut.clk)
        rows.append((period, *intake.worst(start + 500, end)))
    env.set_tick_period(400)
    await env.drain()
    lines = ["control intake of a while b acknowledges every packet by a SACK",
             f"{'period':>6} {'longest stall':>13} {'stalled':>8} {'worst SACK':>10} {'SACKs':>6}"]
    lines += [f"{p:>6} {w:>13} {s:>8} {d:>10} {n:>6}" for p, w, s, d, n in rows]
    write_results("acks_during_tick_close_builds.txt", lines)
    await env.check_counters()
    if not all(row[4] for row in rows):
        raise CheckError("no SACK from b reached a in one of the phases")
    bad = [row for row in rows if row[1] > CONTROL_STALL]
    if bad:
        period, longest, *_ = bad[0]
        raise CheckError(f"with pulses {period} cycles apart a control packet waited {longest} "
                         f"cycles for room at a, allowance {CONTROL_STALL}")


@cocotb.test()
async def test_resync_software_held(dut):
    """a writes RESYNC for b and then for itself in back-to-back accesses under traffic, so that
    the second request comes while the restart of the first is under way. Each write restarts
    its pair once, b restarts once on the new request, the pair with b comes up at the pair
    epoch plus one, and the traffic after it is delivered once."""
    env = await start_pair(dut, seed=95)
    offer_both(env, 40)
    await env.cycles(1170)
    await env.a.write(REG_RESET_ID, 0x62)
    scoreboard = env.scoreboard
    scoreboard.reset_ids[EP_A] = 0x62
    # b restarts when the new request arrives, a's own pair at the write
    scoreboard.pair_down(EP_A, EP_B, cleared={EP_A}, time=env.cycle)
    scoreboard.close_epoch[(EP_B, EP_A)] = 4
    scoreboard.pair_restarted(EP_A, EP_A, time=env.cycle)
    env.scoreboard.flagged_losses.update(env.sides)
    env.scoreboard.timeout_flags.update(env.sides)
    handshake = []

    def resync_packets(src, pkt, cycle):
        if pkt.ptype in (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF) and not pkt.errors:
            handshake.append(f"{cycle} {pkt.name} {src}->{pkt.header['dst']} reset id "
                             f"{pkt.body['reset_id']:#x} epoch {pkt.body['new_epoch']}")

    env.router.on_sent.append(resync_packets)
    written = env.cycle
    await env.a.write(REG_RESYNC, EP_B)
    await env.a.write(REG_RESYNC, EP_A)
    await pairs_up(env, {(EP_A, EP_B): 4})
    restarts = [await side.read(REG_STAT + 4 * STAT_PAIR_RESTARTS) for side in (env.a, env.b)]
    freed = [f"{src} held {count} events to {dst} unacknowledged or unsent at its restart"
             for (src, dst), (count, _) in sorted(env.scoreboard.resync_lost().items())]
    write_results("resync_software_held.txt", [
        f"RESYNC writes of a from {written}, pairs up at {env.cycle}, STAT[41] of a and b "
        f"{restarts}"] + handshake + freed)
    offer_both(env, 30)
    await env.drain()
    await check_resync(env, {EP_A: 2, EP_B: 1})


# data packets take this many cycles through the network and control packets the default few,
# so that the tick-close of t + 1 reaches b before the packets of tick t
DATA_DELAY = 600
# the specification gives no latency from the arrival of the last packet or tick-close that a
# tick needs to the first beat of its bin; the testbench allows this many cycles
RELEASE_BOUND = 200
# every copy of a packet of tick t + 1 is dropped for this many cycles after the pulse of t + 2
HOLD_CYCLES = 1200


def needed_arrivals(scoreboard, peer, ep, tick):
    """Arrival of the first tick-close for tick from peer at ep, and of every packet before the
    next sequences it lists; None while one of them has not arrived."""
    rec = scoreboard.closes.get((peer, ep))
    entry = next((e for e in (rec.history if rec else []) if e[1] == tick), None)
    if entry is None:
        return None
    latest = entry[0]
    for core, need in entry[2].items():
        st = scoreboard.streams.get((peer, core, ep))
        if st is None:
            return None
        for index in range(unwrap(need, st.next_new)):
            if index not in st.arrived:
                return None
            latest = max(latest, st.arrived[index])
    return latest


@cocotb.test()
async def test_tick_not_held_by_later_close(dut):
    """a sends to b over ticks t to t + 2 while every copy of a data packet of emit tick t + 1
    is dropped for HOLD_CYCLES after the pulse of t + 2, and data takes DATA_DELAY cycles
    through the network. The tick-close of t + 1 therefore reaches b before the packets of t.
    Bin t + 1 must be released within RELEASE_BOUND cycles of the pulse of t + 1 and of the
    arrival of the tick-close of t and every packet it lists, from each peer, and bin t + 2
    not before the dropped packets have arrived."""
    env = await bring_up(dut, seed=96, layout=False, period=400,
                         faults=[ChannelFaults(delay=DATA_DELAY), ChannelFaults()])
    a, b = env.a, env.b
    scoreboard = env.scoreboard
    tick = (env.tick_number + 1) % 65536
    later = (tick + 1) % 65536
    dropped = []

    def pulse_of(number):
        return next((when for when, n in scoreboard.tick_times[EP_B] if n == number), None)

    def drop_later(src, dst, pkt):
        if src != EP_A or dst != EP_B or pkt.ptype != TYPE_DATA or pkt.header["emit_tick"] != later:
            return False
        start = pulse_of((later + 1) % 65536)
        if start is not None and env.cycle >= start + HOLD_CYCLES:
            return False
        dropped.append((env.cycle, pkt.header["core"], pkt.header["seq"]))
        return True

    env.router.drop_rules.append(drop_later)
    a.p_valid = 0.5
    await env.wait_until(lambda: env.tick_number == tick, 1000, f"pulse of tick {tick}")
    while env.tick_number != (tick + 3) % 65536:
        env.offer_random(a, 16, [GROUP_TO_B], ahead=(1, 2))
        await env.cycles(50)
    await env.wait_until(lambda: (tick + 2) % 65536 in scoreboard.delivered_at[EP_B], 20000,
                         f"release of bin {(tick + 2) % 65536} at b")

    released = {n: scoreboard.delivered_at[EP_B].get((tick + n) % 65536) for n in (1, 2)}
    ready = [pulse_of(later)]
    for peer in (EP_A, EP_B):
        ready.append(needed_arrivals(scoreboard, peer, EP_B, tick))
    history = scoreboard.closes[(EP_A, EP_B)].history
    later_close = next((when for when, n, _ in history if n == later), None)
    held = needed_arrivals(scoreboard, EP_A, EP_B, later)
    env.log.info(f"tick {tick}: pulse of {later} and arrivals of what tick {tick} needs {ready}, "
                 f"tick-close of {later} from a at {later_close}, {len(dropped)} copies of tick "
                 f"{later} dropped (cycle, core, sequence) {dropped}, the last packet it needs "
                 f"at {held}, bins {later} and {(later + 1) % 65536} released at {released[1]} "
                 f"and {released[2]}")
    if None in ready or held is None or later_close is None or not dropped:
        raise CheckError("the case did not form: a tick-close or packet never arrived, or no "
                         "packet was dropped")
    if not later_close < max(ready) < held - RELEASE_BOUND:
        raise CheckError(f"the case did not form: the tick-close of {later} at {later_close} "
                         f"must come before the packets of {tick} at {max(ready)}, and they "
                         f"{RELEASE_BOUND} cycles before the dropped ones at {held}")
    if released[1] is None or released[1] - max(ready) > RELEASE_BOUND:
        raise CheckError(f"bin {later} released at {released[1]}, more than {RELEASE_BOUND} cycles "
                         f"after what tick {tick} needs had arrived at {max(ready)}")
    if released[2] is None or released[2] < held:
        raise CheckError(f"bin {(later + 1) % 65536} released at {released[2]}, before the "
                         f"packets of tick {later} it needs arrived at {held}")
    await env.drain()
    await env.check_counters()
