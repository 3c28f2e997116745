import heapq
import os
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dv.env.pair_env import (
    EP_A,
    EP_B,
    GROUP_EMPTY,
    GROUP_TO_A,
    GROUP_TO_B,
    GROUP_TO_BOTH,
    REG_CORE_FLAGS,
    REG_INT_STATUS,
    REG_LOG_STATUS,
    REG_STAT,
    REG_TBL_ADDR,
    REG_TBL_CMD,
    REG_TBL_DATA_HI,
    REG_TBL_DATA_LO,
    PairEnv,
    bring_up,
)
from dv.env.network import Transit
from dv.model.codec import (
    TYPE_DATA,
    TYPE_RS_ACK,
    TYPE_RS_CONF,
    TYPE_RS_REQ,
    TYPE_SACK,
    TYPE_SKIP,
    TYPE_TCLOSE,
    event_fields,
    event_tick,
    tick_at_or_after,
    tick_sub,
)
from dv.model.refmodel import InstanceModel, PoliceConfig
from dv.model.scoreboard import event_source

LAYOUT = os.environ.get("THR_LAYOUT", "0") == "1"

REG_BASE_TIMEOUT = 0x030
REG_TC_RESEND = 0x03C
REG_TICK_TIMEOUT = 0x040
REG_RESET_ID = 0x01C
REG_PAIR_UP_LO = 0x058
REG_INT_ENABLE = 0x064
REG_LOG_DATA0 = 0x074
REG_LOG_DATA1 = 0x078
REG_LOG_POP = 0x07C
REG_STREAM_CLEAR = 0x090
REG_ECC_INJECT = 0x094
REG_RESYNC = 0x098
REG_SILENCE_TIMEOUT = 0x09C
REG_POLICE_CFG = 0x100
REG_POLICE_PEAK = 0x104
REG_POLICE_SUST = 0x108

INT_CORE_FLAG = 1 << 0
INT_ERROR_LOGGED = 1 << 1
INT_STREAM_FAIL = 1 << 2
INT_PEER_FAIL = 1 << 3
INT_ECC_UNCORR = 1 << 4
INT_ECC_CORR = 1 << 5
INT_LOG_OVERFLOW = 1 << 6
INT_TICK_ERROR = 1 << 7

CAUSE_EMPTY_MAP = 4
CAUSE_RETRY_LIMIT = 17
CAUSE_RETX_ECC = 18
CAUSE_PEER_TIMEOUT = 20
CAUSE_RESYNC_LOSS = 22
CAUSE_EP_SILENT = 26
CAUSE_STREAM_SKIP = 23

STAT_ECC_CORRECTED = 24
STAT_ECC_UNCORRECTED = 25
STAT_TICKS_ERROR = 34
STAT_STREAM_FAILURES = 37
STAT_FAILED_STREAM_DROPS = 38
STAT_SKIPS_SENT = 39
STAT_SKIPS_RECEIVED = 40
STAT_PAIR_RESTARTS = 41
STAT_EPOCH_ERRORS = 18


async def read_log(side):
    entries = []
    count = await side.read(REG_LOG_STATUS) & 0x1F
    for _ in range(count):
        word0 = await side.read(REG_LOG_DATA0)
        word1 = await side.read(REG_LOG_DATA1)
        entries.append((word0 & 0x1F, word0 >> 16, word1 & 0xFFFF))
        await side.write(REG_LOG_POP, 1)
    return entries


async def read_logs(env, logs):
    """Every instance's log records so far, appended to logs per endpoint."""
    for ep, side in env.sides.items():
        logs[ep] += await read_log(side)


async def set_timers(env, side, tick_timeout=None, tc_resend=None, silence=None):
    """Timer registers of one instance, with the values the checks of the environment need."""
    if tick_timeout is not None:
        await side.write(REG_TICK_TIMEOUT, tick_timeout)
        env.scoreboard.tick_timeout[side.ep] = tick_timeout
    if tc_resend is not None:
        await side.write(REG_TC_RESEND, tc_resend)
    if silence is not None:
        await side.write(REG_SILENCE_TIMEOUT, silence)
        env.silence_timeout[side.ep] = silence


def inject(env, src, dst, pkt):
    """Put a held packet back into the network, to arrive at once."""
    env.router.serial += 1
    transit = Transit(env.router.cycle, env.router.serial, src, dst, pkt.vc, list(pkt.flits), pkt)
    heapq.heappush(env.router.ports[dst].waiting[pkt.vc], transit)


# policer

@cocotb.test()
async def test_policer(dut):
    env = await bring_up(dut, seed=41, layout=LAYOUT, period=400)
    a = env.a

    # steady: peak 1/4, sustained 1/16, burst 16; bursty: peak 1/2, sustained 1/32, burst 40;
    # enabled at the reset rates, every event conforms
    contracts = {
        0: PoliceConfig(enable=True, peak_depth=1, burst=16, peak_rate=16384, sustained_rate=4096),
        1: PoliceConfig(enable=True, peak_depth=4, burst=40, peak_rate=32768, sustained_rate=2048),
        2: PoliceConfig(enable=True),
    }
    # caps are written while disabled, so that the buckets start full at the new caps
    for core, c in contracts.items():
        await a.write(REG_POLICE_PEAK + 16 * core, c.peak_rate)
        await a.write(REG_POLICE_SUST + 16 * core, c.sustained_rate)
        await a.write(REG_POLICE_CFG + 16 * core, c.peak_depth << 8 | c.burst << 16)
        await a.write(REG_POLICE_CFG + 16 * core, 1 | c.peak_depth << 8 | c.burst << 16)
        a.model.set_police(core, c)

    env.offer_random(a, 1200, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(2, 5), ports=[0])
    env.offer_random(a, 400, [GROUP_TO_B], ahead=(2, 5), ports=[2])
    env.offer_random(a, 200, [GROUP_TO_A, GROUP_TO_B], ahead=(2, 5), ports=[5])
    for burst in range(6):
        env.offer_random(a, 60, [GROUP_TO_B], ahead=(2, 5), ports=[1])
        await env.wait_until(lambda: not a.queues[1] and not a.valid >> 1 & 1, 5000, "burst taken")
        await env.cycles(900 + 300 * burst)
    await env.drain()

    drops = {c: a.model.drops[c]["police"] for c in range(env.sizes.cores)}
    assert drops[0] > 0 and drops[1] > 0, f"contracts not exceeded: police drops {drops}"
    assert drops[5] == 0, f"core 5 has no contract and was policed: {drops}"
    flags = await a.read(REG_CORE_FLAGS)
    assert flags == a.model.core_flags, (
        f"CORE_FLAGS reads {flags:#x}, model {a.model.core_flags:#x}")
    status = await a.read(REG_INT_STATUS)
    assert status & INT_CORE_FLAG, f"INT_STATUS {status:#x} without CORE_FLAG"
    await env.check_counters()


# peer failure

