import os
import statistics
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

from dv.common.runner import BUILD
from dv.env.pair_env import EP_A, EP_B, GROUP_TO_A, GROUP_TO_B, bring_up
from dv.model.codec import (
    TYPE_DATA,
    TYPE_NAK,
    TYPE_SACK,
    TYPE_TCLOSE,
    VC_CTRL,
    VC_DATA,
    get_bits,
    seq_sub,
)
from dv.model.scoreboard import CheckError

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
RESULTS = Path(BUILD) / "results"

# specification targets in cycles
NAK_TARGET = 32
TIMEOUT_TARGET = 64
# expiry resolution of the timer wheel (1,024 slots of 8 cycles)
WHEEL_STEP = 8

REG_BASE_TIMEOUT = 0x030
REG_ACK_CTRL = 0x034
BASE_TIMEOUT = 400
NAK_REPS = 8
PULSE_NEAR = 32
WAIT_LIMIT = 4000


class LinkProbe:
    """Packets crossing the link ports of a, timed at the clock edge at which they are taken.

    A flit from a is taken by the router at the edge it reads it; a flit to a is taken
    by a at the edge after the router drives it.
    """

    def __init__(self, env):
        self.tx_first = [True, True]
        self.rx_first = [True, True]
        self.rx_head = [None, None]
        self.tx_heads = []  # (edge, vc, type) of every packet from a
        self.sent = {}  # (core, seq) of a stream to b -> edges its header left a
        self.nak_in = {}  # core -> (edge, first missing, bitmap) of NAKs from b
        self.ack_in = {}  # (core, cumulative seq) -> edges an acknowledgment from b entered a
        step = env.router.step

        def probed(inputs, cycle=None):
            out = step(inputs, cycle)
            self.observe(inputs[EP_A], out[EP_A], env.router.cycle)
            return out

        env.router.step = probed

    def observe(self, inp, out, cycle):
        if inp.tx_valid:
            vc = inp.tx_vc
            if self.tx_first[vc]:
                self.header_out(cycle, vc, inp.tx_flit)
            self.tx_first[vc] = bool(inp.tx_last)
        if out.rx_valid:
            vc = out.rx_vc
            if self.rx_first[vc]:
                self.rx_head[vc] = out.rx_flit
            if out.rx_last:
                self.packet_in(cycle + 1, vc, self.rx_head[vc])
            self.rx_first[vc] = bool(out.rx_last)

    def header_out(self, edge, vc, h):
        kind = get_bits(h, 0, 4)
        self.tx_heads.append((edge, vc, kind))
        if vc == VC_DATA and kind == TYPE_DATA and get_bits(h, 4, 6) == EP_B:
            self.sent.setdefault((get_bits(h, 20, 5), get_bits(h, 25, 16)), []).append(edge)

    def packet_in(self, edge, vc, h):
        kind = get_bits(h, 0, 4)
        if get_bits(h, 10, 6) != EP_B:
            return
        if vc == VC_CTRL and kind == TYPE_NAK:
            self.nak_in.setdefault(get_bits(h, 37, 5), []).append(
                (edge, get_bits(h, 42, 16), get_bits(h, 58, 32)))
        elif vc == VC_CTRL and kind == TYPE_SACK:
            self.ack_in.setdefault((get_bits(h, 37, 5), get_bits(h, 42, 16)), []).append(edge)
        elif vc == VC_DATA and kind == TYPE_DATA and get_bits(h, 64, 1):
            self.ack_in.setdefault((get_bits(h, 65, 5), get_bits(h, 70, 16)), []).append(edge)

    def data_sent(self, core, seq):
        """Edges at which the header of packet seq of stream (core, b) left a."""
        return self.sent.get((core, seq), [])

    def naks(self, core, seq, since=0):
        """Edges at which a NAK from b naming packet seq of stream (core, b) entered a."""
        found = []
        for edge, first, bitmap in self.nak_in.get(core, []):
            d = seq_sub(seq, first)
            if edge >= since and (d == 0 or 1 <= d <= 32 and bitmap >> (d - 1) & 1):
                found.append(edge)
        return found

    def acks(self, core, seq):
        """Edges at which a SACK or piggybacked acknowledgment from b with cumulative
        sequence seq for stream (core, b) entered a."""
        return self.ack_in.get((core, seq), [])

    def between(self, start, end):
        """Control packets, tick-closes and data packets whose header left a in [start, end)."""
        heads = [(vc, kind) for edge, vc, kind in self.tx_heads[-400:] if start <= edge < end]
        return (sum(vc == VC_CTRL for vc, _ in heads),
                sum(vc == VC_CTRL and kind == TYPE_TCLOSE for vc, kind in heads),
                sum(vc == VC_DATA for vc, _ in heads))


_rows = {"nak": [], "timeout": []}


