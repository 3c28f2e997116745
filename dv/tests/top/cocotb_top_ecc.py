import os
import random

import cocotb

from dv.env.pair_env import (
    EP_A,
    EP_B,
    GROUP_TO_A,
    GROUP_TO_B,
    REG_INT_STATUS,
    REG_LOW_MARK,
    REG_STAT,
    REG_TBL_ADDR,
    REG_TBL_CMD,
    REG_TBL_DATA_HI,
    REG_TBL_DATA_LO,
    bring_up,
    cycles_of,
)
from dv.model.codec import TYPE_DATA, TYPE_SKIP, TYPE_SKIP_ACK, event_fields, event_tick, tick_sub
from dv.model.scoreboard import unwrap

from cocotb_top_fail import (
    CAUSE_RETRY_LIMIT,
    CAUSE_RETX_ECC,
    CAUSE_STREAM_SKIP,
    INT_ECC_UNCORR,
    INT_ERROR_LOGGED,
    INT_PEER_FAIL,
    INT_STREAM_FAIL,
    INT_TICK_ERROR,
    MEMORIES,
    REG_BASE_TIMEOUT,
    REG_ECC_INJECT,
    REG_INT_ENABLE,
    REG_STREAM_CLEAR,
    REG_TC_RESEND,
    REG_TICK_TIMEOUT,
    STAT_ECC_CORRECTED,
    STAT_ECC_UNCORRECTED,
    STAT_FAILED_STREAM_DROPS,
    STAT_STREAM_FAILURES,
    STAT_TICKS_ERROR,
    read_log,
)

LAYOUT = os.environ.get("THR_LAYOUT", "0") == "1"

REG_ACK_CTRL = 0x034

CAUSE_TABLE_ECC = 5
CAUSE_CTX_ECC = 19
CAUSE_WHEEL_ECC = 25
WHEEL_LINK_ID = 0x8000
CAUSE_ROB_ECC = 21

STAT_PACKETS_CLOSED = 4
STAT_DATA_SENT = 5
STAT_RX_EPOCH = 18

ARMED = 0x100
TWO_BITS = 0x10
TBL_READ = 2
LINK_ID = 0x8000
DAMAGE = 0b11

SEND_SIDE = ("MCAST", "RETX_DESC", "SEND_CTX", "WHEEL_HD", "WHEEL_NX")


def stream_id(env, core, dst):
    return core << (env.sizes.endpoints - 1).bit_length() | dst


def split_stream(env, number):
    bits = (env.sizes.endpoints - 1).bit_length()
    return number >> bits, number & ((1 << bits) - 1)


class Watch:
    """Wire and delivery hooks for memory errors and failed streams.

    A data packet that skips sequences is taken when the sequences in between never left
    (a descriptor that could not be read, packets parked or unsent when their stream failed):
    the copies ahead of its first event are set aside as never sent. A tick is judged by the
    error flag of its TLAST beat, and a delivered word that differs from an accepted copy in
    its two lowest bits is taken as that copy damaged, provided its beat is flagged.
    """

    def __init__(self, env):
        self.env = env
        self.skips = []  # (cycle, src, core, dst, first missing index, index)
        self.damaged = []  # (endpoint, tick, copy as accepted)
        self.lossy_ticks = False
        self.control = []  # (cycle, src, type, core, seq) of SKIP and SKIP_ACK on the wire
        self.arrivals = []  # (cycle, dst, type, core, seq) of SKIP and SKIP_ACK
        self.first_sent = {}  # (src, core, dst, index) -> cycle
        self.cut_short = 0  # copies lost in ticks that ended with the error flag
        self.damaged_allowed = False
        self.damaged_sent = []  # (cycle, src, core, dst, seq) of data packets that failed the CRC
        self.lost_copies = []  # (dst, copy) carried by them
        env.take_frame = self.take_frame
        env.router.on_sent[:] = [env.wire.packet_sent, self.packet_sent, env._count_flits,
                                 env.counters.packet_sent]
        env.router.on_arrived.append(self.packet_arrived)

    def packet_sent(self, src, pkt, time):
        scoreboard = self.env.scoreboard
        if pkt.ptype == TYPE_DATA and pkt.errors and self.damaged_allowed:
            # a packet sent from a damaged row takes its sequence and its copies
            h = pkt.header
            st = scoreboard.stream(src, h["core"], h["dst"])
            st.acks.close()
            st.next_new += 1
            self.damaged_sent.append((time, src, h["core"], h["dst"], h["seq"]))
            for _ in range(min(h["nevents"], len(st.queue))):
                self.lost_copies.append((h["dst"], st.queue.popleft()[0]))
            return
        if pkt.ptype in (TYPE_SKIP, TYPE_SKIP_ACK) and not pkt.errors:
            self.control.append((time, src, pkt.ptype, pkt.body["core"], pkt.body["seq"]))
        if pkt.ptype == TYPE_DATA and not pkt.errors:
            h = pkt.header
            key = (src, h["core"], h["dst"])
            st = scoreboard.stream(*key)
            index = unwrap(h["seq"], st.next_new)
            if index > st.next_new:
                self.skips.append((time, *key, st.next_new, index))
                for _ in range(index - st.next_new):
                    st.acks.close()
                st.next_new = index
            if index == st.next_new:
                self._set_aside(key, st, pkt.events)
            self.first_sent.setdefault((*key, index), time)
        scoreboard.packet_sent(src, pkt, time)

    def _set_aside(self, key, st, events):
        optional = self.env.scoreboard.optional[key[2]]
        first = next((e for e in events if e not in optional), None)
        if first is None or not any(e == first for e, _ in st.queue):
            return
        while st.queue and st.queue[0][0] != first:
            st.queue.popleft()

    def packet_arrived(self, dst, pkt, time):
        if pkt.ptype not in (TYPE_SKIP, TYPE_SKIP_ACK) or pkt.errors:
            return
        self.arrivals.append((time, dst, pkt.ptype, pkt.body["core"], pkt.body["seq"]))
        if pkt.ptype != TYPE_SKIP:
            return
        # the scoreboard marks only the last 64 sequences before a SKIP as received, but a
        # failed stream can have closed many more, parked, that never left
        st = self.env.scoreboard.stream(pkt.header["src"], pkt.body["core"], dst)
        upto = unwrap(pkt.body["seq"], st.next_new)
        for index in range(min(st.release_checked, st.ack_checked, upto), upto):
            st.arrived.setdefault(index, time)
        if upto > st.next_new:
            for _ in range(upto - st.next_new):
                st.acks.close()
            st.next_new = upto
        st.acks.cumulative(pkt.body["seq"])

    def take_frame(self, side, frame):
        env = self.env
        ep = side.ep
        lanes = 16
        beats = []
        for k in range(0, len(frame.tdata), lanes):
            data = int.from_bytes(bytes(frame.tdata[k:k + lanes]), "little")
            keep = sum(bit << i for i, bit in enumerate(frame.tkeep[k:k + lanes]))
            beats.append([data, keep, frame.tuser[k], k + lanes >= len(frame.tdata)])
        tick = beats[0][2] & 0xFFFF
        if any(b[2] & 0xFFFF != tick for b in beats):
            env.fail(f"{ep}: tick number changes inside tick {tick}")
        flags = [b[2] >> 16 & 1 for b in beats]
        first = flags.index(1) if any(flags) else None
        if first is not None:
            if not all(flags[first:]):
                env.fail(f"{ep}: error flag of tick {tick} drops before TLAST, beats {flags}")
            for beat in beats[first:]:
                beat[0] = self._repair(ep, tick, beat[0], beat[1])
        side.beats += len(beats)
        env.stats["beats"][ep] += len(beats)
        env.progress = max(env.progress, cycles_of(frame.sim_time_end))
        env.scoreboard.tick_delivered(ep, tick, [tuple(b) for b in beats],
                                      cycles_of(frame.sim_time_start), bool(flags[-1]),
                                      end=cycles_of(frame.sim_time_end))
        if flags[-1] and self.lossy_ticks:
            before = env.scoreboard.pending[ep]
            env.scoreboard.excuse(ep, lambda e: event_tick(e) == tick)
            self.cut_short += before - env.scoreboard.pending[ep]

    def _repair(self, ep, tick, data, keep):
        expected = self.env.scoreboard.expected[ep]
        lanes = [(0, 0x00FF), (64, 0xFF00)]
        for shift, mask in lanes:
            if not keep & mask:
                continue
            event = data >> shift & ((1 << 64) - 1)
            if event in expected or expected.get(event ^ DAMAGE) != 0:
                continue
            self.damaged.append((ep, tick, event ^ DAMAGE))
            data ^= DAMAGE << shift
        return data

    def never_sent(self, dst, source, chip):
        """Copies of one source core to dst that never left on the wire."""
        wire = self.env.scoreboard.wire
        return lambda e: ((event_fields(e)["core"], event_fields(e)["chip"]) == (source, chip)
                          and (dst, e) not in wire)

    def arrived_since(self, src, core, dst, since):
        scoreboard = self.env.scoreboard
        st = scoreboard.stream(src, core, dst)

        def late(e):
            seen = scoreboard.wire.get((dst, e))
            if seen is None or seen[:2] != (src, core):
                return False
            arrived = st.arrived.get(seen[2])
            return arrived is None or arrived >= since

        return late

    def excuse_stream(self, src, core, dst, since=None):
        """A failed stream loses what never left and, with since, what arrived after it."""
        env = self.env
        model = env.sides[src].model
        never = self.never_sent(dst, model.source_core(core), model.chip)
        late = self.arrived_since(src, core, dst, since) if since is not None else (lambda e: False)
        env.scoreboard.excuse(dst, lambda e: never(e) or late(e))
        env.scoreboard.stream(src, core, dst).queue.clear()