@cocotb.test()
async def test_peer_timeout(dut):
    env = await bring_up(dut, seed=43, layout=LAYOUT, period=400)
    a, b = env.a, env.b
    await a.write(REG_TICK_TIMEOUT, 250)
    await a.write(REG_INT_ENABLE, INT_PEER_FAIL | INT_TICK_ERROR)

    env.offer_random(a, 40 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    env.offer_random(b, 40 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.wait_offers()
    await env.cycles(1200)
    assert not env.scoreboard.error_ticks[EP_A], "error flag before the cut"

    # cut the tick-closes from b to a; b sends a nothing else that a must deliver
    cut = [True]
    env.router.drop_rules.append(lambda src, dst, pkt: cut[0] and src == EP_B and dst == EP_A
                                 and pkt.ptype == TYPE_TCLOSE)
    env.scoreboard.error_ok.add(EP_A)
    env.scoreboard.no_close_check.add((EP_B, EP_A))
    first_cut = env.tick_number
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.cycles(8 * 400)

    errors = list(env.scoreboard.error_ticks[EP_A])
    assert len(errors) >= 5, (
        f"a released {errors} with the error flag during eight cut ticks, "
        f"last tick delivered {env.last_delivered(EP_A)}, tick now {env.tick_number}, "
        f"{env.router.dropped_by_rule} tick-closes cut")
    assert int(a.sig["irq"].value) == 1, "irq_o low after a peer failure"
    status = await a.read(REG_INT_STATUS)
    assert status & INT_PEER_FAIL and status & INT_TICK_ERROR, f"INT_STATUS {status:#x}"
    log = await read_log(a)
    timeouts = [e for e in log if e[0] == CAUSE_PEER_TIMEOUT]
    assert len(timeouts) == 1 and timeouts[0][1] == EP_B, f"log {log}"
    assert timeouts[0][2] in [(first_cut + k) % 65536 for k in range(-1, 3)], f"log {log}"

    # rejoin: b's tick-closes pass again, later ticks carry no flag; the timeout is raised
    # first, because b's burst below would otherwise fail it again by the rule
    await a.write(REG_TICK_TIMEOUT, 65536)
    cut[0] = False
    await env.cycles(4 * 400)
    env.scoreboard.no_close_check.discard((EP_B, EP_A))
    flagged = len(env.scoreboard.error_ticks[EP_A])
    env.offer_random(b, 20 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 3))
    await env.cycles(6 * 400)
    assert len(env.scoreboard.error_ticks[EP_A]) == flagged, (
        f"error flags after the rejoin: {env.scoreboard.error_ticks[EP_A][flagged:]}")
    await a.write(REG_INT_STATUS, 0xFF)
    await env.drain()
    ticks = await a.read(REG_STAT + 4 * STAT_TICKS_ERROR)
    assert ticks == len(env.scoreboard.error_ticks[EP_A]), (
        f"STAT[34] reads {ticks}, {len(env.scoreboard.error_ticks[EP_A])} ticks flagged")


# stream failure and stream-skip

async def stream_failure_case(dut, seed, hold_skip=False):
    env = await bring_up(dut, seed=seed, layout=LAYOUT, period=400)
    a, b = env.a, env.b
    await a.write(REG_BASE_TIMEOUT, 64)
    await b.write(REG_TICK_TIMEOUT, 1 << 23)
    await a.write(REG_INT_ENABLE, INT_STREAM_FAIL)
    failed_core = 3
    failed_source = a.model.source_core(failed_core)

    control_seen = []
    env.router.drop_rules.append(lambda src, dst, pkt: control_seen.append((src, pkt.ptype)) and False)

    # every data packet of stream (core 3, b) is lost, and so are its copies' events
    env.router.drop_rules.append(lambda src, dst, pkt: src == EP_A and dst == EP_B
                                 and pkt.ptype == TYPE_DATA and pkt.header["core"] == failed_core)
    held = []
    if hold_skip:
        env.router.drop_rules.append(lambda src, dst, pkt: src == EP_A and pkt.ptype == TYPE_SKIP
                                     and not held and held.append(pkt) is None)
    env.scoreboard.error_ok.add(EP_B)
    env.offer_random(a, 30 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 6))
    env.offer_random(b, 30 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 6))
    start = env.cycle
    await env.wait_until(lambda: int(a.sig["irq"].value) == 1, 40000, "STREAM_FAIL interrupt")
    failed_at = env.cycle
    env.log.info(f"stream failed {failed_at - start} cycles after the first offer")

    status = await a.read(REG_INT_STATUS)
    assert status & INT_STREAM_FAIL, f"INT_STATUS {status:#x}"
    log = await read_log(a)
    assert [e[0] for e in log].count(CAUSE_RETRY_LIMIT) == 1, f"log {log}"
    env.log.info(f"RETRY_LIMIT entry {log}")
    failures = await a.read(REG_STAT + 4 * STAT_STREAM_FAILURES)
    assert failures == 1, f"STAT[37] reads {failures}"

    # later events of the stream are dropped and counted; the peer is not held back
    def lost_on_failed_stream():
        env.scoreboard.excuse(EP_B, lambda e: event_fields(e)["core"] == failed_source
                              and event_fields(e)["chip"] == a.model.chip)
        env.scoreboard.stream(EP_A, failed_core, EP_B).queue.clear()

    lost_on_failed_stream()
    env.offer_random(a, 60, [GROUP_TO_B], ahead=(2, 6), ports=[failed_core])
    await env.wait_offers()
    lost_on_failed_stream()
    released = len(env.scoreboard.delivered_ticks[EP_B])
    await env.cycles(3 * 400)
    skips_sent = control_seen.count((EP_A, TYPE_SKIP))
    assert len(env.scoreboard.delivered_ticks[EP_B]) >= released + 2, (
        f"b released {released} ticks before and none in 1,200 cycles after the failure, "
        f"{skips_sent} SKIPs from a on the wire")
    assert env.scoreboard.error_ticks[EP_B], "no tick of b carried the error flag after the SKIP"
    dropped = await a.read(REG_STAT + 4 * STAT_FAILED_STREAM_DROPS)
    assert dropped >= 60, f"STAT[38] reads {dropped}, 60 events offered to the failed stream"
    skips = await b.read(REG_STAT + 4 * STAT_SKIPS_RECEIVED)
    assert skips >= 1, f"STAT[40] of b reads {skips}"
    blog = await read_log(b)
    assert CAUSE_STREAM_SKIP in [e[0] for e in blog], f"log of b {blog}"

    # software clear with traffic running on the other cores; the stream carries events again
    del env.router.drop_rules[1:]
    others = [c for c in range(env.sizes.cores) if c != failed_core]
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 6), ports=others)
    await env.cycles(100)
    lost_on_failed_stream()
    await a.write(REG_STREAM_CLEAR, failed_core << (env.sizes.endpoints - 1).bit_length() | EP_B)
    await env.cycles(200)
    env.offer_random(a, 100, [GROUP_TO_B], ahead=(2, 6), ports=[failed_core])
    if hold_skip:
        # the first SKIP arrives after new packets of its stream: nothing moves back
        assert held, "no SKIP was held back"
        stream = env.scoreboard.stream(EP_A, failed_core, EP_B)
        await env.wait_until(lambda: len(stream.arrived) >= 3, 20000, "new packets of the cleared stream")
        inject(env, EP_A, EP_B, held[0])
    await env.drain()

    # the SKIP flags every bin not yet released when it is applied, and those only
    flagged = env.scoreboard.error_ticks[EP_B]
    late = [t for t in flagged if tick_sub(t, flagged[0]) > 64]
    assert not late, f"ticks flagged more than 64 ticks after the first flagged one {flagged[0]}: {late}"
    return env


