import os
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge
from scipy.stats import binom

from dv.env.network import SilentEndpoint
from dv.env.pair_env import (
    EP_A,
    EP_B,
    GROUP_EMPTY,
    GROUP_TO_A,
    GROUP_TO_B,
    REG_FREE,
    REG_RELEASE_TICK,
    REG_STAT,
    REG_STATUS,
    STAT_EMPTY_MAP,
    STAT_EV_ACCEPTED,
    PairEnv,
    bring_up,
)
from dv.model.codec import SEQ_MOD, TYPE_SACK, TYPE_TCLOSE, VC_CTRL, VC_DATA, encode_ctrl
from dv.model.scoreboard import CheckError, unwrap

from cocotb_top_corner import write_results
from cocotb_top_fail import (
    CAUSE_PEER_TIMEOUT,
    INT_PEER_FAIL,
    REG_INT_STATUS,
    REG_PAIR_UP_LO,
    REG_SILENCE_TIMEOUT,
    REG_TICK_TIMEOUT,
    read_log,
)

LONG = os.environ.get("THR_LONG") == "1"

REG_ACK_CTRL = 0x034
TICK_TIMEOUT_RESET = 65536
FREE_SLOTS = 0x1FF
RETX_SLOTS = 256
FLITS_PER_PACKET = 8
EVENTS_PER_PACKET = 14

# a register access completes in the third cycle of its access phase, counted from the first
# cycle after reset
ACCESS_CYCLES = 4


def report(name, lines, problems):
    write_results(f"rules_{name}.txt", lines + [f"failed: {line}" for line in problems])
    if problems:
        raise CheckError("; ".join(problems))


# tick timeout lowered below the time a bin has waited

LOWERED_TIMEOUT = 1069
WAITED = 2645
TIMEOUT_PERIOD = 400
# a release shows its first beat a few cycles after it is decided
RELEASE_LATENCY = 64
RELEASE_WATCH = 1500


async def lowered_timeout(env, start_value, cut, lines, problems):
    a = env.a
    await a.write(REG_TICK_TIMEOUT, start_value)
    await a.write(REG_INT_STATUS, 0xFF)
    await read_log(a)
    env.scoreboard.no_close_check.add((EP_B, EP_A))
    cut[0] = True
    await env.cycles(3 * TIMEOUT_PERIOD)

    last = env.last_delivered(EP_A)
    waiting = (last + 1) % 65536
    pulse = next(when for when, number in env.scoreboard.tick_times[EP_A] if number == waiting)
    since = max(pulse, env.scoreboard.delivered_at[EP_A][last])
    await env.wait_until(lambda: env.cycle >= since + WAITED - ACCESS_CYCLES, 4 * WAITED,
                         "the wait before the write")
    await a.write(REG_TICK_TIMEOUT, LOWERED_TIMEOUT)
    written = env.cycle
    label = f"TICK_TIMEOUT {start_value} lowered to {LOWERED_TIMEOUT} at cycle {written}, " \
            f"{written - since} cycles after bin {waiting} began to wait"
    try:
        await env.wait_until(lambda: waiting in env.scoreboard.delivered_at[EP_A], RELEASE_WATCH,
                             "release")
    except CheckError:
        release = await a.read(REG_RELEASE_TICK)
        status = await a.read(REG_INT_STATUS)
        log = await read_log(a)
        problems.append(f"{label}: RELEASE_TICK {release} after {RELEASE_WATCH} cycles, "
                        f"INT_STATUS {status:#x}, log {log}")
    else:
        beat = env.scoreboard.delivered_at[EP_A][waiting]
        flagged = waiting in env.scoreboard.error_ticks[EP_A]
        status = await a.read(REG_INT_STATUS)
        log = await read_log(a)
        timeouts = [entry for entry in log if entry[0] == CAUSE_PEER_TIMEOUT]
        if beat - written > RELEASE_LATENCY or not flagged:
            problems.append(f"{label}: first beat of bin {waiting} at {beat}, error flag {flagged}")
        if not status & INT_PEER_FAIL or timeouts != [(CAUSE_PEER_TIMEOUT, EP_B, last)]:
            problems.append(f"{label}: INT_STATUS {status:#x}, PEER_TIMEOUT records {timeouts}, "
                            f"expected peer {EP_B} and tick {last}")
        lines.append(f"{label}: bin {waiting} first beat at {beat}, error flag {flagged}")

    # b rejoins with its next tick-close
    cut[0] = False
    await env.cycles(4 * TIMEOUT_PERIOD)
    env.scoreboard.no_close_check.discard((EP_B, EP_A))