async def arm(env, side, mem):
    await side.write(REG_ECC_INJECT, mem | TWO_BITS)
    # a busy memory can take the flip before the read, and ARMED is then clear already
    value = await side.read(REG_ECC_INJECT)
    assert value & (TWO_BITS | 0xF) == TWO_BITS | mem, (
        f"{MEMORIES[mem]}: ECC_INJECT reads {value:#x} after the write")


async def wait_written(env, side, mem, feed, limit=8000):
    start = env.cycle
    while env.cycle - start < limit:
        if not await side.read(REG_ECC_INJECT) & ARMED:
            return env.cycle
        feed()
        await env.cycles(100)
    raise AssertionError(f"{MEMORIES[mem]}: still armed after {limit} cycles of traffic")


async def wait_irq(env, side, feed, limit, what):
    start = env.cycle
    while not int(side.sig["irq"].value):
        if env.cycle - start > limit:
            raise AssertionError(f"{what}: irq_o still low {limit} cycles after the flip was written")
        if (env.cycle - start) % 100 < 10:
            feed()
        await env.cycles(10)
    return env.cycle


async def inject(env, side, mem, feed, limit, attempts=3):
    """Arm a double flip and wait for its first read. A word written again before it is read
    loses the flip unseen, which the specification allows, so the flip is armed again."""
    for attempt in range(attempts):
        await arm(env, side, mem)
        written = await wait_written(env, side, mem, feed)
        try:
            return await wait_irq(env, side, feed, limit, MEMORIES[mem])
        except AssertionError:
            uncorrected = await side.read(REG_STAT + 4 * STAT_ECC_UNCORRECTED)
            env.log.warning(f"{MEMORIES[mem]}: flip written at cycle {written} not read within "
                            f"{limit} cycles (STAT[25] {uncorrected}), attempt {attempt + 1}")
            if uncorrected:
                raise
    raise AssertionError(f"{MEMORIES[mem]}: no flip of {attempts} was read within {limit} cycles")


def feeder(env, side, group, per_core=1):
    """Keep every core of side offering while the damaged word waits to be read."""
    def feed():
        for port, queue in enumerate(side.queues):
            if len(queue) < per_core:
                side.offer(port, group, env.rng.randint(2, 5), env.rng)
    return feed


async def traffic_then_inject(env, side, name, limit):
    """Traffic both ways, then a double flip in the memory of name, read under a's feed."""
    feed = feeder(env, env.a, GROUP_TO_B)
    env.offer_random(env.b, 10 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 5))
    feed()
    await env.cycles(300)
    return await inject(env, side, MEMORIES.index(name), feed, limit)


async def drain(env, before_finish, ticks=66, period=100):
    """As the environment's drain, with the losses of a failure excused once nothing more
    can leave."""
    await env.wait_offers()
    env.set_tick_period(period)
    start = env.ticks_sent
    await env.wait_until(lambda: all(env.scoreboard.pending[ep] == 0 for ep in env.sides)
                         or env.ticks_sent - start >= ticks, 60000, "delivery of every pending event")
    await env.cycles(3 * period)
    before_finish()
    env.scoreboard.finish()
    if env.errors or env.scoreboard.errors:
        await env.diagnostics()
    env.check()


def error_ticks_within(env, ep, span=64):
    flagged = env.scoreboard.error_ticks[ep]
    return [t for t in flagged if tick_sub(t, flagged[0]) > span]


async def fresh(dut, seed, env=None):
    """The pair for one case: brought up, or with env both instances reset and brought up
    again, so that several cases share one simulation."""
    if env is None:
        return await bring_up(dut, seed=seed, layout=LAYOUT, period=400)
    await env.restart()
    env.seed = seed
    env.rng = random.Random(seed)
    for side in env.sides.values():
        side.p_valid = 1.0
    await env.configure()
    await env.wait_pairs_up()
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    return env


async def setup(dut, seed, name, env=None):
    env = await fresh(dut, seed, env)
    env.log.info(f"{name}: case with seed {seed}")
    a, b = env.a, env.b
    for side in (a, b):
        await side.write(REG_TICK_TIMEOUT, 1 << 23)
        side.p_valid = 0.3
    watch = Watch(env)
    side = a if name in SEND_SIDE else b
    await side.write(REG_INT_ENABLE, INT_ECC_UNCORR)
    return env, watch, side


async def inject_case(dut, seed, name, limit, writes=(), flagged=False, env=None):
    """Set up, write the case's registers in order (side, register, value), then traffic both
    ways and a double flip in the memory of name; flagged lets b deliver ticks with the error
    flag. Returns the environment, the watch and the cycle of the first bad read."""
    env, watch, side = await setup(dut, seed, name, env)
    for where, register, value in writes:
        await getattr(env, where).write(register, value)
    if flagged:
        env.scoreboard.error_ok.add(EP_B)
    seen = await traffic_then_inject(env, side, name, limit)
    return env, watch, seen