@cocotb.test()
async def test_stream_failure(dut):
    await stream_failure_case(dut, seed=45)


@cocotb.test()
async def test_late_skip(dut):
    await stream_failure_case(dut, seed=49, hold_skip=True)


# stale acknowledgment across a reset

@cocotb.test()
async def test_stale_sack_after_reset(dut):
    env = await bring_up(dut, seed=47, layout=LAYOUT, period=300)
    a, b = env.a, env.b
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.wait_offers()
    await env.cycles(600)

    # hold back SACKs from b to a, reset both, then release the held ones into the new run
    held = deque()
    env.router.drop_rules.append(lambda src, dst, pkt: src == EP_B and pkt.ptype == TYPE_SACK
                                 and held.append(pkt) is None)
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.wait_offers()
    await env.cycles(400)
    assert held, "no SACK held back"
    env.router.drop_rules.clear()
    await env.restart(reset_cycles=20)
    await env.configure(epoch=7)
    env.start_ticks(4000, 300)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")

    # the first copies of the new packets that the stale SACKs name are lost, so only a
    # retransmission can deliver them, and a slot freed by a stale SACK loses its events
    named = {}
    for pkt in held:
        core = pkt.body["core"]
        named[core] = max(named.get(core, 0), min(pkt.body["seq"], 2))
    rules = [env.router.drop_data(EP_A, EP_B, core, seq) for core, top in named.items() for seq in range(top)]
    assert rules, f"the held SACKs name no sequence: {[str(p) for p in held]}"
    for core in named:
        env.offer_random(a, 40, [GROUP_TO_B], ahead=(2, 4), ports=[core])
    await env.wait_until(lambda: all(rule.cycles for rule in rules), 20000, "first copies dropped")

    stale = {id(pkt) for pkt in held}
    scoreboard = env.scoreboard
    env.router.on_arrived[:] = [lambda dst, pkt, time: None if id(pkt) in stale
                                else scoreboard.packet_arrived(dst, pkt, time), env.wire.packet_arrived,
                                lambda dst, pkt, time: None if id(pkt) in stale
                                else env.counters.packet_arrived(dst, pkt, time)]
    for pkt in held:
        inject(env, EP_B, EP_A, pkt)
    await env.drain()
    epoch_errors = await a.read(REG_STAT + 4 * 18)
    assert epoch_errors >= len(held), f"STAT[18] of a reads {epoch_errors}, {len(held)} stale SACKs"


# resync

GROUPS = {GROUP_TO_B: [EP_B], GROUP_TO_A: [EP_A], GROUP_TO_BOTH: [EP_A, EP_B]}
RESYNC_TICK_TIMEOUT = 2000
RESYNC_TC_RESEND = 256


def other_side(env, ep):
    return env.b if ep == EP_A else env.a


async def reset_one(env, side, reset_id, epoch, reset_cycles=20, peer_restarts=True):
    """Reset one instance while the other keeps running, and set it up again. With
    peer_restarts clear the other instance has never been up with it, so its request restarts
    nothing there and the tick-closes held there are kept."""
    env.in_reset = True
    side.sig["rst_n"].value = 0
    side.model = InstanceModel(env.sizes, local_ep=side.ep)
    side.tick_seen = False
    side.queues = [deque() for _ in range(env.sizes.cores)]
    side.valid = 0
    scoreboard = env.scoreboard
    scoreboard.endpoint_reset(side.ep, side.model, time=env.cycle)
    if not peer_restarts:
        scoreboard.close_cut_due.discard((side.ep, other_side(env, side.ep).ep))
    scoreboard.flagged_losses.update(env.sides)
    scoreboard.timeout_flags.update(env.sides)
    scoreboard.tick_timeout[side.ep] = 65536
    env.logs[side.ep] = []
    for _ in range(reset_cycles):
        await RisingEdge(env.dut.clk)
    side.sig["rst_n"].value = 1
    env.in_reset = False
    await side.write(REG_RESET_ID, reset_id)
    scoreboard.reset_ids[side.ep] = reset_id
    await set_timers(env, side, RESYNC_TICK_TIMEOUT, RESYNC_TC_RESEND)
    await side.configure([EP_A, EP_B], [EP_A, EP_B], epoch, GROUPS)
    scoreboard.request_opened(side.ep, epoch)


async def pair_up_bits(env):
    return [await s.read(REG_PAIR_UP_LO) for s in (env.a, env.b)]


async def pairs_up(env, epochs, limit=30000):
    """Wait until both instances show both pairs up, then check the pair epochs that the
    answer rule gives and start the exactly-once checks of the new run.

    epochs maps (x, y) to the pair epoch of x and y.
    """
    want = 1 << EP_A | 1 << EP_B
    for _ in range(limit // 100):
        up = await pair_up_bits(env)
        if all(bits & want == want for bits in up):
            break
        await env.cycles(100)
    else:
        raise AssertionError(f"pairs not up within {limit} cycles, PAIR_UP_LO a {up[0]:#x}, b {up[1]:#x}")
    wrong = []
    for pair in list(env.scoreboard.down):
        x, y = min(pair), max(pair)
        epoch = env.scoreboard.pair_up(x, y)
        if (x, y) in epochs and epoch != epochs[(x, y)]:
            wrong.append(f"pair ({x}, {y}) up at epoch {epoch}, expected {epochs[(x, y)]}")
    assert not wrong, "; ".join(wrong)
    await read_logs(env, env.logs)
    for src, dst in list(env.scoreboard.freed):
        causes = [e[:2] for e in env.logs[src]]
        if (CAUSE_RESYNC_LOSS, dst) in causes:
            env.scoreboard.resync_loss_logged(src, dst)
        elif (CAUSE_EP_SILENT, dst) in causes:
            env.scoreboard.silence_logged(src, dst)
    env.log.info(f"error logs (cause, id, tick) at the pairs up: {env.logs}")
    env.run_start = {ep: len(table) for ep, table in env.scoreboard.expected.items()}


async def check_resync(env, restarts):
    """Restart counts, and a RESYNC_LOSS record wherever a restart freed unacknowledged packets."""
    problems = list(getattr(env, "problems", []))
    await read_logs(env, env.logs)
    for ep, side in env.sides.items():
        count = await side.read(REG_STAT + 4 * STAT_PAIR_RESTARTS)
        if ep in restarts and count != restarts[ep]:
            problems.append(f"STAT[41] of {ep} reads {count}, expected {restarts[ep]}")
    new = {ep: len(table) - env.run_start[ep] for ep, table in env.scoreboard.expected.items()}
    env.log.info(f"copies accepted and delivered after the last resync {new}, "
                 f"RESYNC_LOSS owed by {sorted(env.scoreboard.loss_due)}")
    if not sum(new.values()):
        problems.append("no copy was accepted after the last resync")
    # a silence failure before the restart frees the slots itself
    for src, dst in env.scoreboard.loss_due:
        causes = [e[:2] for e in env.logs[src]]
        if (CAUSE_RESYNC_LOSS, dst) not in causes and (CAUSE_EP_SILENT, dst) not in causes:
            problems.append(f"{src} freed unacknowledged packets to {dst} at a restart and did not "
                            f"log RESYNC_LOSS, log {env.logs[src]}")
    # a restart may also free closed packets that were not sent yet
    scoreboard = env.scoreboard
    for src, dst in scoreboard.restarted - scoreboard.loss_due - scoreboard.loss_allowed:
        if (CAUSE_RESYNC_LOSS, dst) in [e[:2] for e in env.logs[src]]:
            problems.append(f"{src} logged RESYNC_LOSS for {dst}, but every packet it had sent to "
                            f"{dst} was acknowledged before its restart, log {env.logs[src]}")
    for (src, dst), (freed, lost) in sorted(env.scoreboard.resync_lost().items()):
        env.log.info(f"{src} held {freed} events to {dst} unacknowledged or unsent at a restart, "
                     f"{lost} of them never delivered")
    assert not problems, "; ".join(problems)


def log_handshake(env):
    """Log every resync message at the link port that sends it."""
    def resync_sent(src, pkt, cycle):
        if pkt.ptype in (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF) and not pkt.errors:
            env.log.info(f"{cycle} {pkt.name} {src}->{pkt.header['dst']} reset id "
                         f"{pkt.body['reset_id']:#x} epoch {pkt.body['new_epoch']}")

    env.router.on_sent.append(resync_sent)


def offer_both(env, per_core):
    env.offer_random(env.a, per_core * env.sizes.cores, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(1, 4))
    env.offer_random(env.b, per_core * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4))


