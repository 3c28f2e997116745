import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from dv.common.runner import BUILD
from dv.env.pair_env import (EP_A, EP_B, GROUP_TO_B, REG_FREE, REG_INT_STATUS, REG_STAT,
                             STAT_EV_LATE, bring_up)
from dv.env.stats import PauseLog, RnrRecord, tick_before
from dv.model.codec import (MAX_EVENTS, SEQ_MOD, TYPE_DATA, TYPE_NAK, TYPE_RNR, TYPE_SACK,
                            TYPE_TCLOSE, event_tick)
from dv.model.scoreboard import CheckError, unwrap
from backdoor import ReceiveContexts, SendContexts
from cocotb_top_recovery import NAK_TARGET, LinkProbe

RESULTS = Path(BUILD) / "results"

REG_BASE_TIMEOUT = 0x030
REG_TICK_TIMEOUT = 0x040
RETX_SLOTS = 256
STAT_RX_DUPLICATE = 17
STAT_NO_ROOM = 20
STAT_TICKS_ERROR = 34
STAT_FAILED_PEER_PACKETS = 42
INT_PEER_FAIL = 1 << 3
INT_TICK_ERROR = 1 << 7

# cycles from an RNR at the link port of a to the start of its pause; the specification
# gives no figure, this is the allowance of the testbench
RNR_REACTION = 64
BASE_TIMEOUT = 1024
OVERLOAD = 8000
POLL = 200


def write_results(name, lines):
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / name).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


async def free_slots(side):
    return await side.read(REG_FREE) & 0x1FF


@cocotb.test()
async def test_duplicate_after_release(dut):
    """The acknowledgment of a delivered packet is lost; its copy arrives after the tick released."""
    timeout = 3000
    env = await bring_up(dut, seed=81, layout=False, period=300)
    probe = LinkProbe(env)
    await env.a.write(REG_BASE_TIMEOUT, timeout)
    core = 3
    cut = [True]
    env.router.drop_if.append(lambda src, dst, pkt, cycle: cut[0] and src == EP_B and dst == EP_A
                              and pkt.ptype == TYPE_SACK)

    await env.wait_until(lambda: env.next_tick - env.cycle == 250, 400, "tick pulse")
    env.a.offer(core, GROUP_TO_B, 1, env.rng)
    stream = env.scoreboard.stream(EP_A, core, EP_B)
    await env.wait_until(lambda: 0 in stream.sent, 1000, "first transmission")
    event = stream.sent[0][0]
    tick = event_tick(event)
    released = env.scoreboard.delivered_at[EP_B]
    await env.wait_until(lambda: tick in released, 2000, f"delivery of tick {tick} at b")
    await env.wait_until(lambda: len(probe.data_sent(core, 0)) >= 2, 2 * timeout,
                         "retransmission after the expiry")
    retx = probe.data_sent(core, 0)[1]
    cut[0] = False
    held = await free_slots(env.a)
    await env.wait_until(lambda: [e for e in probe.acks(core, 1) if e > retx], 2000,
                         "acknowledgment of the duplicate")
    acked = [e for e in probe.acks(core, 1) if e > retx][0]
    await env.cycles(100)
    freed = await free_slots(env.a)
    write_results("duplicate_after_release.txt", [
        f"first transmission {probe.data_sent(core, 0)[0]}, tick {tick} delivered at b at "
        f"{released[tick]}, sent again {retx}, acknowledgment into a {acked}",
        f"free retransmit slots of a: {held} before the acknowledgment, {freed} 100 cycles after"])
    if retx <= released[tick]:
        raise CheckError(f"the copy left a at {retx}, before tick {tick} was delivered at "
                         f"{released[tick]}")
    if held != RETX_SLOTS - 1 or freed != RETX_SLOTS:
        raise CheckError(f"free retransmit slots of a read {held} while the packet was unacknowledged "
                         f"and {freed} after the acknowledgment, expected {RETX_SLOTS - 1} and "
                         f"{RETX_SLOTS}")
    if stream.retransmissions != 1:
        raise CheckError(f"{stream.retransmissions} retransmissions, expected one")
    await env.drain()
    await env.check_counters(overrides={EP_B: {STAT_RX_DUPLICATE: 1}})