async def stream_failure(env, watch, log, causes, reads=1, problems=None):
    """The one failed stream of a, from its log entries: one for each read of the bad word.
    A wrong number of entries goes into problems when given, so that the rest is checked."""
    entries = [e for e in log if e[0] in causes]
    assert entries and len({e[1] for e in entries}) == 1, (
        f"log of a {log}, expected entries of causes {causes} for one stream")
    if len(entries) != reads:
        message = f"{len(entries)} log entries {entries} for {reads} reads of the bad word"
        assert problems is not None, message
        problems.append(message)
    core, dst = split_stream(env, entries[0][1])
    assert dst == EP_B and core < env.sizes.cores, f"stream id {entries[0][1]:#x} in {entries[0]}"
    failures = await env.a.read(REG_STAT + 4 * STAT_STREAM_FAILURES)
    assert failures == 1, f"STAT[37] of a reads {failures}"
    pending = await env.a.read(REG_INT_STATUS)
    assert pending & INT_STREAM_FAIL, f"INT_STATUS of a {pending:#x} without STREAM_FAIL"
    env.log.info(f"stream (core {core}, {dst}) failed, log {entries}")
    return core


async def finish(env, watch, failed=None, overrides=None, since=None, until=None, quiet=False,
                 closed_unseen=None, failed_at=None):
    """Traffic after the error, drain, and the counters with those the error moves left open.

    With since, packets of the failed stream that first arrived from since up to until were
    dropped by a lost context, so they are neither delivered nor accepted. With quiet the core
    of the failed stream offers nothing more. closed_unseen is the number of packets of a that
    closed but never left intact, which makes ``STAT[4]`` exact. failed_at is the cycle at
    which the failure was seen, which bounds ``STAT[38]``."""
    a, b = env.a, env.b
    ports = [c for c in range(env.sizes.cores) if not quiet or c != failed]
    env.offer_random(a, 8 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5), ports=ports)
    env.offer_random(b, 8 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 5))
    await drain(env, lambda: failed is not None and watch.excuse_stream(EP_A, failed, EP_B, since))
    if since is not None:
        st = env.scoreboard.stream(EP_A, failed, EP_B)
        refused = {(EP_A, failed, i) for i, t in st.arrived.items()
                   if since <= t and (until is None or t < until)}
        env.wire.ports[EP_B].accepted -= refused
    unexpected = [s for s in watch.skips if failed is None or s[1:4] != (EP_A, failed, EP_B)]
    assert not unexpected, f"sequences skipped on the wire by healthy streams: {unexpected}"
    want = {ep: {STAT_ECC_UNCORRECTED: None, STAT_TICKS_ERROR: len(env.scoreboard.error_ticks[ep])}
            for ep in env.sides}
    if failed is not None:
        # packets closed and never sent before the failure count as closed
        want[EP_A].update({STAT_STREAM_FAILURES: 1, STAT_FAILED_STREAM_DROPS: None,
                           STAT_PACKETS_CLOSED: None})
    if closed_unseen is not None:
        port = env.wire.ports[EP_A]
        want[EP_A][STAT_PACKETS_CLOSED] = port.new_data + closed_unseen
        # a packet sent from a damaged row left, but the wire does not count it as data
        want[EP_A][STAT_DATA_SENT] = port.new_data + port.retx_data + len(watch.damaged_sent)
    for ep, values in (overrides or {}).items():
        want[ep].update(values)
    await env.check_counters(overrides=want)
    if failed_at is not None:
        drops = env.counters.failed_drops((EP_A, failed, EP_B), failed_at)
        dropped = await a.read(REG_STAT + 4 * STAT_FAILED_STREAM_DROPS)
        env.log.info(f"STAT[38] of a reads {dropped}, bounds {drops}")
        assert drops.holds(dropped), f"STAT[38] of a reads {dropped}, expected {drops}"


async def check_pending(side, wanted, unwanted):
    pending = await side.read(REG_INT_STATUS)
    assert pending & wanted == wanted and not pending & unwanted, (
        f"{side.ep}: INT_STATUS {pending:#x}, wanted {wanted:#x}, unwanted {unwanted:#x}")


async def uncorrected(side, least=1, most=None):
    count = await side.read(REG_STAT + 4 * STAT_ECC_UNCORRECTED)
    assert count >= least and (most is None or count <= most), (
        f"{side.ep}: STAT[25] reads {count}, expected {least} to {most}")
    return count


# multicast table

async def mcast_case(dut, seed, env=None):
    """A bad table entry drops every event that looks it up until software writes it again."""
    name = "MCAST"
    env, watch, side = await setup(dut, seed, name, env)
    a = env.a
    port = 5 if seed == 71 else env.rng.randrange(env.sizes.cores)
    bitmap = 1 << EP_B
    index = port << 7 | GROUP_TO_B

    await arm(env, a, MEMORIES.index(name))
    await a.write(REG_TBL_DATA_LO, bitmap)
    await a.write(REG_TBL_DATA_HI, 0)
    await a.write(REG_TBL_ADDR, index)
    await a.write(REG_TBL_CMD, 1)
    assert not await a.read(REG_ECC_INJECT) & ARMED, "MCAST: still armed after the table write"
    a.model.set_entry(port, GROUP_TO_B, 0)

    # other cores carry traffic meanwhile; the bad entry is looked up once per event
    others = [c for c in range(env.sizes.cores) if c != port]
    env.offer_random(a, 6 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5), ports=others)
    env.offer_random(env.b, 6 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 5))
    lookups = 6
    for k in range(lookups):
        a.queues[port].append(a.new_event(GROUP_TO_B, 3, env.rng))
        await env.wait_until(lambda: not a.queues[port] and not a.valid >> port & 1, 4000,
                             "offer on the bad entry taken")
        await env.cycles(40)
    assert int(a.sig["irq"].value), "irq_o low after lookups of an uncorrectable entry"
    await check_pending(a, INT_ECC_UNCORR | INT_ERROR_LOGGED, INT_STREAM_FAIL | INT_TICK_ERROR)
    log = await read_log(a)
    assert [e[:2] for e in log] == [(CAUSE_TABLE_ECC, index)] * lookups, f"log of a {log}"
    await uncorrected(a, lookups, lookups)

    # a table read returns zero and counts, but logs nothing
    await a.write(REG_TBL_CMD, TBL_READ)
    words = (await a.read(REG_TBL_DATA_LO), await a.read(REG_TBL_DATA_HI))
    assert words == (0, 0), f"TBL_DATA reads {words} for the bad entry"
    await uncorrected(a, lookups + 1, lookups + 1)
    log = await read_log(a)
    assert not log, f"the table read was logged: {log}"

    # rewritten, the entry carries events again
    await a.write(REG_TBL_DATA_LO, bitmap)
    await a.write(REG_TBL_CMD, 1)
    a.model.set_entry(port, GROUP_TO_B, bitmap)
    env.offer_random(a, 20, [GROUP_TO_B], ahead=(2, 5), ports=[port])
    await finish(env, watch, overrides={EP_A: {STAT_ECC_UNCORRECTED: lookups + 1,
                                               STAT_ECC_CORRECTED: 0}})
    assert a.model.empty_maps == lookups
    return env