async def start_pair(dut, seed):
    env = await bring_up(dut, seed=seed, layout=LAYOUT, period=400)
    env.logs = {ep: [] for ep in env.sides}
    env.problems = []
    for side in env.sides.values():
        await set_timers(env, side, RESYNC_TICK_TIMEOUT, RESYNC_TC_RESEND)
    await pairs_up(env, {})
    for side in env.sides.values():
        side.p_valid = 0.5
    return env


async def resync_case(dut, seed, victim=EP_B, both=False, drop=None, epochs=None):
    """A mid-tick reset of one instance, or of both, under traffic both ways, then a new run."""
    env = await start_pair(dut, seed)
    offer_both(env, 40)
    await env.cycles(1000 + 170)
    if drop:
        env.router.drop_rules.append(drop)

    kept = other_side(env, victim)
    resets = [reset_one(env, env.sides[victim], 0x21, 9)]
    if both:
        resets.append(reset_one(env, kept, 0x11, 4))
    tasks = [cocotb.start_soon(r) for r in resets]
    for task in tasks:
        await task
    await env.cycles(400)
    if not both:
        # checked at the end, so that a hang here does not hide the rest of the resync
        last = env.last_delivered(kept.ep)
        await env.cycles(3000)
        if env.last_delivered(kept.ep) == last:
            env.problems.append(f"{kept.ep} released nothing after tick {last} in 3,000 cycles "
                                f"while {victim} was reset")
    await pairs_up(env, epochs or {})
    if drop:
        env.router.drop_rules.remove(drop)
    offer_both(env, 30)
    return env


OWN_TRAFFIC_SILENCE = 500

# pair epochs by the answer rule: the side that kept state answers with its epoch plus one
ONE_SIDE_EPOCHS = {(EP_A, EP_B): 4, (EP_B, EP_B): 9}


@cocotb.test()
async def test_resync_one_side(dut):
    env = await resync_case(dut, seed=51, epochs=ONE_SIDE_EPOCHS)
    await env.drain()
    await check_resync(env, {EP_A: 1, EP_B: 0})
    assert (CAUSE_RESYNC_LOSS, EP_B) in [e[:2] for e in env.logs[EP_A]], f"log of a {env.logs[EP_A]}"


@cocotb.test()
async def test_resync_own_traffic(dut):
    """b reset under traffic: a's copies to itself, offered while b is down, are delivered
    exactly once, and a never fails itself."""
    env = await start_pair(dut, seed=77)
    a, b = env.a, env.b
    env.scoreboard.kept_own.add(EP_A)
    # TICK_TIMEOUT is 2,000 here, so the silence timer keeps the ratio of the reset values
    await set_timers(env, a, silence=OWN_TRAFFIC_SILENCE)
    own_closes = []

    def own_close(dst, pkt, time):
        if dst == EP_A and not pkt.errors and pkt.ptype == TYPE_TCLOSE and pkt.header["src"] == EP_A:
            own_closes.append((time, pkt.body["tick"]))

    env.router.on_arrived.append(own_close)
    offer_both(env, 40)
    await env.cycles(1000 + 170)
    reset_at = env.cycle
    await reset_one(env, b, 0x21, 9)
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_A], ahead=(1, 4))
    await pairs_up(env, ONE_SIDE_EPOCHS)
    up_at = env.cycle
    offer_both(env, 20)

    problems = []
    try:
        await env.drain()
    except AssertionError as error:
        problems.append(str(error))
    env.logs[EP_A] += await read_log(a)
    own_fail = [e for e in env.logs[EP_A] if e[:2] == (CAUSE_PEER_TIMEOUT, EP_A)]
    if own_fail:
        problems.append(f"a failed itself by TICK_TIMEOUT, records (cause, id, tick) {own_fail}")
    arrivals = [time for time, _ in own_closes if reset_at <= time <= up_at]
    edges = [reset_at] + arrivals + [up_at]
    gap = max(later - earlier for earlier, later in zip(edges, edges[1:]))
    env.log.info(f"b reset at cycle {reset_at}, pairs up by cycle {up_at}, {len(arrivals)} tick-closes "
                 f"of a to itself in between, longest gap {gap} cycles, ticks flagged at a "
                 f"{env.scoreboard.error_ticks[EP_A]}")
    assert not problems, "; ".join(problems)


def drop_first(ptype, count):
    """Drop the first count messages of a type between a and b; each instance also runs a
    handshake with itself, whose messages pass."""
    lost = [0]

    def rule(src, dst, pkt):
        if pkt.ptype == ptype and src != dst and lost[0] < count:
            lost[0] += 1
            return True
        return False

    return rule, lost


async def lost_message_case(dut, seed, ptype, name):
    rule, lost = drop_first(ptype, 2)
    env = await resync_case(dut, seed=seed, drop=rule, epochs=ONE_SIDE_EPOCHS)
    await env.drain()
    assert lost[0] == 2, f"no {name} was dropped"
    await check_resync(env, {EP_A: 1, EP_B: 0})


@cocotb.test()
async def test_resync_lost_ack(dut):
    await lost_message_case(dut, 53, TYPE_RS_ACK, "RS_ACK")


@cocotb.test()
async def test_resync_lost_conf(dut):
    await lost_message_case(dut, 55, TYPE_RS_CONF, "RS_CONF")


@cocotb.test()
async def test_resync_both_reset(dut):
    """Both reset together: the requests cross, b answers first, both take b's EPOCH, no restart."""
    env = await resync_case(dut, seed=57, both=True,
                            epochs={(EP_A, EP_B): 9, (EP_A, EP_A): 4, (EP_B, EP_B): 9})
    await env.drain()
    await check_resync(env, {EP_A: 0, EP_B: 0})


@cocotb.test()
async def test_resync_second_reset(dut):
    """a reset, resync, traffic, then a reset again with a new reset id: b restarts again."""
    env = await resync_case(dut, seed=59, victim=EP_A, epochs={(EP_A, EP_B): 4, (EP_A, EP_A): 9})
    await env.cycles(600)
    await reset_one(env, env.a, 0x22, 5)
    await pairs_up(env, {(EP_A, EP_B): 5, (EP_A, EP_A): 5})
    offer_both(env, 30)
    await env.drain()
    await check_resync(env, {EP_B: 2})