class Overload:
    """Holds the delivery port of b back while every core of a sends to it far ahead."""

    def __init__(self, env):
        self.env = env
        self.pauses = PauseLog(env.router, EP_A)
        self.rnrs_out = RnrRecord(env.router, EP_B)
        self.refusals = []  # (cycle, STAT[20] of b)
        self.sends = {}  # (core, index) -> cycles at which it left a
        self.acks = {}  # core -> [(edge, first unacknowledged index, SACK bitmap or 0)]
        self.retx_in = []
        # (cycle of the last flit, core, seq, index, newest event accepted at a, emit tick)
        self.data_out = []
        self.accepted_at = {}
        env.router.on_arrived.append(self.arrived)
        env.router.on_sent.insert(0, self.sent)
        accepted = env.scoreboard.accepted

        def stamped(ep, result):
            if ep == EP_A:
                for _, event in result.copies:
                    self.accepted_at[event] = env.cycle
            accepted(ep, result)

        env.scoreboard.accepted = stamped

    def sent(self, src, pkt, cycle):
        if src == EP_A and pkt.ptype == TYPE_DATA and not pkt.errors:
            self.sends.setdefault(self.key(pkt), []).append(cycle)
            newest = max((self.accepted_at.get(e, -1) for e in pkt.events), default=-1)
            h = pkt.header
            self.data_out.append((cycle, h["core"], h["seq"], self.key(pkt)[1], newest,
                                  h["emit_tick"]))

    def key(self, pkt):
        h = pkt.header
        st = self.env.scoreboard.stream(EP_A, h["core"], EP_B)
        return h["core"], unwrap(h["seq"], st.next_new)

    def arrived(self, dst, pkt, edge):
        if pkt.errors:
            return
        if dst == EP_A:
            self.ack_arrived(pkt, edge)
        elif dst == EP_B and pkt.ptype == TYPE_DATA and len(self.sends.get(self.key(pkt), ())) > 1:
            self.retx_in.append(edge)

    def ack_arrived(self, pkt, edge):
        if pkt.ptype == TYPE_DATA and pkt.header["ack_valid"]:
            core, seq, bitmap = pkt.header["ack_core"], pkt.header["ack_seq"], 0
        elif pkt.ptype == TYPE_SACK:
            core, seq, bitmap = pkt.body["core"], pkt.body["seq"], pkt.body["bitmap"]
        elif pkt.ptype == TYPE_NAK:
            core, seq, bitmap = pkt.body["core"], pkt.body["seq"], 0
        else:
            return
        st = self.env.scoreboard.stream(EP_A, core, EP_B)
        self.acks.setdefault(core, []).append((edge, unwrap(seq, st.next_new), bitmap))

    def acked(self, core, index, cycle):
        """True when an acknowledgment of the packet reached a by cycle."""
        for edge, upto, bitmap in self.acks.get(core, ()):
            if edge > cycle:
                break
            if index < upto or (0 <= index - upto - 1 < 32 and bitmap >> (index - upto - 1) & 1):
                return True
        return False

    def oldest(self, core, cycle):
        """Index of the oldest packet of the stream not cumulatively acknowledged at a by cycle."""
        found = 0
        for edge, upto, _ in self.acks.get(core, ()):
            if edge > cycle:
                break
            found = max(found, upto)
        return found

    def at_oldest(self, core, index, cycle):
        """True when the packet may be the oldest unacknowledged one of its stream at cycle, as
        acknowledgments take up to RNR_REACTION cycles to reach the send side."""
        return self.oldest(core, cycle - RNR_REACTION) <= index <= self.oldest(core, cycle)

    async def run(self, cycles, busy=0.9, ahead=(1, 63)):
        env = self.env
        env.random_ready(env.b, busy)
        env.a.p_valid = 1.0
        end = env.cycle + cycles
        poll = env.cycle
        while env.cycle < end:
            for port, queue in enumerate(env.a.queues):
                while len(queue) < 2:
                    env.a.offer(port, GROUP_TO_B, env.rng.randint(*ahead), env.rng)
            if env.cycle >= poll:
                self.refusals.append((env.cycle, await env.b.read(REG_STAT + 4 * STAT_NO_ROOM)))
                poll = env.cycle + POLL
            await RisingEdge(env.dut.clk)
        # the sink keeps the last pause value of its generator
        env.b.sink.set_pause_generator(None)
        env.b.sink.pause = False

    def inside_pauses(self):
        """Data packets from a that ended inside a pause: (pause start, cycle, core, seq, newest
        event accepted at a, exempt or at the oldest unacknowledged sequence)."""
        found = []
        for start, end in self.pauses.spans(RNR_REACTION):
            found += [(start, cycle, core, seq, newest,
                       self.pauses.exempt(cycle, emit, BASE_TIMEOUT)
                       or self.at_oldest(core, index, cycle))
                      for cycle, core, seq, index, newest, emit in self.data_out
                      if start <= cycle < end]
        return found

    def ignored(self):
        """Packets that are not exempt and cannot have been handed to the scheduler before the
        pause, because they hold an event accepted after it began. Packets queued before it may
        still leave."""
        return [item[:5] for item in self.inside_pauses() if not item[5] and item[4] >= item[0]]

    def missed_resends(self):
        """Packets that an RNR made exempt, sent before it and unacknowledged, that did not leave
        again before the pause it belongs to ended: (RNR edge, core, index, emit tick)."""
        spans = self.pauses.spans(0)
        scoreboard = self.env.scoreboard
        missed = []
        for edge, before, after, _ in self.pauses.raises(BASE_TIMEOUT):
            if before is not None and not tick_before(before, after):
                continue
            end = next(e for s, e in spans if s <= edge < e) if any(
                s <= edge < e for s, e in spans) else None
            if end is None:
                continue
            for (core, index), cycles in self.sends.items():
                emit = scoreboard.stream(EP_A, core, EP_B).emit.get(index)
                if (emit is None or cycles[0] >= edge or not tick_before(emit, after)
                        or (before is not None and tick_before(emit, before))):
                    continue
                if self.acked(core, index, edge + RNR_REACTION):
                    continue
                again = [c for c in cycles if edge < c < end]
                if not again and not self.acked(core, index, end):
                    missed.append((edge, core, index, emit))
        return missed

    def exempt_inside(self):
        return sum(item[5] for item in self.inside_pauses())

    def retx_while_refusing(self):
        """Retransmissions that reached b in a poll interval in which b refused packets."""
        spans = [(t0, t1) for (t0, v0), (t1, v1) in zip(self.refusals, self.refusals[1:]) if v1 > v0]
        return sum(any(t0 <= e < t1 for t0, t1 in spans) for e in self.retx_in)