@cocotb.test()
async def test_tick_timeout_lowered(dut):
    """b's tick-closes to a are cut. Once bin t+1 of a has waited 2,645 cycles, TICK_TIMEOUT is
    written with 1,069, first from its reset value and then from 0: b must fail in the cycle
    after the write and the bin must be released with the error flag."""
    env = await bring_up(dut, seed=101, layout=False, period=TIMEOUT_PERIOD)
    a = env.a
    env.offer_random(a, 10 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.wait_offers()
    await env.cycles(2 * TIMEOUT_PERIOD)

    cut = [False]
    env.router.drop_rules.append(lambda src, dst, pkt: cut[0] and src == EP_B and dst == EP_A
                                 and pkt.ptype == TYPE_TCLOSE)
    env.scoreboard.error_ok.add(EP_A)
    lines, problems = [], []
    for start_value in (TICK_TIMEOUT_RESET, 0):
        await lowered_timeout(env, start_value, cut, lines, problems)

    await a.write(REG_TICK_TIMEOUT, TICK_TIMEOUT_RESET)
    env.offer_random(a, 5 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.drain()
    report("tick_timeout_lowered", lines, problems)


# apb read held across a reset

# the first reset falls in mid-traffic and the later ones in the init sweep; the one-cycle
# reset goes last, because in mid-traffic it also trips the ingress assertion of the next case
RESET_WIDTHS = (6, 5, 4, 3, 2, 1)
HELD_READ_LIMIT = 200


@cocotb.test()
async def test_apb_read_across_reset(dut):
    """An APB read of STATUS on each instance, whose first access cycle lowers rst_ni of both for
    1 to 6 cycles. The master holds the access until PREADY, which must come within the
    register access time after the reset."""
    env = await bring_up(dut, seed=102, layout=False, period=300)
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 40 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_B], ahead=(1, 4))
    await env.cycles(1500)
    if not (env.a.transfers and env.b.transfers):
        raise CheckError("no traffic before the reset")

    lines, problems = [], []
    for width in RESET_WIDTHS:
        results = await env.read_across_reset(REG_STATUS, width, HELD_READ_LIMIT)
        for ep, result in results.items():
            lines.append(f"{ep}: read of STATUS across a reset of {width} cycles: {result}")
            if result is None:
                problems.append(f"{ep}: reset of {width} cycles, no PREADY within "
                                f"{HELD_READ_LIMIT} cycles of the release")
            elif result[0] > ACCESS_CYCLES + 1:
                problems.append(f"{ep}: reset of {width} cycles, PREADY {result[0]} cycles after "
                                f"the release")
        await env.cycles(100)

    # the port takes a normal access afterwards
    for side in env.sides.values():
        value, error = await side.raw_read(REG_STATUS)
        if error:
            problems.append(f"{side.ep}: PSLVERR on a read of STATUS after the resets")
    report("apb_read_across_reset", lines, problems)


# stale cumulative SACK with a bitmap

EP_QUIET = 14
GROUP_TO_QUIET = 4
PACKETS = 20
# core -> (oldest unacknowledged sequence U, cumulative value A - U of the stale SACK)
STALE = {0: (0, -1), 1: (0, -3), 2: (PACKETS, -1), 3: (PACKETS, -3)}


def quiet_packets(env, sink, core):
    return [pkt for _, _, pkt in sink.data(EP_A) if pkt.header["core"] == core]


def quiet_events(env, sink, core):
    """Events of the packets taken for one core, each sequence once."""
    return sum({pkt.header["seq"]: len(pkt.events) for pkt in quiet_packets(env, sink, core)}.values())