@cocotb.test()
async def test_resync_two_resets_half_up(dut):
    """Both sides reset in turn while the other still awaits a confirmation: the pair comes up."""
    env = PairEnv(dut, seed=61, layout=LAYOUT)
    env.logs = {ep: [] for ep in env.sides}
    await env.start()
    a, b = env.a, env.b

    # a's confirmations are lost, so b still waits for one when a is reset
    def no_conf(src, dst, pkt):
        return src == EP_A and pkt.ptype == TYPE_RS_CONF

    env.router.drop_rules.append(no_conf)
    await env.configure()
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    for _ in range(100):
        up = await pair_up_bits(env)
        if up[0] >> EP_B & 1:
            break
        await env.cycles(100)
    assert up[0] >> EP_B & 1 and not up[1] >> EP_A & 1, f"PAIR_UP_LO a {up[0]:#x}, b {up[1]:#x}"

    env.router.drop_rules.remove(no_conf)
    await reset_one(env, a, 0x31, 6)
    for _ in range(100):
        up = await pair_up_bits(env)
        if up[1] >> EP_A & 1:
            break
        await env.cycles(100)
    assert up[1] >> EP_A & 1, f"b not up with a after a's reset, PAIR_UP_LO b {up[1]:#x}"
    await reset_one(env, b, 0x41, 1)
    await pairs_up(env, {(EP_A, EP_B): 5, (EP_A, EP_A): 6, (EP_B, EP_B): 1})

    offer_both(env, 20)
    await env.drain()
    await check_resync(env, {EP_A: 1, EP_B: 0})


async def stale_data_case(dut, seed, epoch, pair_epoch):
    """The resync model's stale-data case: data from before b's reset arrives after the new
    handshake and must be dropped by its epoch."""
    env = PairEnv(dut, seed=seed, layout=LAYOUT)
    env.logs = {ep: [] for ep in env.sides}
    await env.start()
    a, b = env.a, env.b

    # b's confirmations never reach a, so a is not up when b is reset; b's data is held
    held = []

    def no_conf(src, dst, pkt):
        return src == EP_B and pkt.ptype == TYPE_RS_CONF

    def hold_data(src, dst, pkt):
        return src == EP_B and dst == EP_A and pkt.ptype == TYPE_DATA and held.append(pkt) is None

    env.router.drop_rules += [no_conf, hold_data]
    await env.configure(epoch=3)
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    for _ in range(100):
        up = await pair_up_bits(env)
        if up[1] >> EP_A & 1:
            break
        await env.cycles(100)
    assert up[1] >> EP_A & 1 and not up[0] >> EP_B & 1, f"PAIR_UP_LO a {up[0]:#x}, b {up[1]:#x}"
    env.offer_random(b, 10 * env.sizes.cores, [GROUP_TO_A], ahead=(1, 4))
    await env.wait_until(lambda: held, 5000, "a data packet of b held")

    env.router.drop_rules.clear()
    await reset_one(env, b, 0x51, epoch)
    await pairs_up(env, {(EP_A, EP_B): pair_epoch, (EP_B, EP_B): epoch})

    # the held packets arrive ahead of b's first packets of the new run
    scoreboard = env.scoreboard
    for pkt in held:
        inject(env, EP_B, EP_A, pkt)
    await env.cycles(100)
    env.offer_random(b, 20 * env.sizes.cores, [GROUP_TO_A], ahead=(2, 4))
    await env.drain()
    taken = [e for pkt in held for e in pkt.events if scoreboard.optional[EP_A].get(e)]
    assert not taken, f"{len(taken)} events of the held packets delivered, first {taken[0]:#018x}"
    epoch_errors = await a.read(REG_STAT + 4 * 18)
    assert epoch_errors >= len(held), f"STAT[18] of a reads {epoch_errors}, {len(held)} stale packets"
    await check_resync(env, {EP_A: 0})


@cocotb.test()
async def test_resync_stale_data(dut):
    """b is reset with the same EPOCH: a still awaits b's confirmation on that epoch, so it
    answers on the next one."""
    await stale_data_case(dut, seed=69, epoch=3, pair_epoch=4)


@cocotb.test()
async def test_resync_stale_data_new_epoch(dut):
    await stale_data_case(dut, seed=75, epoch=5, pair_epoch=5)


# the wrap cases: an old packet is taken into the new run when the new pair epoch equals its
# epoch, which the specification allows after both sides were reset, after two resets of its
# sender, and after a RESYNC write while a confirmation was awaited

HELD_PORTS = list(range(4))
STAT_PACKETS_ACCEPTED = 21


async def send_in_held(env, receiver, held):
    """Put the held packets back into the network; returns the rise of STAT[18] and STAT[21]
    of the receiver."""
    side = env.sides[receiver]
    before = [await side.read(REG_STAT + 4 * i) for i in (STAT_EPOCH_ERRORS, STAT_PACKETS_ACCEPTED)]
    for pkt in held:
        inject(env, pkt.header["src"], receiver, pkt)
    await env.cycles(300)
    after = [await side.read(REG_STAT + 4 * i) for i in (STAT_EPOCH_ERRORS, STAT_PACKETS_ACCEPTED)]
    return after[0] - before[0], after[1] - before[1]


async def old_epoch_case(dut, seed, victim, epochs, first_epoch=None, resync_in_reset=False):
    """The victim's confirmations are lost, so only the victim is up, and its data to the other
    side is held. The victim is reset once with first_epoch while the confirmations are still
    lost, or the other side writes RESYNC while the victim is in reset, and the victim then
    comes back with the EPOCH of the held packets. The held packets are sent in after the
    handshake: the answer rule gives their epoch, so they are taken into the new run."""
    env = PairEnv(dut, seed=seed, layout=LAYOUT)
    env.logs = {ep: [] for ep in env.sides}
    await env.start()
    sender = env.sides[victim]
    waiter = other_side(env, victim)
    held = []

    def no_conf(src, dst, pkt):
        return src == victim and dst == waiter.ep and pkt.ptype == TYPE_RS_CONF

    def hold_data(src, dst, pkt):
        return (src == victim and dst == waiter.ep and pkt.ptype == TYPE_DATA
                and held.append(pkt) is None)

    async def wait_half_up():
        for _ in range(100):
            up = await pair_up_bits(env)
            bits = {EP_A: up[0], EP_B: up[1]}
            if bits[victim] >> waiter.ep & 1:
                break
            await env.cycles(100)
        assert bits[victim] >> waiter.ep & 1 and not bits[waiter.ep] >> victim & 1, (
            f"PAIR_UP_LO a {up[0]:#x}, b {up[1]:#x}")

    env.router.drop_rules += [no_conf, hold_data]
    await env.configure(epoch=3)
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    await wait_half_up()
    group = GROUP_TO_A if waiter.ep == EP_A else GROUP_TO_B
    env.offer_random(sender, 10 * len(HELD_PORTS), [group], ahead=(1, 4), ports=HELD_PORTS)
    await env.wait_until(lambda: held, 5000, f"a data packet of {victim} held")
    await env.wait_offers()
    await env.cycles(400)
    env.router.drop_rules.remove(hold_data)
    old_epoch = held[0].header["epoch"]

    async def reset_victim(reset_id, epoch):
        await reset_one(env, sender, reset_id, epoch, peer_restarts=False)

    if first_epoch is not None:
        await reset_victim(0x50, first_epoch)
        await wait_half_up()
    env.router.drop_rules.clear()
    if resync_in_reset:
        reset = cocotb.start_soon(reset_victim(0x51, old_epoch))
        await env.cycles(40)
        await waiter.write(REG_RESET_ID, 0x61)
        env.scoreboard.reset_ids[waiter.ep] = 0x61
        await waiter.write(REG_RESYNC, victim)
        await reset
    else:
        await reset_victim(0x51, old_epoch)
    await pairs_up(env, epochs)

    dropped, accepted = await send_in_held(env, waiter.ep, held)
    distinct = {(pkt.header["core"], pkt.header["seq"]) for pkt in held}
    env.log.info(f"{len(held)} held packets ({len(distinct)} distinct) of epoch {old_epoch} sent in: "
                 f"STAT[18] of {waiter.ep} rose by {dropped}, STAT[21] by {accepted}")
    assert dropped == 0 and accepted == len(distinct), (
        f"held packets of epoch {old_epoch} at pair epoch {epochs[(EP_A, EP_B)]}: STAT[18] rose by "
        f"{dropped}, STAT[21] by {accepted}, {len(distinct)} distinct packets")

    # the streams of the held packets now expect later sequences than the sender's, so the new
    # run uses the other cores
    others = [c for c in range(env.sizes.cores) if c not in HELD_PORTS]
    env.offer_random(sender, 20 * len(others), [group], ahead=(2, 4), ports=others)
    await env.drain()
    await check_resync(env, {waiter.ep: 0})