def table(title, rows, extra):
    lines = [title,
             f"{'case':<24} {'reps':>4} {'worst':>6} {'mean':>7} {'limit':>6} {extra:>14}  "
             f"cycles per repetition"]
    for case, values, limit, more in rows:
        lines.append(f"{case:<24} {len(values):>4} {max(values):>6} {statistics.mean(values):>7.1f} "
                     f"{limit:>6} {more:>14}  {' '.join(str(v) for v in values)}")
    return lines


def record():
    """Write every table measured so far in this simulation to the results file."""
    lines = []
    if _rows["nak"]:
        lines += table("NAK recovery: last flit of the NAK into a to the header of the "
                       "retransmission out of a", _rows["nak"], "pulse near") + [
            f"pulse near: repetitions with a tick pulse between {PULSE_NEAR} cycles before the NAK "
            f"and the retransmission", ""]
    if _rows["timeout"]:
        lines += table(f"timeout recovery: reference expiry (the later of the first transmission "
                       f"and the acknowledgment that made the lost packet the oldest, plus "
                       f"BASE_TIMEOUT {BASE_TIMEOUT}) to the header of the retransmission out of a",
                       _rows["timeout"], "ack after tx") + [
            f"limit: {TIMEOUT_TARGET} plus the {WHEEL_STEP}-cycle timer wheel slot; ack after tx: "
            f"cycles from the first transmission of the lost packet to the acknowledgment that "
            f"made it the oldest", ""]
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / "recovery.txt").write_text("\n".join(lines))
    print("\n".join(lines))


async def conclude(env, kind, row, message):
    """Record a table row, check it against its limit, then drain and check the counters."""
    _rows[kind].append(row)
    record()
    _, values, limit, _ = row
    assert max(values) <= limit, message
    await env.drain()
    await env.check_counters()


async def keep_offering(env, depths):
    """Keep depth events waiting at every port of each side, so the offers never run dry."""
    while True:
        for side, (group, depth) in depths.items():
            for port, queue in enumerate(side.queues):
                while len(queue) < depth:
                    side.offer(port, group, env.rng.randint(1, 3), env.rng)
        await RisingEdge(env.dut.clk)


async def nak_case(env, probe, case, reps, pulses):
    """Drop one packet of a stream from a to b per repetition; cycles from NAK to retransmission.

    pulses, when given, places a tick pulse that many cycles after the NAK leaves b, so that
    the tick-closes of a are built while the retransmission waits.
    """
    values, with_pulse = [], 0
    placed = []
    core = seq = None

    def place_pulse(src, pkt, cycle):
        if not pulses or src != EP_B or pkt.ptype != TYPE_NAK or pkt.body["core"] != core:
            return
        if pkt.body["seq"] != seq or placed and placed[-1][0] == rep:
            return
        # pulses stay at least 64 cycles apart
        wanted = cycle + pulses[rep]
        if wanted >= env.next_tick - env.tick_period + 64 and wanted < env.next_tick:
            env.next_tick = wanted
            placed.append((rep, wanted))

    env.router.on_sent.append(place_pulse)
    for rep in range(reps):
        core, seq = rep % env.sizes.cores, None
        await env.cycles(env.rng.randint(0, 97))
        seq = env.scoreboard.stream(EP_A, core, EP_B).next_new % 65536
        rule = env.router.drop_data(EP_A, EP_B, core, seq)
        await env.wait_until(lambda: rule.cycles, WAIT_LIMIT,
                             f"{case}: drop of packet {seq} of core {core}")
        await env.wait_until(lambda: probe.naks(core, seq, rule.cycles[0])
                             or len(probe.data_sent(core, seq)) >= 2, WAIT_LIMIT,
                             f"{case}: NAK for packet {seq} of core {core}")
        if not probe.naks(core, seq, rule.cycles[0]):
            after = probe.data_sent(core, (seq + 1) % 65536)
            raise CheckError(f"{case}: packet {seq} of core {core} (dropped at {rule.cycles[0]}) "
                             f"sent again at {probe.data_sent(core, seq)[1]} without a NAK; the "
                             f"next packet left a at {after[0] if after else None}")
        nak = probe.naks(core, seq, rule.cycles[0])[0]
        await env.wait_until(lambda: len(probe.data_sent(core, seq)) >= 2, WAIT_LIMIT,
                             f"{case}: retransmission of packet {seq} of core {core}")
        first, retx = probe.data_sent(core, seq)[:2]
        ctrl, tclose, data = probe.between(nak, retx)
        near = [t for t, _ in env.scoreboard.tick_times[EP_A] if nak - PULSE_NEAR <= t <= retx]
        with_pulse += bool(near)
        env.log.info(f"{case}: core {core} seq {seq} first sent {first}, NAK in {nak}, sent again "
                     f"{retx}: {retx - nak} cycles; tick pulse at {near}; in between {ctrl} "
                     f"control ({tclose} tick-closes) and {data} data packets left a")
        values.append(retx - nak)
    env.router.on_sent.remove(place_pulse)
    if pulses and len(placed) < reps // 2:
        raise CheckError(f"{case}: a tick pulse was placed at the NAK in {len(placed)} of {reps} "
                         f"repetitions only")
    return values, with_pulse