@cocotb.test()
async def test_ecc_double_bit_mcast(dut):
    env = None
    for seed in (71, 131):
        env = await mcast_case(dut, seed, env)


# send side

async def send_side_failure(dut, seed, name, env=None):
    env, watch, seen = await inject_case(dut, seed, name, 6000,
                                         [("a", REG_INT_ENABLE, INT_ECC_UNCORR | INT_STREAM_FAIL)],
                                         flagged=True, env=env)
    await env.cycles(200)
    return env, watch, seen


async def retx_desc_case(dut, seed, env=None):
    """A bad descriptor sends nothing and fails its stream; the SKIP lets b release again."""
    name = "RETX_DESC"
    env, watch, seen = await send_side_failure(dut, seed, name, env)
    a, b = env.a, env.b

    await check_pending(a, INT_ECC_UNCORR | INT_STREAM_FAIL, 0)
    log = await read_log(a)
    reads = await uncorrected(a)
    problems = []
    core = await stream_failure(env, watch, log, (CAUSE_RETX_ECC,), reads, problems)
    assert [e[0] for e in log].count(CAUSE_RETRY_LIMIT) == 0, f"log of a {log}"
    await env.cycles(2000)
    blog = await read_log(b)
    assert (CAUSE_STREAM_SKIP,) in [e[:1] for e in blog], f"log of b {blog}"
    await finish(env, watch, failed=core, failed_at=seen)
    assert not error_ticks_within(env, EP_B), "ticks flagged long after the SKIP"
    assert not problems, "; ".join(problems)
    return env


@cocotb.test()
async def test_ecc_double_bit_retx_desc(dut):
    await retx_desc_case(dut, 73)


async def send_ctx_case(dut, seed, env=None):
    """A bad send context fails its stream with CTX_ECC; the SKIP carries the middle of the
    quarter of the sequences after the one that holds N."""
    name = "SEND_CTX"
    env, watch, seen = await send_side_failure(dut, seed, name, env)
    a = env.a

    pending = await a.read(REG_INT_STATUS)
    log = await read_log(a)
    assert pending & INT_STREAM_FAIL, (
        f"INT_STATUS of a {pending:#x}: no stream failed after an uncorrectable context, log {log}")
    core = await stream_failure(env, watch, log, (CAUSE_CTX_ECC,))
    await uncorrected(a)
    await env.wait_until(lambda: any(c[1] == EP_A and c[2] == TYPE_SKIP and c[3] == core
                                     for c in watch.control), 8000, "SKIP of the failed stream")
    await finish(env, watch, failed=core, failed_at=seen)
    skips = [c for c in watch.control if c[1] == EP_A and c[2] == TYPE_SKIP and c[3] == core]
    env.log.info(f"SKIPs of stream ({core}, {EP_B}): {skips}")
    # a stream holds at most 288 sequences from U to N, so N lies in the first quarter here
    sent = len({index for _, index, _ in env.counters.sends[(EP_A, core, EP_B)]})
    assert sent + 288 < 1 << 14, f"{sent} sequences sent on the failed stream"
    assert all(c[4] == 3 << 13 for c in skips), (
        f"SKIPs {skips} of the failed stream, expected sequence {3 << 13}")
    return env


@cocotb.test()
async def test_ecc_double_bit_send_ctx(dut):
    await send_ctx_case(dut, 75)


# send side, one stream at a set point of a packet

EVENTS_PER_ROW = 4
FULL_PACKET = 14
AFTER_FAILURE = 19  # one packet closed by count and one by the tick marker


def offer_core(env, side, core, count, group, ahead):
    for _ in range(count):
        side.queues[core].append(side.new_event(group, ahead, env.rng))


async def taken(env, side, core, limit=2000):
    await env.wait_until(lambda: not side.queues[core] and not side.valid >> core & 1, limit,
                         f"offers of core {core} taken")


async def tick_start(env, room=300):
    """Wait until the tick has at least room cycles left, so that what is offered next shares
    one emit tick."""
    await env.wait_until(lambda: env.next_tick - env.cycle > room, 2 * env.tick_period,
                         "start of a tick")


async def stream_acknowledged(env, core, limit=6000):
    st = env.scoreboard.stream(EP_A, core, EP_B)
    await env.wait_until(lambda: st.next_new and not st.acks.outstanding(), limit,
                         f"packets of core {core} acknowledged ({st.next_new} sent, "
                         f"{len(st.queue)} copies not sent, U {st.acks.oldest}, "
                         f"N {st.acks.next_seq})")
    return st


async def send_hit_case(dut, seed, name, row=0, env=None):
    """One packet of a single stream of a carries the double flip, armed after row rows of it
    were offered. a closes packets only when they hold 14 events or at a tick marker
    (``LOW_MARK`` 0), and its other cores are quiet, so the packets closed, sent and dropped are
    known exactly. The stream fails, 19 copies offered after the failure are dropped, and
    ``STAT[4]`` and ``STAT[38]`` are compared exactly."""
    env, watch, _ = await setup(dut, seed, name, env)
    a, b = env.a, env.b
    mem = MEMORIES.index(name)
    await a.write(REG_INT_ENABLE, INT_ECC_UNCORR | INT_STREAM_FAIL)
    await a.write(REG_LOW_MARK, 0)
    env.scoreboard.error_ok.add(EP_B)
    env.router.bad_allowed = True
    watch.damaged_allowed = True
    a.p_valid = 1.0
    core = env.rng.randrange(env.sizes.cores)
    env.offer_random(b, 6 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 5))

    # a few whole packets of the stream, acknowledged
    for _ in range(env.rng.randint(1, 3)):
        await tick_start(env)
        offer_core(env, a, core, FULL_PACKET, GROUP_TO_B, 3)
        await taken(env, a, core)
    await stream_acknowledged(env, core)

    # the packet that takes the flip
    await tick_start(env)
    ahead = FULL_PACKET - EVENTS_PER_ROW * row
    offer_core(env, a, core, EVENTS_PER_ROW * row, GROUP_TO_B, 3)
    await taken(env, a, core)
    await env.cycles(20)
    await arm(env, a, mem)
    armed = await a.read(REG_ECC_INJECT)
    assert armed & ARMED, (
        f"{name}: the flip was taken before the rest of the packet was offered ({armed:#x})")
    offer_core(env, a, core, ahead, GROUP_TO_B, 3)
    await taken(env, a, core)
    await wait_irq(env, a, lambda: None, 6000, f"{name} at row {row}")
    await env.cycles(200)
    assert not await a.read(REG_ECC_INJECT) & ARMED, f"{name}: still armed after the packet"

    log = await read_log(a)
    cause = CAUSE_CTX_ECC if name == "SEND_CTX" else CAUSE_RETX_ECC
    failed = await stream_failure(env, watch, log, (cause,), reads=1)
    assert failed == core, f"stream of core {failed} failed, only core {core} was offering"
    await uncorrected(a, 1, 1)

    # copies offered to the failed stream are dropped
    await tick_start(env)
    offer_core(env, a, core, AFTER_FAILURE, GROUP_TO_B, 3)
    await taken(env, a, core)
    await env.cycles(env.tick_period + 100)

    st = env.scoreboard.stream(EP_A, core, EP_B)
    unsent = 1 if name == "RETX_DESC" else 0
    damaged = len(watch.damaged_sent)
    assert damaged == (1 if name == "RETX_DATA" else 0), (
        f"{name}: {damaged} packets with a bad CRC on the wire {watch.damaged_sent}")
    skips = [c for c in watch.control if c[1] == EP_A and c[2] == TYPE_SKIP and c[3] == core]
    assert skips, f"no SKIP of stream ({core}, {EP_B}) on the wire"
    taken_sequences = len({index for _, index, _ in env.counters.sends[(EP_A, core, EP_B)]})
    taken_sequences += unsent
    if name == "SEND_CTX":
        # N is not trusted: the SKIP carries the middle of the next quarter of the sequences
        want = (((taken_sequences >> 14) + 1) * (1 << 14) + (1 << 13)) % 65536
    else:
        # U becomes N, the sequence after the packet that never arrived intact
        want = taken_sequences % 65536
    assert all(c[4] == want for c in skips), (
        f"{name}: SKIPs {skips} of the failed stream, expected sequence {want}")
    lost = {e for _, e in watch.lost_copies}
    env.scoreboard.excuse(EP_B, lambda e: e in lost)
    env.log.info(f"{name} row {row}: stream ({core}, {EP_B}) failed, SKIPs {skips[:2]}")
    await finish(env, watch, failed=core, quiet=True, closed_unseen=unsent + damaged + 2,
                 overrides={EP_A: {STAT_FAILED_STREAM_DROPS: AFTER_FAILURE,
                                   STAT_ECC_UNCORRECTED: 1}})
    return env