async def sent_to_quiet(env, sink, cores, events):
    await env.wait_until(lambda: all(quiet_events(env, sink, core) >= events for core in cores),
                         8000, "packets to the quiet endpoint")


def sack(env, sink_epoch, core, cumulative, bitmap):
    flits = encode_ctrl(TYPE_SACK, EP_A, EP_QUIET, sink_epoch, core=core,
                        seq=cumulative % SEQ_MOD, bitmap=bitmap)
    env.router.send_from(EP_QUIET, EP_A, VC_CTRL, flits, env.router.cycle + 1)


def mark_arrived(env, sink, core):
    """The quiet endpoint keeps no record of arrival, so its data counts as arrived when taken."""
    st = env.scoreboard.stream(EP_A, core, EP_QUIET)
    for cycle, _, pkt in sink.data(EP_A):
        if pkt.header["core"] == core:
            st.arrived.setdefault(unwrap(pkt.header["seq"], st.next_new), cycle)


async def free_slots(env):
    return await env.a.read(REG_FREE) & FREE_SLOTS


@cocotb.test()
async def test_stale_sack_bitmap(dut):
    """Four streams of a to an endpoint without an instance hold 20 unacknowledged packets each,
    with U = 0 or 20. A SACK with A = U - 1 or U - 3 and a random bitmap over U to N-1 must
    free the slot of every marked sequence."""
    env = PairEnv(dut, seed=103, layout=False)
    sink = env.router.add_silent(SilentEndpoint(EP_QUIET, epoch=3, answer_resync=True))
    await env.start()
    await env.a.write(REG_SILENCE_TIMEOUT, 0)
    env.silence_timeout[EP_A] = 0
    await env.configure(groups={GROUP_TO_B: [EP_B], GROUP_TO_A: [EP_A], GROUP_EMPTY: [],
                                GROUP_TO_QUIET: [EP_QUIET]}, sub=[EP_QUIET])
    await env.wait_pairs_up()
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    for _ in range(40):
        if await env.a.read(REG_PAIR_UP_LO) >> EP_QUIET & 1:
            break
        await env.cycles(100)
    else:
        raise CheckError("pair of a with the quiet endpoint not up")
    epoch = [answer[3] for answer in sink.answers if answer[1] == EP_A][-1]

    # full packets only: no tick ends while they fill
    env.tick_hold = True
    for core in STALE:
        for _ in range(PACKETS * EVENTS_PER_PACKET):
            env.a.offer(core, GROUP_TO_QUIET, 2, env.rng)
    await sent_to_quiet(env, sink, STALE, PACKETS * EVENTS_PER_PACKET)
    late = [core for core, (oldest, _) in STALE.items() if oldest]
    before = await free_slots(env)
    for core in late:
        mark_arrived(env, sink, core)
        sack(env, epoch, core, PACKETS, 0)
    await env.cycles(200)
    lines, problems = [], []
    after = await free_slots(env)
    if after - before != PACKETS * len(late):
        problems.append(f"cumulative SACKs of {PACKETS} on cores {late}: FREE {before} to {after}")
    for core in late:
        for _ in range(PACKETS * EVENTS_PER_PACKET):
            env.a.offer(core, GROUP_TO_QUIET, 2, env.rng)
    await sent_to_quiet(env, sink, late, 2 * PACKETS * EVENTS_PER_PACKET)
    await env.cycles(100)

    for core, (oldest, offset) in STALE.items():
        mark_arrived(env, sink, core)
        seqs = sorted({pkt.header["seq"] for pkt in quiet_packets(env, sink, core)})
        if seqs != list(range(oldest + PACKETS)) or oldest + PACKETS != len(seqs):
            raise CheckError(f"core {core}: sequences {seqs} to the quiet endpoint")
        cumulative = oldest + offset
        marked = [seq for seq in range(oldest, oldest + PACKETS) if env.rng.random() < 0.5]
        bitmap = sum(1 << (seq - cumulative - 1) for seq in marked)
        before = await free_slots(env)
        sack(env, epoch, core, cumulative, bitmap)
        await env.cycles(200)
        after = await free_slots(env)
        lines.append(f"core {core}: U {oldest}, N {oldest + PACKETS}, SACK A {cumulative % SEQ_MOD} "
                     f"bitmap {bitmap:#010x} marks {len(marked)}, FREE {before} to {after}")
        if after - before != len(marked):
            problems.append(f"core {core}: U {oldest}, N {oldest + PACKETS}, SACK A "
                            f"{cumulative % SEQ_MOD} with {len(marked)} of U to N-1 marked, "
                            f"FREE {before} to {after}")

    for core, (oldest, _) in STALE.items():
        sack(env, epoch, core, oldest + PACKETS, 0)
    await env.cycles(200)
    free = await free_slots(env)
    if free != RETX_SLOTS:
        problems.append(f"FREE {free} after cumulative SACKs of N on every stream")
    env.tick_hold = False
    await env.cycles(400)
    env.check()
    report("stale_sack_bitmap", lines, problems)