async def nak_test(dut, seed, case, period, a_full, heavy_b, pulses=None):
    env = await bring_up(dut, seed=seed, layout=LAYOUT, period=period)
    probe = LinkProbe(env)
    if heavy_b:
        # a acknowledges every packet of b at once, so SACKs leave a all the time
        await env.a.write(REG_ACK_CTRL, (16 << 8) | 1)
    env.a.p_valid = 1.0 if a_full else 0.02
    env.b.p_valid = 0.3 if heavy_b else 0.02
    depths = {env.a: (GROUP_TO_B, 16 if a_full else 1), env.b: (GROUP_TO_A, 16 if heavy_b else 1)}
    offers = cocotb.start_soon(keep_offering(env, depths))
    await env.cycles(300)
    values, with_pulse = await nak_case(env, probe, case, len(pulses or []) or NAK_REPS, pulses)
    offers.cancel()
    await conclude(env, "nak", (case, values, NAK_TARGET, with_pulse),
                   f"{case}: a NAKed packet left again {max(values)} cycles after the NAK "
                   f"arrived, target {NAK_TARGET}")


@cocotb.test()
async def test_nak_recovery_light(dut):
    await nak_test(dut, 61, "light traffic", 200, a_full=False, heavy_b=False)


@cocotb.test()
async def test_nak_recovery_control(dut):
    await nak_test(dut, 62, "tick-closes and SACKs", 1000, a_full=False, heavy_b=True,
                   pulses=list(range(0, 24, 2)))


@cocotb.test()
async def test_nak_recovery_new_data(dut):
    await nak_test(dut, 63, "new data waiting", 1000, a_full=True, heavy_b=True,
                   pulses=list(range(0, 24, 3)))


@cocotb.test()
async def test_timeout_recovery(dut):
    period = 400
    env = await bring_up(dut, seed=64, layout=LAYOUT, period=period)
    probe = LinkProbe(env)
    await env.a.write(REG_BASE_TIMEOUT, BASE_TIMEOUT)
    env.b.p_valid = 0.02
    env.offer_random(env.b, 100 * env.sizes.cores, [GROUP_TO_A])
    env.a.p_valid = 1.0
    values, spans = [], []
    for core in range(env.sizes.cores):
        # a burst of three full packets on a fresh stream, just after a tick pulse
        await env.wait_until(lambda: env.next_tick - env.cycle == period - 4, 2 * period,
                             "tick pulse")
        for _ in range(42):
            env.a.offer(core, GROUP_TO_B, env.rng.randint(1, 3), env.rng)
        rule = env.router.drop_data(EP_A, EP_B, core, 2)
        await env.wait_until(lambda: rule.cycles, WAIT_LIMIT, f"drop of packet 2 of core {core}")
        await env.wait_until(lambda: probe.acks(core, 2), WAIT_LIMIT,
                             f"acknowledgment of packets 0 and 1 of core {core}")
        await env.wait_until(lambda: len(probe.data_sent(core, 2)) >= 2,
                             BASE_TIMEOUT * 2 + WAIT_LIMIT, f"retransmission of packet 2 of core {core}")
        stream = env.scoreboard.stream(EP_A, core, EP_B)
        if stream.next_new != 3 or probe.data_sent(core, 3):
            raise CheckError(f"burst of core {core} was not three packets ({stream.next_new})")
        naks = probe.naks(core, 2)
        first, retx = probe.data_sent(core, 2)[:2]
        if naks and naks[0] <= retx:
            raise CheckError(f"a NAK for packet 2 of core {core} entered a at {naks[0]}")
        ack = probe.acks(core, 2)[0]
        # the timer restarts when U advances past packets 0 and 1, even while packet 2 still
        # waits to leave, and the acknowledgment's arrival at the port comes before that restart
        start = ack
        expiry = start + BASE_TIMEOUT
        env.log.info(f"timeout: core {core} packet 2 first sent {first}, acknowledgment of 0 "
                     f"and 1 in {ack}, reference expiry {expiry}, sent again {retx}: "
                     f"{retx - expiry} cycles")
        values.append(retx - expiry)
        spans.append(ack - first)
    limit = TIMEOUT_TARGET + WHEEL_STEP
    await conclude(env, "timeout", ("lost final packet", values, limit, f"{min(spans)}-{max(spans)}"),
                   f"a lost final packet left again {max(values)} cycles after its reference "
                   f"expiry, target {TIMEOUT_TARGET} plus {WHEEL_STEP}")