@cocotb.test()
async def test_resync_old_epoch_two_resets(dut):
    """b's data of epoch 3 is held; b is reset with EPOCH 5 while a awaits its confirmation,
    and again with EPOCH 3 while a awaits the one on 5: a answers on 3."""
    await old_epoch_case(dut, seed=89, victim=EP_B, first_epoch=5,
                         epochs={(EP_A, EP_B): 3, (EP_B, EP_B): 3})


@cocotb.test()
async def test_resync_old_epoch_resync_write(dut):
    """a's data of epoch 3 is held while b awaits a's confirmation; b writes RESYNC while a is
    in reset, so b's own request is open when a's new one arrives, and b answers on its EPOCH 3."""
    await old_epoch_case(dut, seed=91, victim=EP_A, resync_in_reset=True,
                         epochs={(EP_A, EP_B): 3, (EP_A, EP_A): 3})


async def hold_first_packet(env, core):
    """Every copy of b's first packet on a core is kept from a while old_run[0] is set, ten
    events 50 ticks ahead. Returns the held copies and old_run."""
    held, old_run = [], [True]

    def hold(src, dst, pkt):
        if src == EP_B and dst == EP_A and pkt.ptype == TYPE_DATA and pkt.header["core"] == core:
            if not held:
                held.append(pkt)
            return old_run[0]
        return False

    env.router.drop_rules.append(hold)
    env.offer_random(env.b, 10, [GROUP_TO_A], ahead=(50, 50), ports=[core])
    await env.wait_until(lambda: held, 5000, f"b's packet on core {core} held")
    assert held[0].header["seq"] == 0, f"held {held[0]}"
    return held, old_run


@cocotb.test()
async def test_resync_old_epoch_both_reset(dut):
    """b's first packet on a core is held during the first run; both instances are reset and b
    comes back with the EPOCH of that run, a with another: the pair takes b's, and a takes the
    held copy into the new run."""
    env = await start_pair(dut, seed=87)
    a, b = env.a, env.b
    scoreboard = env.scoreboard
    core = 7
    others = [c for c in range(env.sizes.cores) if c != core]
    held, old_run = await hold_first_packet(env, core)
    env.offer_random(a, 10 * env.sizes.cores, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(1, 4))
    env.offer_random(b, 10 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4), ports=others)
    await env.cycles(600)

    old_run[0] = False
    old_epoch = held[0].header["epoch"]
    resets = [cocotb.start_soon(reset_one(env, a, 0x12, (old_epoch + 1) % 16)),
              cocotb.start_soon(reset_one(env, b, 0x22, old_epoch))]
    for task in resets:
        await task
    await pairs_up(env, {(EP_A, EP_B): old_epoch, (EP_A, EP_A): (old_epoch + 1) % 16,
                         (EP_B, EP_B): old_epoch})
    dropped, accepted = await send_in_held(env, EP_A, held)
    env.log.info(f"held copy of epoch {old_epoch} sent in after both resets: STAT[18] of a rose "
                 f"by {dropped}, STAT[21] by {accepted}")
    assert (dropped, accepted) == (0, 1), (
        f"held copy at its own pair epoch {old_epoch}: STAT[18] of a rose by {dropped}, STAT[21] "
        f"by {accepted}")

    # b's first packet of the new run on the core is a duplicate at a, so its events are lost
    env.offer_random(b, 10, [GROUP_TO_A], ahead=(2, 4), ports=[core])
    await env.wait_offers()
    stale = set(held[0].events)
    shadowed = {e for e, n in scoreboard.expected[EP_A].items()
                if n == 0 and event_source(e) == EP_B and e not in stale
                and event_fields(e)["core"] & 0x1F == core}
    scoreboard.excuse(EP_A, lambda e: e in shadowed)
    scoreboard.stream(EP_B, core, EP_A).queue.clear()
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(1, 4))
    env.offer_random(b, 20 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4), ports=others)
    await env.drain()
    await check_resync(env, {EP_A: 0, EP_B: 0})


@cocotb.test()
async def test_resync_software_crossing(dut):
    """Both instances write RESYNC for each other at once under traffic: the requests cross,
    each side restarts once, and both take the pair epoch plus one."""
    env = await start_pair(dut, seed=71)
    offer_both(env, 40)
    await env.cycles(1000 + 170)

    await env.a.write(REG_RESET_ID, 0x61)
    await env.b.write(REG_RESET_ID, 0x71)
    env.scoreboard.reset_ids.update({EP_A: 0x61, EP_B: 0x71})
    env.scoreboard.pair_restarted(EP_A, EP_B, time=env.cycle)
    env.scoreboard.flagged_losses.update(env.sides)
    env.scoreboard.timeout_flags.update(env.sides)
    log_handshake(env)
    env.log.info(f"RESYNC writes start at cycle {env.cycle}")
    writes = [cocotb.start_soon(side.write(REG_RESYNC, other_side(env, side.ep).ep))
              for side in (env.a, env.b)]
    for write in writes:
        await write
    await pairs_up(env, {(EP_A, EP_B): 4})
    offer_both(env, 30)
    await env.drain()
    await check_resync(env, {EP_A: 1, EP_B: 1})