async def overload_case(dut, seed, drop, name=None, ahead=(1, 63), setup=None, drain_ticks=200,
                        overrides=None):
    env = await bring_up(dut, seed=seed, layout=False, period=300)
    if setup:
        await setup(env)
    overload = Overload(env)
    rng = random.Random(seed)
    end = env.cycle + OVERLOAD
    if drop:
        env.router.drop_if.append(lambda src, dst, pkt, cycle: src == EP_A and pkt.ptype == TYPE_DATA
                                  and cycle < end and rng.random() < drop)
    await overload.run(OVERLOAD, ahead=ahead)
    refused = overload.refusals[-1][1]
    rnrs = env.wire.ports[EP_B].sent[TYPE_RNR]
    late = overload.ignored()
    lines = [f"reorder buffer overload, TREADY of b high in 10% of the cycles for {OVERLOAD} cycles"
             f", delivery {ahead[0]} to {ahead[1]} ticks ahead"
             f"{f', {drop:.0%} of the data packets from a dropped' if drop else ''}",
             f"refusals at b {refused}, RNRs from b {rnrs}, RNRs into a {len(overload.pauses.rnrs)}, "
             f"retransmissions into b {len(overload.retx_in)}, of them while b refused "
             f"{overload.retx_while_refusing()}",
             f"data packets from a inside a pause (from {RNR_REACTION} cycles after the RNR): "
             f"{len(overload.inside_pauses())}, exempt {overload.exempt_inside()}, not exempt and "
             f"holding an event accepted after the pause began {len(late)}"] + [
                 f"  pause from {start}, data (core {core}, seq {seq}) ended at {cycle}, holds an "
                 f"event accepted at {newest}" for start, cycle, core, seq, newest in late[:10]]
    name = name or f"rob_overload{'_drops' if drop else ''}"
    write_results(f"{name}.txt", lines)
    if not refused or not rnrs:
        raise CheckError(f"the case was not reached: {refused} refusals and {rnrs} RNRs at b")
    # refused packets come back on their timers, so the drain may run up to 200 ticks
    try:
        await env.drain(ticks=drain_ticks, limit=1000 * drain_ticks)
    finally:
        missed = overload.missed_resends()
        wrong_t = overload.rnrs_out.errors(env.scoreboard.delivered_at[EP_B], RNR_REACTION)
        lines += [f"exempt packets not sent again within the pause of the RNR that made them exempt: "
                  f"{len(missed)}"] + [
                      f"  RNR at {edge}, core {core} index {index} emit tick {emit}"
                      for edge, core, index, emit in missed[:10]]
        lines += [f"RNRs from b with a wrong T: {len(wrong_t)}"] + [f"  {e}" for e in wrong_t[:5]]
        write_results(f"{name}.txt", lines)
    await env.check_counters(overrides=await overrides(env) if overrides else None)
    if wrong_t:
        raise CheckError(f"{len(wrong_t)} RNRs from b with a wrong release tick, first: {wrong_t[0]}")
    if missed:
        edge, core, index, emit = missed[0]
        raise CheckError(f"{len(missed)} exempt packets not sent again within their pause, first "
                         f"(core {core}, index {index}, emit tick {emit}) after the RNR at {edge}")
    return env, overload, late