@cocotb.test()
async def test_ecc_double_bit_retx_data_rows(dut):
    """RETX_DATA at the first, a middle and the last row of a packet, one seed each."""
    env = None
    for seed, row in ((101, 0), (103, 1), (105, 3)):
        env = await send_hit_case(dut, seed, "RETX_DATA", row, env)


@cocotb.test()
async def test_ecc_double_bit_send_words(dut):
    """RETX_DESC and SEND_CTX on a single stream, two seeds each."""
    env = None
    for seed, name in ((107, "RETX_DESC"), (109, "SEND_CTX"), (111, "RETX_DESC"),
                       (113, "SEND_CTX")):
        env = await send_hit_case(dut, seed, name, 0, env)


async def wheel_case(dut, seed, name, env=None):
    """A bad wheel word is counted and the sweep puts every waiting stream back on the wheel:
    nothing is lost, no stream fails and no tick is flagged. A few data packets are lost in
    the network, so that delivery depends on the timers."""
    env, watch, side = await setup(dut, seed, name, env)
    a = env.a
    await a.write(REG_BASE_TIMEOUT, 300)
    lost = [0]

    def drop_some(src, dst, pkt):
        if src == EP_A and pkt.ptype == TYPE_DATA and env.rng.random() < 0.03:
            lost[0] += 1
            return True
        return False

    env.router.drop_rules.append(drop_some)
    await traffic_then_inject(env, a, name, 8000)
    await env.cycles(400)
    env.router.drop_rules.remove(drop_some)
    await check_pending(a, INT_ECC_UNCORR, INT_STREAM_FAIL | INT_TICK_ERROR | INT_PEER_FAIL)
    log = await read_log(a)
    env.log.info(f"{name}: log of a {log}, {lost[0]} data packets lost in the network")
    # one WHEEL_ECC record per uncorrectable read, with the slot of a head word or 0x8000 plus
    # the stream of a link word
    reads = await uncorrected(a)
    assert len(log) == reads, f"log of a {log} for {reads} uncorrectable reads"
    assert all(e[0] == CAUSE_WHEEL_ECC for e in log), f"log of a {log}"
    if name == "WHEEL_HD":
        assert all(e[1] < WHEEL_LINK_ID for e in log), f"log of a {log}"
    else:
        assert all(e[1] & WHEEL_LINK_ID for e in log), f"log of a {log}"
    assert not [e for e in log if e[0] in (CAUSE_RETRY_LIMIT, CAUSE_RETX_ECC)], f"log of a {log}"
    await finish(env, watch)
    assert not env.scoreboard.error_ticks[EP_B], f"ticks flagged {env.scoreboard.error_ticks[EP_B]}"
    return env

@cocotb.test()
async def test_ecc_double_bit_wheel_head(dut):
    env = None
    for seed in (77, 137):
        env = await wheel_case(dut, seed, "WHEEL_HD", env)


@cocotb.test()
async def test_ecc_double_bit_wheel_link(dut):
    env = None
    for seed in (79, 139):
        env = await wheel_case(dut, seed, "WHEEL_NX", env)


# receive side

async def rx_ctx_case(dut, seed, env=None):
    """A lost receive context drops its stream until the sender fails it and its SKIP arrives."""
    writes = [("a", REG_BASE_TIMEOUT, 64), ("b", REG_ACK_CTRL, 1 | 16 << 8),
              ("a", REG_INT_ENABLE, INT_STREAM_FAIL)]
    env, watch, seen = await inject_case(dut, seed, "RX_CTX", 6000, writes, flagged=True, env=env)
    a, b = env.a, env.b
    since = seen - 64

    log = await read_log(b)
    lost = [e for e in log if e[0] == CAUSE_CTX_ECC]
    assert len(lost) == 1, f"log of b {log}"
    bits = (env.sizes.cores - 1).bit_length()
    peer, core = lost[0][1] >> bits, lost[0][1] & ((1 << bits) - 1)
    assert peer == EP_A, f"CTX_ECC id {lost[0][1]:#x}, expected the context {{a, core}}"
    st = env.scoreboard.stream(EP_A, core, EP_B)
    env.log.info(f"context (a, core {core}) lost at cycle {seen}, {st.next_new} sequences sent")
    # until a tick-close sets its requirement again the lost context holds nothing back, so the
    # release check skips its stream; those ticks must carry the error flag instead
    st.release_checked = st.next_new + 32
    await check_pending(b, INT_ECC_UNCORR | INT_ERROR_LOGGED, 0)
    await uncorrected(b)

    # the sender reaches the retry limit on that stream alone
    def feed_lost():
        if not a.queues[core]:
            a.offer(core, GROUP_TO_B, env.rng.randint(2, 5), env.rng)

    failed_at = await wait_irq(env, a, feed_lost, 40000, "STREAM_FAIL after the lost context")
    alog = await read_log(a)
    failed = await stream_failure(env, watch, alog, (CAUSE_RETRY_LIMIT,))
    assert failed == core, f"stream of core {failed} failed, context of core {core} was lost"
    await env.cycles(2000)
    blog = await read_log(b)
    assert (CAUSE_STREAM_SKIP, lost[0][1]) in [e[:2] for e in blog], f"log of b {blog}"
    assert env.scoreboard.error_ticks[EP_B], "no tick of b flagged after the lost context"

    skip_at = min((c[0] for c in watch.arrivals if c[1] == EP_B and c[2] == TYPE_SKIP
                   and c[3] == core), default=None)
    await finish(env, watch, failed=core, since=since, until=skip_at, failed_at=failed_at,
                 overrides={EP_B: {STAT_RX_EPOCH: None}})
    delivered = env.scoreboard.delivered_at[EP_B]
    unflagged = [t for t, when in delivered.items() if seen <= when <= skip_at + 400
                 and t not in env.scoreboard.error_ticks[EP_B]]
    env.log.info(f"SKIP at {skip_at}, ticks flagged {env.scoreboard.error_ticks[EP_B]}")
    assert not unflagged, f"ticks released without the flag while the context was lost: {unflagged}"
    return env