@cocotb.test()
async def test_resync_late_request(dut):
    """A copy of a's request from before its last reset arrives after the next handshake and is
    ignored; a repeat of the current request is answered again without a restart."""
    held, last = [], []

    def hold_first_request(src, dst, pkt):
        if src == EP_A and dst == EP_B and pkt.ptype == TYPE_RS_REQ and not held:
            held.append(pkt)
            return True
        return False

    env = await resync_case(dut, seed=73, victim=EP_A, drop=hold_first_request,
                            epochs={(EP_A, EP_B): 4, (EP_A, EP_A): 9})
    assert held and held[0].body["reset_id"] == 0x21, f"held {[str(p) for p in held]}"

    def requests_and_answers(src, pkt, time):
        if pkt.errors:
            return
        if src == EP_A and pkt.header["dst"] == EP_B and pkt.ptype == TYPE_RS_REQ:
            last[:] = [pkt]
        if src == EP_B and pkt.header["dst"] == EP_A and pkt.ptype == TYPE_RS_ACK:
            answers.append(time)

    answers = []
    env.router.on_sent.append(requests_and_answers)
    await env.cycles(600)
    await reset_one(env, env.a, 0x22, 5)
    await pairs_up(env, {(EP_A, EP_B): 5, (EP_A, EP_A): 5})
    assert last and last[0].body["reset_id"] == 0x22, "no request of a's second reset seen"

    # late copy first, then a repeat of the current request, each with traffic running
    answers.clear()
    offer_both(env, 20)
    inject(env, EP_A, EP_B, held[0])
    await env.cycles(400)
    late = len(answers)
    inject(env, EP_A, EP_B, last[0])
    await env.cycles(400)
    offer_both(env, 20)
    await env.drain()
    up = await pair_up_bits(env)
    want = 1 << EP_A | 1 << EP_B
    assert all(bits & want == want for bits in up), f"PAIR_UP_LO a {up[0]:#x}, b {up[1]:#x}"
    assert late == 0, f"b answered the late copy of reset id 0x21 ({late} RS_ACKs)"
    assert len(answers) == 1, f"b answered the repeated request with {len(answers)} RS_ACKs"
    await check_resync(env, {EP_A: 0, EP_B: 2})




@cocotb.test()
async def test_resync_epoch_wrap(dut):
    """A data packet of b held in the link while a restarts the pair by RESYNC 16 times: a copy
    sent in after 15 restarts is dropped by the epoch check, and one sent in after the 16th,
    when the pair epoch has come round to its epoch, is taken into the new run."""
    env = await start_pair(dut, seed=79)
    a, b = env.a, env.b
    scoreboard = env.scoreboard
    scoreboard.flagged_losses.update(env.sides)
    scoreboard.timeout_flags.update(env.sides)
    core = 7
    others = [c for c in range(env.sizes.cores) if c != core]

    # acknowledgments of a for the stream (b, core), as (cycle, next expected sequence)
    acks = []

    def ack_of_core(src, pkt, time):
        if src != EP_A or pkt.errors or pkt.header["dst"] != EP_B:
            return
        if pkt.ptype == TYPE_SACK and pkt.body["core"] == core:
            acks.append((time, pkt.body["seq"]))
        elif pkt.ptype == TYPE_DATA and pkt.header["ack_valid"] and pkt.header["ack_core"] == core:
            acks.append((time, pkt.header["ack_seq"]))

    env.router.on_sent.append(ack_of_core)
    held, old_run = await hold_first_packet(env, core)
    stale_events = list(held[0].events)
    stale_epoch = held[0].header["epoch"]

    async def restart(number):
        epoch = (stale_epoch + number) % 16
        await a.write(REG_RESET_ID, 0x80 + number)
        scoreboard.reset_ids[EP_A] = 0x80 + number
        scoreboard.pair_down(EP_A, EP_B, cleared={EP_A}, time=env.cycle)
        scoreboard.close_epoch[(EP_B, EP_A)] = epoch
        await a.write(REG_RESYNC, EP_B)
        await env.wait_until(lambda: (EP_A, EP_B) not in scoreboard.restart_due, 2000,
                             f"request {number} of a")
        await pairs_up(env, {(EP_A, EP_B): epoch})
        old_run[0] = False

    async def send_in_copy():
        before = await a.read(REG_STAT + 4 * STAT_EPOCH_ERRORS)
        first_ack = len(acks)
        inject(env, EP_B, EP_A, held[0])
        await env.cycles(300)
        after = await a.read(REG_STAT + 4 * STAT_EPOCH_ERRORS)
        return after - before, [seq for _, seq in acks[first_ack:]]

    started = env.cycle
    for number in range(1, 16):
        await restart(number)
    dropped, taken = await send_in_copy()
    assert dropped >= 1 and not any(taken), (
        f"copy at pair epoch {(stale_epoch + 15) % 16}, its own {stale_epoch}: STAT[18] of a rose by "
        f"{dropped}, a acknowledged {taken} for the stream")
    await restart(16)
    dropped, taken = await send_in_copy()
    env.log.info(f"16 restarts in {env.cycle - started} cycles; copy at the same pair epoch "
                 f"{stale_epoch}: STAT[18] of a rose by {dropped}, a acknowledged {taken}")
    assert any(taken), (f"the copy at pair epoch {stale_epoch} was not taken into the new run, "
                        f"STAT[18] of a rose by {dropped}")

    # b's first packet of the new run on the core has the sequence that the old copy took
    env.offer_random(b, 10, [GROUP_TO_A], ahead=(2, 4), ports=[core])
    await env.wait_offers()
    shadowed = [e for e, n in scoreboard.expected[EP_A].items()
                if n == 0 and event_source(e) == EP_B and e not in stale_events]
    scoreboard.excuse(EP_A, lambda e: e in set(shadowed))
    scoreboard.stream(EP_B, core, EP_A).queue.clear()
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(1, 4))
    env.offer_random(b, 20 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4), ports=others)
    await env.drain()
    stale_tick = event_tick(stale_events[0])
    await env.wait_until(lambda: env.last_delivered(EP_A) is not None
                         and tick_at_or_after(env.last_delivered(EP_A), stale_tick), 20000,
                         f"release of tick {stale_tick} at a")
    stale_delivered = sum(scoreboard.optional[EP_A].get(e, 0) for e in stale_events)
    new_delivered = sum(scoreboard.optional[EP_A].get(e, 0) for e in shadowed)
    env.log.info(f"events of the old copy delivered {stale_delivered} of {len(stale_events)}, "
                 f"b's next events on the core delivered {new_delivered} of {len(shadowed)}")
    await check_resync(env, {EP_A: 16, EP_B: 16})


# error log and interrupt masks

async def irq_after_write(env, side):
    """irq_o at the end of the cycle after the write's access phase ends.

    A write returns before the edge that ends its access phase, and a value read after a clock
    edge is the one from before that edge, so the second edge is followed by ReadOnly.
    """
    await env.cycles(2)
    await ReadOnly()
    return int(side.sig["irq"].value)