# the drain stops on the merged design, see the README known issues
@cocotb.test(expect_fail=True)
async def test_rob_overload_rnr(dut):
    """The reorder buffer of b fills; a must obey every RNR and no stream may fail."""
    _, _, late = await overload_case(dut, 83, drop=0.0)
    if late:
        start, cycle, core, seq, newest = late[0]
        raise CheckError(f"{len(late)} data packets closed inside RNR pauses left a, first (core "
                         f"{core}, seq {seq}) at {cycle} in the pause from {start} with an event "
                         f"accepted at {newest}")


@cocotb.test()
async def test_rob_overload_short_leads(dut):
    """The overload of test_rob_overload_rnr with delivery 1 to 3 ticks ahead, inside the sizing
    rule of the reorder buffer: every event is delivered in its bin."""
    _, _, late = await overload_case(dut, 83, drop=0.0, ahead=(1, 3), name="rob_overload_short_leads")
    if late:
        start, cycle, core, seq, newest = late[0]
        raise CheckError(f"{len(late)} data packets closed inside RNR pauses left a, first (core "
                         f"{core}, seq {seq}) at {cycle} in the pause from {start} with an event "
                         f"accepted at {newest}")


# far shorter than the reset value, so that the stop of the overload ends within the drain; a
# peer whose tick-closes are current rejoins at once, so every bin that still lacks room waits
# this long again
OVERLOAD_TICK_TIMEOUT = 1000
RESET_TICK_TIMEOUT = 65536


def lost_at(env, ep):
    return [e for e, n in env.scoreboard.expected[ep].items() if n == 0]