@cocotb.test()
async def test_ecc_double_bit_rx_ctx(dut):
    env = None
    for seed in (81, 141):
        env = await rx_ctx_case(dut, seed, env)


async def rx_ctx_stream_case(dut, seed, env=None):
    """RX_CTX on a single stream: the flips are armed after the stream's packets were
    acknowledged, so the next context word written is that of the stream's next packet P1.
    Every later arrival of the stream reads the lost context and is dropped as an epoch error
    until the SKIP, so ``STAT[18]`` of b is exact. ``STAT[4]`` and ``STAT[38]`` are exact as in
    the single-stream send cases."""
    name = "RX_CTX"
    env, watch, b = await setup(dut, seed, name, env)
    a = env.a
    mem = MEMORIES.index(name)
    await a.write(REG_BASE_TIMEOUT, 64)
    await b.write(REG_ACK_CTRL, 1 | 16 << 8)
    await a.write(REG_INT_ENABLE, INT_STREAM_FAIL)
    await a.write(REG_LOW_MARK, 0)
    env.scoreboard.error_ok.add(EP_B)
    a.p_valid = 1.0
    core = env.rng.randrange(env.sizes.cores)
    key = (EP_A, core, EP_B)
    for _ in range(env.rng.randint(1, 3)):
        await tick_start(env)
        offer_core(env, a, core, FULL_PACKET, GROUP_TO_B, 3)
        await taken(env, a, core)
    st = await stream_acknowledged(env, core)
    # b sends no data and the tick-closes that list the core are applied and acknowledged,
    # so nothing else writes the context before the next packet
    await env.cycles(2 * env.tick_period)

    await tick_start(env)
    await arm(env, b, mem)
    first = st.next_new
    offer_core(env, a, core, FULL_PACKET, GROUP_TO_B, 3)
    start = last_armed = env.cycle
    while await b.read(REG_ECC_INJECT) & ARMED:
        last_armed = env.cycle
        assert last_armed - start < 4000, f"{name}: still armed after the packet"
    arrivals = env.counters.arrivals[key]
    hit = next(t for t, index in arrivals if index == first)
    assert last_armed >= hit - 16, (
        f"{name}: flip written before cycle {last_armed}, the packet of the hit arrived at {hit}")
    env.offer_random(b, 6 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 5))
    if not int(b.sig["irq"].value):
        offer_core(env, a, core, FULL_PACKET, GROUP_TO_B, 3)
        await taken(env, a, core)
    seen = await wait_irq(env, b, lambda: None, 4000, f"{name} on a single stream")
    st.release_checked = st.next_new + 32
    log = await read_log(b)
    bits = (env.sizes.cores - 1).bit_length()
    assert [e[:2] for e in log] == [(CAUSE_CTX_ECC, EP_A << bits | core)], f"log of b {log}"
    await uncorrected(b, 1, 1)

    await wait_irq(env, a, lambda: None, 40000, "STREAM_FAIL after the lost context")
    failed = await stream_failure(env, watch, await read_log(a), (CAUSE_RETRY_LIMIT,))
    assert failed == core, f"stream of core {failed} failed, context of core {core} was lost"
    await env.wait_until(lambda: any(c[1] == EP_B and c[2] == TYPE_SKIP and c[3] == core
                                     for c in watch.arrivals), 4000, "SKIP at b")
    skip_at = min(c[0] for c in watch.arrivals if c[1] == EP_B and c[2] == TYPE_SKIP
                  and c[3] == core)
    await tick_start(env)
    offer_core(env, a, core, AFTER_FAILURE, GROUP_TO_B, 3)
    await taken(env, a, core)
    await env.cycles(env.tick_period + 100)

    dropped = [t for t, _ in arrivals if hit < t < skip_at]
    env.counters.dropped[key] = (hit + 1, skip_at)
    env.log.info(f"{name}: context (a, core {core}) written at cycle {hit}, read at {seen}, "
                 f"{len(dropped)} arrivals dropped up to the SKIP at {skip_at}")
    await finish(env, watch, failed=core, quiet=True, since=hit + 1, until=skip_at,
                 closed_unseen=2,
                 overrides={EP_A: {STAT_FAILED_STREAM_DROPS: AFTER_FAILURE},
                            EP_B: {STAT_RX_EPOCH: len(dropped), STAT_ECC_UNCORRECTED: 1}})
    return env


@cocotb.test()
async def test_ecc_double_bit_rx_ctx_stream(dut):
    await rx_ctx_stream_case(dut, 147)


async def tick_req_case(dut, seed, env=None):
    """A bad tick-close record is dropped unapplied and the peer's resend closes the tick."""
    env, watch, _ = await inject_case(dut, seed, "TICK_REQ", 4000, [("a", REG_TC_RESEND, 256)],
                                      env=env)
    b = env.b
    await env.cycles(1000)
    log = await read_log(b)
    assert [e[:2] for e in log] == [(CAUSE_CTX_ECC, EP_A)], f"log of b {log}"
    await check_pending(b, INT_ECC_UNCORR | INT_ERROR_LOGGED,
                        INT_TICK_ERROR | INT_PEER_FAIL | INT_STREAM_FAIL)
    await uncorrected(b, 1, 1)
    await finish(env, watch)
    assert not env.scoreboard.error_ticks[EP_B], f"ticks flagged {env.scoreboard.error_ticks[EP_B]}"
    return env


@cocotb.test()
async def test_ecc_double_bit_tick_req(dut):
    env = None
    for seed in (83, 143):
        env = await tick_req_case(dut, seed, env)


async def quiet_then_burst(env, feed_group, ahead=3, per_core=2):
    """Let b drain, then send one tick's worth of events from a so that the next reorder
    writes belong to that tick's bin alone."""
    a, b = env.a, env.b
    await env.wait_offers()
    await env.wait_until(lambda: env.scoreboard.pending[EP_B] == 0, 6000, "b drained")
    await env.cycles(2 * 400)
    for port in range(env.sizes.cores):
        for _ in range(per_core):
            a.queues[port].append(a.new_event(feed_group, ahead, env.rng))


async def burst_then_inject(env, name):
    """A double flip in the reorder memory of name, written by one tick's burst from a."""
    a, b = env.a, env.b
    a.p_valid = 1.0
    env.scoreboard.error_ok.add(EP_B)
    env.offer_random(a, 4 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5))
    await quiet_then_burst(env, GROUP_TO_B)
    await arm(env, b, MEMORIES.index(name))
    await wait_written(env, b, MEMORIES.index(name), lambda: None)
    await wait_irq(env, b, lambda: None, 4000, name)


async def rob_case(dut, seed, name, settle, ids, lossy=False, env=None):
    """One reorder double flip under a burst: one ROB_ECC entry with its id in ids, the tick
    error pending and STAT[25] exactly 1; returns the environment, the watch and the entry."""
    env, watch, side = await setup(dut, seed, name, env)
    b = env.b
    watch.lossy_ticks = lossy
    await burst_then_inject(env, name)
    await env.cycles(settle)
    log = await read_log(b)
    entries = [e for e in log if e[0] == CAUSE_ROB_ECC]
    assert len(entries) == 1 and entries[0][1] in ids, f"log of b {log}"
    await check_pending(b, INT_ECC_UNCORR | INT_ERROR_LOGGED | INT_TICK_ERROR, INT_PEER_FAIL)
    await uncorrected(b, 1, 1)
    return env, watch, entries[0]