@cocotb.test()
async def test_log_overflow_and_masks(dut):
    env = await bring_up(dut, seed=63, layout=LAYOUT, period=400)
    a = env.a
    port = 2

    # 20 events with an empty bitmap, one at a time, so that no two reports share a cycle
    ids = []
    for k in range(20):
        a.queues[port].append(a.new_event(GROUP_EMPTY, 2, env.rng, core_neuron=k))
        ids.append((port << 7) | GROUP_EMPTY)
        await env.wait_until(lambda: not a.queues[port] and not a.valid >> port & 1, 2000, "offer taken")
        await env.cycles(40)
    assert a.model.empty_maps == 20, f"model counts {a.model.empty_maps} empty bitmaps"

    status = await a.read(REG_LOG_STATUS)
    assert (status & 0x1F, status >> 8 & 0xFF) == (16, 4), (
        f"LOG_STATUS entries {status & 0x1F}, overflow {status >> 8 & 0xFF}, expected 16 and 4")
    pending = await a.read(REG_INT_STATUS)
    assert pending & (INT_ERROR_LOGGED | INT_LOG_OVERFLOW) == INT_ERROR_LOGGED | INT_LOG_OVERFLOW, (
        f"INT_STATUS {pending:#x}")
    log = await read_log(a)
    assert [e[:2] for e in log] == [(CAUSE_EMPTY_MAP, i) for i in ids[:16]], f"log {log}"
    assert await a.read(REG_LOG_STATUS) & 0x1F == 0

    # irq_o follows INT_ENABLE and INT_STATUS one cycle later
    assert int(a.sig["irq"].value) == 0, "irq_o high with INT_ENABLE clear"
    await a.write(REG_INT_ENABLE, INT_LOG_OVERFLOW)
    assert await irq_after_write(env, a) == 1, "irq_o low with LOG_OVERFLOW pending and enabled"
    await a.write(REG_INT_ENABLE, INT_TICK_ERROR)
    assert await irq_after_write(env, a) == 0, "irq_o high with only a clear bit enabled"
    await a.write(REG_INT_ENABLE, 0xFF)
    await a.write(REG_INT_STATUS, pending & ~INT_LOG_OVERFLOW)
    assert await irq_after_write(env, a) == 1, "irq_o low with LOG_OVERFLOW still pending"
    assert await a.read(REG_INT_STATUS) == INT_LOG_OVERFLOW, "W1C cleared more or less than written"
    await a.write(REG_INT_STATUS, INT_LOG_OVERFLOW)
    assert await irq_after_write(env, a) == 0, "irq_o high after every status bit was cleared"
    await env.drain()
    await env.check_counters()


# memory errors

MEMORIES = ["MCAST", "RETX_DATA", "RETX_DESC", "SEND_CTX", "WHEEL_HD", "WHEEL_NX", "RX_CTX",
            "TICK_REQ", "ROB_DATA", "ROB_LINK"]


@cocotb.test()
async def test_ecc_single_bit(dut):
    """One corrected flip in each memory under traffic: nothing is lost, flagged or logged."""
    env = await bring_up(dut, seed=65, layout=LAYOUT, period=400)
    a, b = env.a, env.b
    for side in (a, b):
        side.p_valid = 0.3
    missing = []
    for mem, name in enumerate(MEMORIES):
        side = a if mem % 2 == 0 else b
        before = await side.read(REG_STAT + 4 * STAT_ECC_CORRECTED)
        await side.write(REG_ECC_INJECT, mem)
        armed = await side.read(REG_ECC_INJECT)
        assert armed & 0x11F == 0x100 | mem, f"{name}: ECC_INJECT reads {armed:#x} after the write"
        if name == "MCAST":
            # the next table write takes the flip; the same bitmap is written again
            await side.write(REG_TBL_DATA_LO, 1 << EP_B)
            await side.write(REG_TBL_DATA_HI, 0)
            await side.write(REG_TBL_ADDR, GROUP_TO_B)
            await side.write(REG_TBL_CMD, 1)
        env.offer_random(a, 10 * env.sizes.cores, [GROUP_TO_B, GROUP_TO_BOTH], ahead=(1, 4))
        env.offer_random(b, 10 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4))
        for _ in range(60):
            if not await side.read(REG_ECC_INJECT) & 0x100:
                break
            await env.cycles(100)
        else:
            missing.append(f"{name}: still armed after 6,000 cycles of traffic")
            continue
        await env.wait_offers()
        await env.cycles(3000)
        after = await side.read(REG_STAT + 4 * STAT_ECC_CORRECTED)
        if after == before:
            missing.append(f"{name}: STAT[24] did not move")
    await env.drain()
    for side in (a, b):
        pending = await side.read(REG_INT_STATUS)
        if not pending & INT_ECC_CORR or pending & (INT_ECC_UNCORR | INT_ERROR_LOGGED):
            missing.append(f"{side.ep}: INT_STATUS {pending:#x}")
        uncorrected = await side.read(REG_STAT + 4 * STAT_ECC_UNCORRECTED)
        if uncorrected:
            missing.append(f"{side.ep}: STAT[25] reads {uncorrected}")
    # STAT[24] moves by one on every read of a flipped word, so it is checked above
    await env.check_counters(overrides={ep: {STAT_ECC_CORRECTED: None} for ep in env.sides})
    assert not missing, "; ".join(missing)


@cocotb.test()
async def test_ecc_double_bit_retx_data(dut):
    """A double flip in a retransmit row fails the stream of the slot; the peer drops the packet by CRC."""
    env = await bring_up(dut, seed=67, layout=LAYOUT, period=400)
    a, b = env.a, env.b
    await b.write(REG_TICK_TIMEOUT, 1 << 23)
    await a.write(REG_INT_ENABLE, INT_ECC_UNCORR | INT_STREAM_FAIL)
    env.scoreboard.error_ok.add(EP_B)
    env.router.bad_allowed = True
    scoreboard = env.scoreboard
    def sent(src, pkt, time):
        if not pkt.errors:
            scoreboard.packet_sent(src, pkt, time)
            return
        # the damaged packet still takes its sequence and carries its events
        h = pkt.header
        stream = scoreboard.stream(src, h["core"], h["dst"])
        stream.acks.close()
        stream.next_new += 1
        for _ in range(min(h["nevents"], len(stream.queue))):
            stream.queue.popleft()

    env.router.on_sent[:] = [env.wire.packet_sent, sent, env._count_flits, env.counters.packet_sent]
    await a.write(REG_ECC_INJECT, 1 | 0x10)
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5))
    await env.wait_until(lambda: int(a.sig["irq"].value) == 1, 20000, "ECC_UNCORR or STREAM_FAIL")
    await env.cycles(200)

    pending = await a.read(REG_INT_STATUS)
    assert pending & INT_ECC_UNCORR and pending & INT_STREAM_FAIL, f"INT_STATUS {pending:#x}"
    log = await read_log(a)
    retx = [e for e in log if e[0] == CAUSE_RETX_ECC]
    assert len(retx) == 1, f"log of a {log}"
    bits = (env.sizes.endpoints - 1).bit_length()
    core, dst = retx[0][1] >> bits, retx[0][1] & ((1 << bits) - 1)
    assert dst == EP_B and core < env.sizes.cores, f"RETX_ECC id {retx[0][1]:#x}"
    source = a.model.source_core(core)

    def lost_on_stream():
        env.scoreboard.excuse(EP_B, lambda e: event_fields(e)["core"] == source)
        env.scoreboard.stream(EP_A, core, EP_B).queue.clear()

    lost_on_stream()
    uncorrected = await a.read(REG_STAT + 4 * STAT_ECC_UNCORRECTED)
    assert uncorrected >= 1, f"STAT[25] of a reads {uncorrected}"
    env.offer_random(a, 20 * env.sizes.cores, [GROUP_TO_B], ahead=(2, 5))
    await env.wait_offers()
    lost_on_stream()
    await env.drain()
    crc = await b.read(REG_STAT + 4 * 11)
    assert crc == env.router.bad_seen >= 1, (
        f"STAT[11] of b reads {crc}, {env.router.bad_seen} damaged packets on the wire")