# events with an empty bitmap

EMPTY_PER_PORT = 150
EMPTY_WINDOW = (300, 2100)
EMPTY_RATE = 1.9


@cocotb.test()
async def test_empty_map_rate(dut):
    """Every event port of a offers in every cycle, each event to a group whose table entry is
    empty. Two events are translated per cycle, so the ports take two per cycle."""
    env = await bring_up(dut, seed=104, layout=False, period=400)
    a = env.a
    for port in range(env.sizes.cores):
        for _ in range(EMPTY_PER_PORT):
            a.offer(port, GROUP_EMPTY, 2, env.rng)
    start = env.cycle
    marks = {}
    while a.queued():
        offset = env.cycle - start
        for point in EMPTY_WINDOW:
            if offset >= point and point not in marks:
                marks[point] = a.transfers
        await env.cycles(1)
        if env.cycle - start > 20000:
            raise CheckError(f"{a.queued()} empty-map events still offered after 20,000 cycles")
    span = EMPTY_WINDOW[1] - EMPTY_WINDOW[0]
    rate = (marks[EMPTY_WINDOW[1]] - marks[EMPTY_WINDOW[0]]) / span
    await env.cycles(200)
    total = env.sizes.cores * EMPTY_PER_PORT
    empty = await a.read(REG_STAT + 4 * STAT_EMPTY_MAP)
    accepted = await a.read(REG_STAT + 4 * STAT_EV_ACCEPTED)
    lines, problems = [f"empty-map events taken at {rate:.3f} per cycle, {total} taken in "
                       f"{env.cycle - start} cycles, STAT[3] {empty}, STAT[0] {accepted}"], []
    if rate < EMPTY_RATE:
        problems.append(f"event ports took {rate:.3f} empty-map events per cycle over cycles "
                        f"{EMPTY_WINDOW[0]} to {EMPTY_WINDOW[1]} of the offers, expected 2")
    if empty != total or accepted != total:
        problems.append(f"STAT[3] {empty} and STAT[0] {accepted} after {total} empty-map events")
    env.check()
    report("empty_map_rate", lines, problems)


# backlog bound with the router holding the credits of VC0

BACKLOG_BOUND = 540
BACKLOG_EVENTS = 1400
BACKLOG_STUCK = 400
BACKLOG_LIMIT = 5000