@cocotb.test()
async def test_ecc_double_bit_rob_data(dut):
    """A bad reorder row is delivered as read with the error flag from its beat on."""
    env, watch, _ = await rob_case(dut, 85, "ROB_DATA", 200, range(LINK_ID))
    assert len(watch.damaged) == 1, f"damaged copies delivered: {watch.damaged}"
    ep, tick, copy = watch.damaged[0]
    assert ep == EP_B and tick in env.scoreboard.error_ticks[EP_B], (
        f"damaged copy {copy:#018x} in tick {tick}, flagged {env.scoreboard.error_ticks[EP_B]}")
    assert env.scoreboard.error_ticks[EP_B] == [tick], (
        f"ticks flagged {env.scoreboard.error_ticks[EP_B]}, the damaged row is in tick {tick}")
    await finish(env, watch)


async def rob_link_case(dut, seed, env=None):
    """A bad block link in a bin ends its tick early with the error flag; the sweep returns
    every block and later ticks are whole."""
    env, watch, link = await rob_case(dut, seed, "ROB_LINK", 2500, range(LINK_ID, LINK_ID + 512),
                                      lossy=True, env=env)
    flagged = list(env.scoreboard.error_ticks[EP_B])
    assert len(flagged) == 1, f"ticks flagged {flagged}, the bad link is in one bin"
    assert watch.cut_short, f"tick {flagged[0]} ended with the error flag and lost nothing"
    env.log.info(f"tick {flagged[0]} lost {watch.cut_short} copies to the bad link {link[1]:#x}")
    await finish(env, watch)
    assert env.scoreboard.error_ticks[EP_B] == flagged
    free = await env.b.read(0x054) >> 16 & 0x3FF
    assert free == 512, f"FREE of b reads {free} free reorder blocks after the sweep"
    return env


@cocotb.test()
async def test_ecc_double_bit_rob_link(dut):
    env = None
    for seed in (87, 145):
        env = await rob_link_case(dut, seed, env)


# reorder buffer, one bin at a set point

AHEAD = 4


async def bin_packet(env, core, tick, count):
    """count copies from core of a for tick, taken and on the wire 64 cycles later."""
    a = env.a
    offer_core(env, a, core, count, GROUP_TO_B, (tick - a.model.cur_tick) % 65536)
    await taken(env, a, core)


async def quiet_bin(env, name):
    """Case set-up for a reorder memory of b: a offers at full rate, b drains, and a tick with
    at least 300 cycles left begins; returns the core of a that sends and the bin's tick."""
    a, b = env.a, env.b
    a.p_valid = 1.0
    env.scoreboard.error_ok.add(EP_B)
    env.offer_random(a, 2 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5))
    await env.wait_offers()
    await env.wait_until(lambda: env.scoreboard.pending[EP_B] == 0, 6000, "b drained")
    await env.cycles(2 * env.tick_period)
    await tick_start(env, 330)
    return env.rng.randrange(env.sizes.cores), (a.model.cur_tick + AHEAD) % 65536


async def armed_until_written(env, side, mem, limit=4000):
    """Cycle at which ARMED cleared, polled every 20 cycles."""
    start = env.cycle
    while env.cycle - start < limit:
        if not await side.read(REG_ECC_INJECT) & ARMED:
            return env.cycle
        await env.cycles(20)
    raise AssertionError(f"{MEMORIES[mem]}: still armed {limit} cycles after the flip was armed")


async def rob_row_case(dut, seed, before, count, env=None):
    """ROB_DATA: the bin holds before copies when the flip is armed, and the next packet of
    count copies writes the row that takes it (the first row of a block, one in its middle, or
    its last row). Exactly one delivered copy of that tick is damaged, in a flagged beat, and
    only that tick is flagged."""
    name = "ROB_DATA"
    env, watch, b = await setup(dut, seed, name, env)
    core, tick = await quiet_bin(env, name)
    if before:
        await bin_packet(env, core, tick, before)
        await env.cycles(300)
    await arm(env, b, MEMORIES.index(name))
    armed = await b.read(REG_ECC_INJECT)
    assert armed & ARMED, f"{name}: the flip was taken before the packet of the hit ({armed:#x})"
    await bin_packet(env, core, tick, count)
    await armed_until_written(env, b, MEMORIES.index(name))
    await wait_irq(env, b, lambda: None, 4000, f"{name} after {before} copies")
    await env.cycles(200)

    log = await read_log(b)
    entries = [e for e in log if e[0] == CAUSE_ROB_ECC]
    assert len(entries) == 1 and entries[0][1] < LINK_ID, f"log of b {log}"
    await check_pending(b, INT_ECC_UNCORR | INT_ERROR_LOGGED | INT_TICK_ERROR, INT_PEER_FAIL)
    await uncorrected(b, 1, 1)
    assert len(watch.damaged) == 1, f"damaged copies delivered: {watch.damaged}"
    ep, hit, copy = watch.damaged[0]
    assert (ep, hit) == (EP_B, tick), f"damaged copy {copy:#018x} in tick {hit}, the bin is {tick}"
    assert env.scoreboard.error_ticks[EP_B] == [tick], (
        f"ticks flagged {env.scoreboard.error_ticks[EP_B]}, the damaged row is in tick {tick}")
    env.log.info(f"{name}: row {entries[0][1]:#x} of tick {tick} after {before} copies, damaged "
                 f"copy {copy:#018x}")
    await finish(env, watch)
    return env


@cocotb.test()
async def test_ecc_double_bit_rob_rows(dut):
    """ROB_DATA at the first row of a block, one in its middle and its last row."""
    env = None
    for seed, before, count in ((121, 0, 4), (123, 6, 4), (125, 14, 2)):
        env = await rob_row_case(dut, seed, before, count, env)


async def rob_free_list_case(dut, seed, env=None):
    """ROB_LINK: a bin of two blocks is filled, then the flip is armed while nothing arrives at
    b, so the next link written is one of the bin's blocks going back to the free list after
    its delivery. Traffic then takes blocks from the free list until the bad link is read: the
    free blocks are found again by the sweep, nothing is lost or flagged, and ``FREE`` shows
    512 free blocks afterwards."""
    name = "ROB_LINK"
    env, watch, b = await setup(dut, seed, name, env)
    mem = MEMORIES.index(name)
    core, tick = await quiet_bin(env, name)
    env.scoreboard.error_ok.discard(EP_B)
    await bin_packet(env, core, tick, FULL_PACKET)
    await bin_packet(env, core, tick, 6)
    await env.cycles(300)
    await arm(env, b, mem)
    written = await armed_until_written(env, b, mem, 8 * env.tick_period)
    delivered = env.scoreboard.delivered_at[EP_B].get(tick)
    assert delivered is not None and written >= delivered, (
        f"{name}: flip written at cycle {written}, tick {tick} delivered from {delivered}: the "
        f"link written was not one returned to the free list")

    feed = feeder(env, env.a, GROUP_TO_B, per_core=2)
    seen = await wait_irq(env, b, feed, 20000, f"{name} on the free list")
    await env.cycles(2600)
    log = await read_log(b)
    entries = [e for e in log if e[0] == CAUSE_ROB_ECC]
    assert len(entries) == 1 and entries[0][1] & LINK_ID, f"log of b {log}"
    await check_pending(b, INT_ECC_UNCORR | INT_ERROR_LOGGED, INT_TICK_ERROR | INT_PEER_FAIL)
    await uncorrected(b, 1, 1)
    env.log.info(f"{name}: free-list link {entries[0][1]:#x} written at cycle {written}, read at "
                 f"cycle {seen}")
    await finish(env, watch)
    assert not env.scoreboard.error_ticks[EP_B], f"ticks flagged {env.scoreboard.error_ticks[EP_B]}"
    free = await b.read(0x054) >> 16 & 0x3FF
    assert free == 512, f"FREE of b reads {free} free reorder blocks after the sweep"
    return env