@cocotb.test()
async def test_rob_overload_tick_timeout(dut):
    """The overload of test_rob_overload_rnr, beyond the sizing rule, with a short TICK_TIMEOUT at
    b: the stop ends in a failure of peer a, the ticks it holds are released with the error flag,
    every event missing from them counts as late, and new traffic afterwards is delivered without
    a flag."""

    async def setup(env):
        await env.b.write(REG_TICK_TIMEOUT, OVERLOAD_TICK_TIMEOUT)
        env.scoreboard.tick_timeout[EP_B] = OVERLOAD_TICK_TIMEOUT
        env.scoreboard.flagged_losses.add(EP_B)
        env.scoreboard.timeout_flags.add(EP_B)

    async def overrides(env):
        # packets of a that arrive while a is failed are not modelled
        return {EP_B: {STAT_EV_LATE: len(lost_at(env, EP_B)), STAT_FAILED_PEER_PACKETS: None}}

    env, _, _ = await overload_case(dut, 83, drop=0.0, name="rob_overload_tick_timeout", setup=setup,
                                    overrides=overrides, drain_ticks=800)
    b = env.b
    status = await b.read(REG_INT_STATUS)
    flagged = list(env.scoreboard.error_ticks[EP_B])
    lost = len(lost_at(env, EP_B))
    late = await b.read(REG_STAT + 4 * STAT_EV_LATE)
    ticks = await b.read(REG_STAT + 4 * STAT_TICKS_ERROR)
    lines = [f"TICK_TIMEOUT of b {OVERLOAD_TICK_TIMEOUT}, INT_STATUS of b {status:#x}",
             f"ticks of b delivered with the error flag {len(flagged)} (STAT[34] {ticks}), "
             f"first {flagged[:5]}, events lost in them {lost} (STAT[23] {late})"]
    if not status & INT_PEER_FAIL or not flagged:
        write_results("rob_overload_tick_timeout.txt", lines)
        raise CheckError(f"the stop was not reached: INT_STATUS {status:#x}, {len(flagged)} "
                         f"flagged ticks")
    if not status & INT_TICK_ERROR:
        raise CheckError(f"INT_STATUS {status:#x} of b without TICK_ERROR")

    # the pair recovers: traffic after the drain is delivered without a flag, with the timeout back
    # at its reset value
    await b.write(REG_TICK_TIMEOUT, RESET_TICK_TIMEOUT)
    env.scoreboard.tick_timeout[EP_B] = RESET_TICK_TIMEOUT
    await b.write(REG_INT_STATUS, 0xFF)
    env.offer_random(env.a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.drain()
    again = env.scoreboard.error_ticks[EP_B][len(flagged):]
    status = await b.read(REG_INT_STATUS)
    lines.append(f"after the recovery: ticks flagged {len(again)}, INT_STATUS of b {status:#x}")
    write_results("rob_overload_tick_timeout.txt", lines)
    if again or status & (INT_PEER_FAIL | INT_TICK_ERROR):
        raise CheckError(f"new traffic after the stop: ticks {again[:5]} flagged, INT_STATUS "
                         f"{status:#x}")
    await env.check_counters(overrides=await overrides(env))


@cocotb.test()
async def test_rob_full_retransmissions(dut):
    """Retransmissions reach a full reorder buffer; every event is still delivered once."""
    _, overload, _ = await overload_case(dut, 84, drop=0.03)
    if not overload.retx_while_refusing():
        raise CheckError("no retransmission reached b while it refused packets")


# beyond the sizing rule the drain stops since each tick is judged by its own tick-close, see
# the README known issues
@cocotb.test(expect_fail=True)
async def test_rob_overload_drops_1(dut):
    """As test_rob_full_retransmissions with 1% of the data packets from a lost."""
    await overload_case(dut, 86, drop=0.01, name="rob_overload_drops_1")


@cocotb.test()
async def test_rob_overload_drops_10(dut):
    """As test_rob_full_retransmissions with 10% of the data packets from a lost."""
    await overload_case(dut, 87, drop=0.10, name="rob_overload_drops_10")


class FirstTickCloses:
    """The first tick-close from a to b for each tick, as sent, and the emit tick of the last
    packet it requires on each listed stream. A re-sent tick-close is built from current state,
    so only the first one is held to the sequences as of its marker."""

    def __init__(self, env):
        self.env = env
        self.first = {}  # tick -> (cycle, {core: next sequence})
        env.router.on_sent.append(self.sent)

    def sent(self, src, pkt, cycle):
        if (src == EP_A and pkt.ptype == TYPE_TCLOSE and not pkt.errors
                and pkt.header["dst"] == EP_B and pkt.body["tick"] not in self.first):
            self.first[pkt.body["tick"]] = (cycle, dict(pkt.next_seqs))

    def ahead(self):
        """(tick, cycle, core, next sequence, emit tick of the packet before it) for every listed
        stream whose last required packet was emitted after the tick."""
        found = []
        for tick, (cycle, seqs) in sorted(self.first.items()):
            for core, seq in seqs.items():
                st = self.env.scoreboard.stream(EP_A, core, EP_B)
                emit = st.emit.get(unwrap((seq - 1) % SEQ_MOD, st.next_new))
                if emit is not None and tick_before(tick, emit):
                    found.append((tick, cycle, core, seq, emit))
        return found


@cocotb.test()
async def test_tick_close_as_of_marker(dut):
    """Every core of a sends to b in every cycle across the tick pulses; the first tick-close for
    tick t must not require a packet emitted after t."""
    env = await bring_up(dut, seed=88, layout=False, period=300)
    closes = FirstTickCloses(env)
    env.a.p_valid = 1.0
    end = env.cycle + 3000
    while env.cycle < end:
        for port, queue in enumerate(env.a.queues):
            while len(queue) < 2:
                env.a.offer(port, GROUP_TO_B, env.rng.randint(1, 3), env.rng)
        await RisingEdge(env.dut.clk)
    await env.drain()
    ahead = closes.ahead()
    write_results("tick_close_as_of_marker.txt", [
        f"first tick-closes from a to b: {len(closes.first)}, listed streams whose last required "
        f"packet was emitted after the tick: {len(ahead)}"] + [
            f"  tick {tick} sent at {cycle}: core {core} next sequence {seq}, packet {seq - 1} "
            f"emitted in tick {emit}" for tick, cycle, core, seq, emit in ahead[:10]])
    await env.check_counters()
    if not closes.first:
        raise CheckError("no tick-close from a to b")
    if ahead:
        tick, cycle, core, seq, emit = ahead[0]
        raise CheckError(f"{len(ahead)} listed streams require packets emitted after the tick, "
                         f"first the tick-close for {tick} at {cycle}: core {core} next sequence "
                         f"{seq}, emit tick {emit}")


@cocotb.test()
async def test_sequence_wrap_gap(dut):
    """A stream crosses sequence 65,535 to 0; the packet just before the wrap is lost and a NAK
    brings it back while the later packets arrive after the wrap."""
    first, lost, packets = SEQ_MOD - 6, SEQ_MOD - 2, 10
    env = await bring_up(dut, seed=85, layout=False, period=300)
    probe = LinkProbe(env)
    top_a, top_b = dut.u_a, dut.u_b

    # a few packets on another stream fix the word layouts of both contexts
    known, calibration = 1, 3
    for _ in range(calibration * MAX_EVENTS):
        env.a.offer(known, GROUP_TO_B, 2, env.rng)
    await env.drain()
    await env.quiesce()
    send = SendContexts(top_a, env.sizes.endpoints)
    receive = ReceiveContexts(top_b, env.sizes.cores)
    send.calibrate(known, EP_B, calibration)
    receive.calibrate(EP_A, known, calibration)

    # both contexts of an idle stream, with the link idle and the tick pulses held
    core = 0
    send.preload(core, EP_B, first)
    receive.preload(EP_A, core, first)
    stream = env.scoreboard.stream(EP_A, core, EP_B)
    stream.next_new = stream.ack_checked = stream.release_checked = first
    stream.acks.next_seq = stream.acks.oldest = first
    env.tick_hold = False

    rule = env.router.drop_data(EP_A, EP_B, core, lost)
    for _ in range(packets * MAX_EVENTS):
        env.a.offer(core, GROUP_TO_B, 3, env.rng)
    await env.wait_until(lambda: rule.cycles, 4000, f"drop of packet {lost}")
    await env.wait_until(lambda: probe.naks(core, lost, rule.cycles[0]), 4000, f"NAK for {lost}")
    nak = probe.naks(core, lost, rule.cycles[0])[0]
    await env.wait_until(lambda: len(probe.data_sent(core, lost)) >= 2, 4000,
                         f"retransmission of {lost}")
    retx = probe.data_sent(core, lost)[1]
    after = [probe.data_sent(core, seq % SEQ_MOD)[0] for seq in range(lost + 1, first + packets)
             if probe.data_sent(core, seq % SEQ_MOD)]
    write_results("sequence_wrap.txt", [
        f"stream (a core {core}, b) preloaded at {first}, packet {lost} dropped at {rule.cycles[0]}, "
        f"NAK into a at {nak}, sent again at {retx} ({retx - nak} cycles)",
        f"packets after the lost one left a at {after}"])
    if not any(probe.data_sent(core, seq) for seq in range(0, first + packets - SEQ_MOD)):
        raise CheckError("no packet crossed the wrap")
    if retx - nak > NAK_TARGET:
        raise CheckError(f"packet {lost} left again {retx - nak} cycles after the NAK, "
                         f"target {NAK_TARGET}")
    await env.drain()
    await env.check_counters()