@cocotb.test(expect_fail=True)
async def test_backlog_bound_held_credits(dut):
    """No tick pulses, the router keeps every VC0 flit of a (four packets leave on its 32
    credits), and 1, 2 or 3 ports of a offer to b until the ports stop. The packets closed and
    not sent stay within 540 flits plus the flits of the packets open when the bound was
    reached, one per stream at most (the bound counts from 540, so 539 + 8n)."""
    env = await bring_up(dut, seed=105, layout=False, period=400)
    a = env.a
    port = env.router.ports[EP_A]
    sizes = []
    env.router.on_sent.append(lambda src, pkt, cycle: sizes.append(len(pkt.flits))
                              if src == EP_A and pkt.is_data else None)
    lines, problems = [], []
    for streams in (1, 2, 3):
        await env.wait_until(lambda: env.cycle + 10 < env.next_tick, 1000, "room before a pulse")
        env.tick_hold = True
        sizes.clear()
        env.router.held.add((EP_A, VC_DATA))
        taken = port.taken_flits[VC_DATA]
        for _ in range(BACKLOG_EVENTS // streams):
            for core in range(streams):
                a.offer(core, GROUP_TO_B, 2, env.rng)
        start, last, transfers = env.cycle, env.cycle, a.transfers
        while env.cycle - last < BACKLOG_STUCK and env.cycle - start < BACKLOG_LIMIT:
            await env.cycles(10)
            if a.transfers != transfers:
                last, transfers = env.cycle, a.transfers
        held = await free_slots(env)
        sent = (port.taken_flits[VC_DATA] - taken) // FLITS_PER_PACKET
        waiting = (RETX_SLOTS - held - sent) * FLITS_PER_PACKET
        allowed = BACKLOG_BOUND - 1 + FLITS_PER_PACKET * streams
        line = (f"{streams} streams: ports stopped at {last - start} cycles, {a.transfers} events "
                f"taken in all, FREE {held}, {sent} packets sent, {waiting} flits wait, "
                f"allowed {allowed}")
        lines.append(line)

        env.router.held.discard((EP_A, VC_DATA))
        env.tick_hold = False
        await env.wait_offers(limit=10000)
        await env.wait_until(lambda: len(sizes) >= RETX_SLOTS - held, 4000, "backlog sent")
        odd = [size for size in sizes[:RETX_SLOTS - held] if size != FLITS_PER_PACKET]
        if odd:
            problems.append(f"{streams} streams: {len(odd)} of the waiting packets were not "
                            f"{FLITS_PER_PACKET} flits, so the count of waiting flits is not exact")
        if waiting > allowed or env.cycle - start >= BACKLOG_LIMIT:
            problems.append(line)
        for _ in range(20):
            if await free_slots(env) == RETX_SLOTS:
                break
            await env.cycles(100)
    await env.drain()
    report("backlog_bound_held_credits", lines, problems)


# short resets in mid-traffic

SHORT_RESETS = (3, 5, 2, 4, 1, 1)
SHORT_RESET_GROUPS = {GROUP_TO_B: [EP_B], GROUP_TO_A: [EP_A]}
SHORT_RESET_TRAFFIC = 600


async def offer_every_port(env, per_port):
    for side in env.sides.values():
        side.p_valid = 1.0
        for port in range(env.sizes.cores):
            for _ in range(per_port):
                side.offer(port, env.rng.choice([GROUP_TO_A, GROUP_TO_B]), env.rng.randint(1, 3),
                           env.rng)


async def new_life(env, first_tick):
    await env.configure(epoch=3, groups=SHORT_RESET_GROUPS)
    await env.wait_pairs_up()
    env.start_ticks(first_tick, 300)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")


@cocotb.test()
async def test_short_resets_mid_traffic(dut):
    """Every event port of both instances offers, and rst_ni of both falls half a cycle after a
    rising edge for 1 to 5 cycles, six times, each in mid-traffic. The assertions must hold, and
    the traffic after the last reset is delivered exactly once."""
    env = PairEnv(dut, seed=106, layout=False)
    await env.start()
    first_tick = 1000
    for width in SHORT_RESETS:
        await new_life(env, first_tick)
        await offer_every_port(env, 40)
        await env.cycles(SHORT_RESET_TRAFFIC)
        if not all(side.valid for side in env.sides.values()):
            raise CheckError("event ports not all offering before a short reset")
        env.log.info(f"reset of {width} cycles at cycle {env.cycle}")
        await env.restart(reset_cycles=width, offset=True)
        first_tick += 1000
    await new_life(env, first_tick)
    await offer_every_port(env, 20)
    await env.drain()


# holdback at the event ports

HOLDBACK_LOADS = (0.025, 0.035, 0.045)
# cycles per load; the long run gives about 400 held events at the lowest load
HOLDBACK_CYCLES = {False: {0.025: 5000, 0.035: 4000, 0.045: 3000},
                   True: {0.025: 320000, 0.035: 72000, 0.045: 25000}}
HOLDBACK_SETTLE = 300
HOLDBACK_MARGIN = 0.10
# a short run holds too few events for the 10% target, so it also allows three standard
# deviations of the count
HOLDBACK_SIGMAS = 3


def knockout_holdback(p, inputs=32, outputs=4):
    kept = sum((k - outputs) * binom.pmf(k, inputs, p) for k in range(outputs + 1, inputs + 1))
    return kept / (inputs * p)


class ReadyReturn:
    """Cycles from each transfer at the event ports of one instance to the port's next ready."""

    def __init__(self, env, side):
        self.env = env
        self.side = side
        self.since = {}
        self.delays = []
        self.active = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        ready_sig, valid_sig = self.side.sig["ev_ready"], self.side.sig["ev_valid"]
        while True:
            await RisingEdge(self.env.dut.clk)
            cycle = self.env.cycle
            ready, valid = int(ready_sig.value), int(valid_sig.value)
            for port in [p for p in self.since if ready >> p & 1]:
                self.delays.append(cycle - self.since.pop(port))
            if self.active:
                bits, port = ready & valid, 0
                while bits:
                    if bits & 1:
                        self.since[port] = cycle
                    bits >>= 1
                    port += 1

    def take(self):
        self.active = False
        delays, self.delays = self.delays, []
        return delays


async def holdback_at_ports(dut, loads, name):
    """Bernoulli offers from all 32 ports of a to b, acknowledged at once. The share of events
    whose ready comes back later than that of an event taken at once must lie within 10% of the
    32-to-4 knockout figure (short run: or within three standard deviations of the count)."""
    env = await bring_up(dut, seed=107, layout=False, period=400)
    a = env.a
    await env.b.write(REG_ACK_CTRL, 0)
    watch = ReadyReturn(env, a)
    lines, problems = [], []
    results = {}
    for p in loads:
        cycles = HOLDBACK_CYCLES[LONG][p]
        a.p_valid = p
        for port in range(env.sizes.cores):
            for _ in range(int(cycles * p * 1.3) + 20):
                a.offer(port, GROUP_TO_B, env.rng.randint(1, 3), env.rng)
        await env.cycles(HOLDBACK_SETTLE)
        watch.active = True
        await env.cycles(cycles)
        a.p_valid = 0.0
        await env.cycles(50)
        delays = watch.take()
        a.queues = [type(queue)() for queue in a.queues]
        a.p_valid = 1.0
        await env.wait_offers(limit=2000)
        await env.cycles(200)
        results[p] = delays

    # most events are taken at once at these loads, so the commonest delay is that of a take
    counts = Counter(delay for delays in results.values() for delay in delays)
    at_once = counts.most_common(1)[0][0]
    lines.append(f"cycles from a transfer to ready again, with counts: {sorted(counts.items())[:12]}")
    for p, delays in results.items():
        figure = knockout_holdback(p)
        held = sum(1 for delay in delays if delay > at_once)
        share = held / len(delays)
        expected = figure * len(delays)
        allowed = HOLDBACK_MARGIN * expected
        if not LONG:
            allowed = max(allowed, HOLDBACK_SIGMAS * expected ** 0.5)
        line = (f"p {p}: {len(delays)} events, {held} held (ready later than {at_once} cycles "
                f"after the transfer), share {share:.5f}, 32-to-4 figure {figure:.5f}, ratio "
                f"{share / figure:.3f}")
        lines.append(line)
        lines.append(f"p {p}: delays with counts {sorted(Counter(delays).items())[:16]}")
        if figure >= 0.001 and abs(held - expected) > allowed:
            problems.append(line)
    watch.task.cancel()
    await env.drain()
    report(name, lines, problems)


# the concentrator takes registers that wait together at two per cycle (README, Known issues)
@cocotb.test(expect_fail=True)
async def test_holdback_at_ports(dut):
    await holdback_at_ports(dut, HOLDBACK_LOADS[:2], "holdback_at_ports")


# 1.44 events per cycle to the 32 streams of one endpoint lie above the 1.2 copies per cycle
# that the assembler takes with 24 or more streams in turn (README, Known issues)
@cocotb.test(expect_fail=True)
async def test_holdback_at_ports_high(dut):
    await holdback_at_ports(dut, HOLDBACK_LOADS[2:], "holdback_at_ports_high")