@cocotb.test()
async def test_ecc_double_bit_rob_free_list(dut):
    """ROB_LINK on the free list, two seeds."""
    env = None
    for seed in (127, 129):
        env = await rob_free_list_case(dut, seed, env)


# software clear of a failed stream

@cocotb.test()
async def test_stream_clear_under_traffic(dut):
    """A stream fails at the retry limit while its core keeps offering, and is cleared while
    it still offers: events of packets closed while it was failed are dropped and counted,
    later ones are delivered once, in their bin, after the new SKIP is acknowledged."""
    env = await bring_up(dut, seed=89, layout=LAYOUT, period=400)
    a, b = env.a, env.b
    watch = Watch(env)
    await a.write(REG_BASE_TIMEOUT, 64)
    await b.write(REG_TICK_TIMEOUT, 1 << 23)
    await a.write(REG_INT_ENABLE, INT_STREAM_FAIL)
    env.scoreboard.error_ok.add(EP_B)
    core = 6
    stream = stream_id(env, core, EP_B)

    # every data packet of the stream is lost until it fails
    dropping = [True]
    lost_events = set()

    def drop_stream(src, dst, pkt):
        if dropping[0] and src == EP_A and dst == EP_B and pkt.ptype == TYPE_DATA \
                and pkt.header["core"] == core:
            lost_events.update(pkt.events)
            return True
        return False

    env.router.drop_rules.append(drop_stream)
    accepted = []  # (cycle, copy) of the stream
    scoreboard = env.scoreboard
    take = scoreboard.accepted

    def accepted_hook(ep, result):
        take(ep, result)
        if ep == EP_A and result.port == core and not result.drop:
            accepted.extend((env.cycle, e) for dst, e in result.copies if dst == EP_B)

    scoreboard.accepted = accepted_hook
    offering = [True]

    async def offer_stream():
        while offering[0]:
            a.offer(core, GROUP_TO_B, env.rng.randint(2, 5), env.rng)
            await env.cycles(60)

    cocotb.start_soon(offer_stream())
    others = [c for c in range(env.sizes.cores) if c != core]
    env.offer_random(a, 10 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 6), ports=others)
    env.offer_random(b, 10 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 6))

    await wait_irq(env, a, lambda: None, 40000, "STREAM_FAIL")
    failed_at = env.cycle
    dropping[0] = False
    log = await read_log(a)
    assert [e[:2] for e in log] == [(CAUSE_RETRY_LIMIT, stream)], f"log of a {log}"

    # failed: the core keeps offering and every packet it closes is dropped
    env.offer_random(a, 6 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 6), ports=others)
    await env.cycles(1500)
    dropped_before = await a.read(REG_STAT + 4 * STAT_FAILED_STREAM_DROPS)
    skip_seq = [c[4] for c in watch.control if c[1] == EP_A and c[2] == TYPE_SKIP and c[3] == core]
    assert skip_seq, "no SKIP of the failed stream on the wire"
    await env.wait_until(lambda: any(c[1] == EP_A and c[2] == TYPE_SKIP_ACK and c[3] == core
                                     for c in watch.arrivals), 4000, "SKIP_ACK of the failure")

    # clear while the core and the others offer
    env.offer_random(a, 6 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 6), ports=others)
    await env.cycles(100)
    cleared_at = env.cycle
    await a.write(REG_STREAM_CLEAR, stream)
    await env.cycles(3000)
    offering[0] = False
    key = (EP_A, core, EP_B)
    st = scoreboard.stream(*key)
    wire = scoreboard.wire
    source = a.model.source_core(core)

    def excuse():
        scoreboard.excuse(EP_B, lambda e: e in lost_events or (
            event_fields(e)["core"] == source and (EP_B, e) not in wire))
        st.queue.clear()

    await drain(env, excuse)

    # the SKIP after the clear carries the same N and new packets start at N once it is acknowledged
    skips = [c for c in watch.control if c[0] >= cleared_at and c[1] == EP_A
             and c[2] == TYPE_SKIP and c[3] == core]
    assert skips and all(c[4] == skip_seq[0] for c in skips), (
        f"SKIPs after the clear {skips}, the failure's SKIP carried {skip_seq[0]}")
    acked = min((c[0] for c in watch.arrivals if c[0] >= skips[0][0] and c[1] == EP_A
                 and c[2] == TYPE_SKIP_ACK and c[3] == core), default=None)
    assert acked is not None, "the SKIP after the clear was never acknowledged"
    start_index = unwrap(skip_seq[0], st.next_new)
    new = sorted(i for i in st.sent if i >= start_index)
    assert new and new[0] == start_index, (
        f"new sequences of the cleared stream {[i % 65536 for i in new[:4]]}, expected from {skip_seq[0]}")
    first_new = watch.first_sent[(*key, new[0])]
    assert first_new >= acked, (
        f"new packet of the cleared stream left at cycle {first_new}, its SKIP acknowledged at {acked}")

    # copies accepted after the clear left and were delivered once; those accepted while the
    # stream was failed never left and were counted
    late = [e for t, e in accepted if t >= cleared_at + 200]
    missing = [e for e in late if scoreboard.expected[EP_B].get(e) != 1]
    assert late and not missing, (
        f"{len(missing)} of {len(late)} copies accepted after the clear not delivered exactly once")
    between = [e for t, e in accepted if failed_at + 200 <= t < cleared_at - 200]
    sent_between = [e for e in between if (EP_B, e) in wire]
    assert between and not sent_between, (
        f"{len(sent_between)} of {len(between)} copies accepted while failed left")
    dropped = await a.read(REG_STAT + 4 * STAT_FAILED_STREAM_DROPS)
    never = [e for _, e in accepted if (EP_B, e) not in wire]
    assert len(between) <= dropped <= len(never), (
        f"STAT[38] reads {dropped} ({dropped_before} before the clear), {len(between)} copies "
        f"accepted while failed, {len(never)} never sent")
    env.log.info(f"failed at {failed_at}, cleared at {cleared_at}, SKIP {skip_seq[0]} acknowledged "
                 f"at {acked}, first new packet at {first_new}, STAT[38] {dropped}")
    await env.check_counters(overrides={EP_A: {STAT_STREAM_FAILURES: 1, STAT_PACKETS_CLOSED: None,
                                               STAT_FAILED_STREAM_DROPS: dropped},
                                        EP_B: {STAT_TICKS_ERROR: len(scoreboard.error_ticks[EP_B])}})
    assert not error_ticks_within(env, EP_B), "ticks flagged long after the first SKIP"
