import random

import cocotb

from dv.env.network import ChannelFaults
from dv.env.pair_env import (
    ALL_GROUPS,
    EP_A,
    EP_B,
    GROUP_TO_A,
    GROUP_TO_B,
    GROUP_TO_BOTH,
    REG_PAIR_UP_LO,
    REG_STAT,
    PairEnv,
    bring_up,
)
from dv.model.codec import (TYPE_DATA, TYPE_RS_ACK, TYPE_RS_CONF, TYPE_RS_REQ, TYPE_SACK, TYPE_SKIP,
                            TYPE_TCLOSE, VC_CTRL, encode_ctrl)

from cocotb_top_fail import (
    REG_RESET_ID,
    REG_RESYNC,
    RESYNC_TC_RESEND,
    RESYNC_TICK_TIMEOUT,
    STAT_PAIR_RESTARTS,
    check_resync,
    pairs_up,
    reset_one,
    set_timers,
)

REG_ACK_CTRL = 0x034
ACK_AGE_RESET = 128


def rule_checks(env):
    scoreboard = env.scoreboard
    scoreboard.close_rules = True
    scoreboard.restart_rules = True
    scoreboard.rules_deferred = True


async def start_checked(env):
    """Timers and logs of the resync cases, with both rule checks on."""
    env.logs = {ep: [] for ep in env.sides}
    env.problems = []
    for side in env.sides.values():
        await set_timers(env, side, RESYNC_TICK_TIMEOUT, RESYNC_TC_RESEND)
    await pairs_up(env, {})
    rule_checks(env)


async def settle(env, restarts=None):
    """Drain, then report the rule failures ahead of whatever else failed."""
    problems = []
    try:
        await env.drain()
        if restarts:
            await check_resync(env, restarts)
    except AssertionError as error:
        problems.append(str(error))
    scoreboard = env.scoreboard
    env.log.info(f"tick-closes sent {sum(len(c) for c in scoreboard.sent_closes.values())}, "
                 f"cores judged {scoreboard.close_cores_judged}")
    if scoreboard.close_rules and not scoreboard.close_cores_judged:
        problems.append("the tick-close check judged no core")
    rules = scoreboard.rule_failures
    if rules:
        problems.insert(0, f"{len(rules)} rule failures, first at cycle {rules[0][0]}: {rules[0][1]}")
    assert not problems, "; ".join(problems)


def drop_stale(env):
    """Lose every packet that the restart check failed, so that a case goes on to the rule it
    is written for."""
    scoreboard = env.scoreboard
    env.router.drop_rules.append(lambda src, dst, pkt: id(pkt) in scoreboard.stale_packets)


def excuse_restarts(env):
    env.scoreboard.flagged_losses.update(env.sides)
    env.scoreboard.timeout_flags.update(env.sides)


async def resync_write(env, side, peer, reset_id):
    """RESET_ID and then RESYNC for one pair at one side; returns the new pair epoch."""
    scoreboard = env.scoreboard
    epoch = (scoreboard.pair_epochs[frozenset((side.ep, peer))] + 1) % 16
    await side.write(REG_RESET_ID, reset_id)
    scoreboard.reset_ids[side.ep] = reset_id
    scoreboard.pair_down(side.ep, peer, cleared={side.ep}, time=env.cycle)
    scoreboard.close_epoch[(peer, side.ep)] = epoch
    await side.write(REG_RESYNC, peer)
    return epoch


async def resync_up(env, side, peer, epoch):
    await env.wait_until(lambda: (side.ep, peer) not in env.scoreboard.restart_due, 4000,
                         f"request of {side.ep}")
    await pairs_up(env, {(min(side.ep, peer), max(side.ep, peer)): epoch})


def arrivals(env, src, dst, ptype=TYPE_DATA):
    """Cycles at which packets of a type from src reach the port of dst."""
    seen = []

    def arrived(to, pkt, time):
        if to == dst and not pkt.errors and pkt.ptype == ptype and pkt.header["src"] == src:
            seen.append(time)

    env.router.on_arrived.append(arrived)
    return seen


def sent_packets(env, src, dst):
    """(cycle, packet) of every intact packet from src to dst at the router."""
    seen = []

    def sent(source, pkt, time):
        if source == src and not pkt.errors and pkt.header["dst"] == dst:
            seen.append((time, pkt))

    env.router.on_sent.append(sent)
    return seen


def retransmissions(env, src, dst):
    return sum(st.retransmissions for (s, _, d), st in env.scoreboard.streams.items() if (s, d) == (src, dst))


# tick-close contents

def drop_first_copies(env, src, dst, chance, seed):
    """Lose a share of the first transmissions of the data packets from src to dst."""
    rng = random.Random(seed)
    seen = set()

    def rule(source, to, pkt, cycle):
        if source != src or to != dst or pkt.ptype != TYPE_DATA:
            return False
        key = (pkt.header["core"], pkt.header["seq"])
        if key in seen:
            return False
        seen.add(key)
        return rng.random() < chance

    env.router.drop_if.append(rule)


@cocotb.test()
async def test_close_after_marker(dut):
    """64-cycle ticks, so that the builds lag the ticks, and a tenth of the first transmissions
    from a to b lost: every tick-close lists each core whose next sequence changed since the
    acknowledged one, with its sequence as of the end of the tick."""
    env = await bring_up(dut, seed=91, layout=False, period=64)
    rule_checks(env)
    drop_first_copies(env, EP_A, EP_B, 0.1, 91)
    # every packet acknowledged on its own, so that the acknowledgments take the issue slots
    await env.b.write(REG_ACK_CTRL, 1 | ACK_AGE_RESET << 8)
    env.a.p_valid = 0.03
    env.offer_random(env.a, 60 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await env.wait_offers()
    env.router.drop_if.clear()
    await settle(env)


@cocotb.test()
async def test_close_light_lossless(dut):
    """0.01 events per port and cycle both ways over a lossless link, to both endpoints."""
    env = await bring_up(dut, seed=93, layout=False, period=400)
    rule_checks(env)
    for side in env.sides.values():
        side.p_valid = 0.01
        env.offer_random(side, 80 * env.sizes.cores, ALL_GROUPS, ahead=(1, 3))
    await settle(env)


# state of the run before a restart

CORE = 5


@cocotb.test()
async def test_restart_stale_ack(dut):
    """b sends on one core, a acknowledges every packet; a writes RESET_ID and RESYNC 0 to 15
    cycles after one of b's packets arrives, 16 times, and b sends on until four of its packets
    of the last run have arrived. No SACK, NAK or TC_ACK with the new pair epoch carries the old
    run's state."""
    env = await bring_up(dut, seed=101, layout=False, period=400)
    await start_checked(env)
    excuse_restarts(env)
    a, b = env.a, env.b
    await a.write(REG_ACK_CTRL, 1 | ACK_AGE_RESET << 8)
    b.p_valid = 0.03
    env.offer_random(b, 4000, [GROUP_TO_A], ahead=(1, 3), ports=[CORE])
    seen = arrivals(env, EP_B, EP_A)
    for delay in range(16):
        count = len(seen)
        await env.wait_until(lambda: len(seen) > count, 4000, "a data packet of b at a")
        await env.cycles(delay)
        epoch = await resync_write(env, a, EP_B, 0x40 + delay)
        await resync_up(env, a, EP_B, epoch)
        env.log.info(f"restart {delay + 1}: stale-state failures so far {len(env.scoreboard.rule_failures)}")
    # the new run's own traffic, without which no copy can be accepted after the last resync
    count = len(seen)
    await env.wait_until(lambda: len(seen) >= count + 4, 4000, "data packets of b at a after the last resync")
    b.queues[CORE].clear()
    await settle(env, {EP_A: 16, EP_B: 16})


@cocotb.test()
async def test_restart_stale_sack_loss(dut):
    """A SACK of the old run that leaves with the new pair epoch is held for 250 cycles, while
    the new run's first packet of the core is lost twice: b must send it again until it is
    received, and no event is lost."""
    env = await bring_up(dut, seed=103, layout=False, period=400)
    await start_checked(env)
    excuse_restarts(env)
    scoreboard = env.scoreboard
    scoreboard.restart_rules = False
    a, b = env.a, env.b
    await a.write(REG_ACK_CTRL, 1 | ACK_AGE_RESET << 8)
    seen = arrivals(env, EP_B, EP_A)
    held = []
    marks = {}

    def hold_stale(src, dst, pkt):
        fresh = scoreboard.fresh.get((EP_A, EP_B))
        if (src, dst) != (EP_A, EP_B) or pkt.ptype != TYPE_SACK or fresh is None:
            return False
        if pkt.header["epoch"] == fresh.old_epoch or pkt.body["core"] != CORE or not pkt.body["seq"]:
            return False
        got = fresh.arrived.get((CORE, pkt.header["epoch"]), set())
        if pkt.body["seq"] <= len(got):
            return False
        held.append((env.cycle, pkt))
        return True

    env.router.drop_rules.append(hold_stale)
    for trial in range(16):
        # three packets of the old run on the core, then the restart a few cycles after the last
        b.p_valid = 1.0
        for _ in range(3):
            count = len(seen)
            b.offer(CORE, GROUP_TO_A, 2, env.rng)
            await env.wait_until(lambda: len(seen) > count, 4000, "a data packet of b at a")
        await env.cycles(trial % 16)
        epoch = await resync_write(env, a, EP_B, 0x60 + trial)
        marks[trial] = epoch
        await resync_up(env, a, EP_B, epoch)
        if held:
            break
    assert held, "no SACK of the old run left with the new pair epoch in 16 restarts"
    when, stale = held[0]
    env.log.info(f"held {stale} from cycle {when}")

    # the new run's seq 0 lost twice while seq 0 to 9 are sent; the stale SACK arrives after it
    # was lost the second time, at least 250 cycles after it left
    rule = env.router.drop_data(EP_B, EP_A, CORE, 0, count=2)
    b.p_valid = 1.0
    first = scoreboard.stream(EP_B, CORE, EP_A).next_new

    async def offers():
        for _ in range(10 - first):
            b.offer(CORE, GROUP_TO_A, 3, env.rng)
            await env.cycles(80)

    sending = cocotb.start_soon(offers())
    await env.wait_until(lambda: len(rule.cycles) == 2, 6000, "seq 0 of the new run lost twice")
    await env.wait_until(lambda: env.cycle >= when + 250, 1000, "250 cycles")
    env.router.drop_rules.remove(hold_stale)
    env.router.send_from(EP_A, EP_B, VC_CTRL, stale.flits, env.cycle)
    env.log.info(f"stale SACK sent in at cycle {env.cycle}, seq 0 lost at {rule.cycles}, new run "
                 f"sent {scoreboard.stream(EP_B, CORE, EP_A).next_new} packets of the core")
    await sending
    stream = scoreboard.stream(EP_B, CORE, EP_A)
    await env.cycles(3000)
    env.log.info(f"new run of the core: seq 0 reached a at {stream.arrivals.get(0)}, "
                 f"{stream.retransmissions} retransmissions")
    await settle(env, {EP_A: len(marks), EP_B: len(marks)})


@cocotb.test()
async def test_restart_stale_skip(dut):
    """a's streams to b fail by silence and their SKIP_ACKs are lost; a writes RESYNC at eight
    points around the next repeat of its SKIP. No SKIP of the old run leaves with the new pair
    epoch."""
    env = await bring_up(dut, seed=105, layout=False, period=400)
    await start_checked(env)
    excuse_restarts(env)
    scoreboard = env.scoreboard
    a, b = env.a, env.b
    await set_timers(env, a, silence=1000)
    skips = []

    def silence_b(src, dst, pkt):
        # everything from b to a but the handshake, so that a's streams to b fail and stay failed
        if (src, dst) != (EP_B, EP_A) or pkt.ptype in (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF):
            return False
        return True

    def skip_sent(src, pkt, time):
        if src == EP_A and not pkt.errors and pkt.ptype == TYPE_SKIP and pkt.header["dst"] == EP_B:
            skips.append(time)

    env.router.on_sent.append(skip_sent)
    restarts = 0
    for point in range(8):
        env.router.drop_rules.append(silence_b)
        a.p_valid = 1.0
        a.offer(CORE, GROUP_TO_B, 2, env.rng)
        count = len(skips)
        await env.wait_until(lambda: len(skips) > count + 1, 6000, "a repeated SKIP of a")
        # the next copy is due TC_RESEND to TC_RESEND + 16 cycles after the last one
        await env.cycles(RESYNC_TC_RESEND - 24 + 5 * point)
        epoch = await resync_write(env, a, EP_B, 0x70 + point)
        restarts += 1
        env.router.drop_rules.remove(silence_b)
        await resync_up(env, a, EP_B, epoch)
        env.log.info(f"restart {point + 1}: stale-state failures so far {len(scoreboard.rule_failures)}")
    env.offer_random(a, 4 * env.sizes.cores, [GROUP_TO_B], ahead=(1, 3))
    await settle(env, {EP_A: restarts, EP_B: restarts})


@cocotb.test()
async def test_restart_close_reads(dut):
    """Every core to both endpoints, 5 VC1 credits returned 30 to 120 cycles late, RESYNC 1 to
    250 cycles after a tick pulse: no tick-close of the new pair epoch lists a sequence of the
    old run."""
    env = await bring_up(dut, seed=107, layout=False, period=400, credits=(32, 5))
    env.router.credit_lag = {VC_CTRL: (30, 120)}
    await start_checked(env)
    excuse_restarts(env)
    drop_stale(env)
    a, b = env.a, env.b
    for side in env.sides.values():
        side.p_valid = 0.3
    offsets = [1 + 249 * k // 15 for k in range(16)]
    for number, offset in enumerate(offsets):
        env.offer_random(a, 8 * env.sizes.cores, [GROUP_TO_BOTH], ahead=(1, 3))
        env.offer_random(b, 4 * env.sizes.cores, [GROUP_TO_BOTH], ahead=(1, 3))
        await env.cycles(600)
        ticks = env.ticks_sent
        await env.wait_until(lambda: env.ticks_sent > ticks, 1000, "a tick pulse")
        await env.cycles(offset)
        epoch = await resync_write(env, a, EP_B, 0x50 + number)
        await resync_up(env, a, EP_B, epoch)
        env.log.info(f"restart {number + 1}: stale-state failures so far {len(env.scoreboard.rule_failures)}")
    env.offer_random(a, 4 * env.sizes.cores, [GROUP_TO_BOTH], ahead=(1, 3))
    await settle(env, {EP_A: len(offsets), EP_B: len(offsets)})


# tick-close state taken while a pair is down

RELEASE_AFTER_UP = 4000
OLD_RUN_TICK_TIMEOUT = 30000


@cocotb.test()
async def test_reset_block_old_closes(dut):
    """Both EPOCH registers 0, traffic from b to a, then a alone is reset while b goes on sending
    tick-closes of its old run. Once the pair is up again, a releases its bins without waiting
    for the old run's sequences and without the error flag."""
    env = PairEnv(dut, seed=109, layout=False)
    await env.start()
    await env.configure(epoch=0)
    await env.wait_pairs_up()
    env.start_ticks(1000, 400)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    await start_checked(env)
    a, b = env.a, env.b
    b.p_valid = 0.5
    env.offer_random(b, 40 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4))
    await env.cycles(1170)

    closes = arrivals(env, EP_B, EP_A, ptype=TYPE_TCLOSE)
    reset_at = env.cycle
    await reset_one(env, a, 0x21, 0)
    await set_timers(env, a, tick_timeout=OLD_RUN_TICK_TIMEOUT)
    early = [time for time in closes if time > reset_at]
    await pairs_up(env, {})
    up_at = env.cycle
    env.log.info(f"a reset at cycle {reset_at}, {len(early)} tick-closes of b reached a before "
                 f"CTRL.ENABLE, pairs up at cycle {up_at}")
    env.offer_random(b, 20 * env.sizes.cores, [GROUP_TO_A, GROUP_TO_BOTH], ahead=(1, 4))

    released = env.scoreboard.delivered_at[EP_A]
    before = set(released)
    def new_release():
        return any(t not in before and released[t] > up_at for t in released)

    try:
        await env.wait_until(new_release, RELEASE_AFTER_UP, "a release at a after the pair came up")
    except AssertionError as error:
        # on to the release that TICK_TIMEOUT forces, for the record
        try:
            await env.wait_until(new_release, OLD_RUN_TICK_TIMEOUT + 4000, "any release at a")
            late = min(released[t] for t in released if t not in before and released[t] > up_at)
            flagged = [t for t in env.scoreboard.error_ticks[EP_A] if released.get(t, 0) > up_at]
            seen = f"first release {late - up_at} cycles after the pair came up, flagged ticks {flagged}"
        except AssertionError:
            seen = f"no release in {OLD_RUN_TICK_TIMEOUT + 4000} more cycles"
        raise AssertionError(f"{error}: pairs up at cycle {up_at}, {seen}") from None
    first = min(released[t] for t in released if t not in before and released[t] > up_at)
    flagged = [t for t in env.scoreboard.error_ticks[EP_A] if released.get(t, 0) > up_at]
    env.log.info(f"first release at a {first - up_at} cycles after the pair came up")
    assert not flagged, f"a released ticks {flagged} with the error flag after the pair came up"
    await settle(env, {EP_B: 1})


# late RS_ACK

@cocotb.test()
async def test_late_rs_ack(dut):
    """Pair up with traffic both ways over a 150-cycle link; b sends an RS_ACK with a's RESET_ID
    and the pair epoch. a answers with one RS_CONF, sends nothing again and stays up."""
    env = await bring_up(dut, seed=111, layout=False, period=400,
                         faults=[ChannelFaults(delay=150), ChannelFaults(delay=150)])
    rule_checks(env)
    a, b = env.a, env.b
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 60 * env.sizes.cores, ALL_GROUPS, ahead=(2, 4))
    await env.cycles(1500)

    scoreboard = env.scoreboard
    epoch = scoreboard.pair_epochs[frozenset((EP_A, EP_B))]
    restarts = await a.read(REG_STAT + 4 * STAT_PAIR_RESTARTS)
    out = sent_packets(env, EP_A, EP_B)
    quiet = retransmissions(env, EP_A, EP_B)
    await env.cycles(800)
    quiet = retransmissions(env, EP_A, EP_B) - quiet

    start = len(out)
    resent = retransmissions(env, EP_A, EP_B)
    injected = env.cycle
    flits = encode_ctrl(TYPE_RS_ACK, EP_A, EP_B, epoch, reset_id=scoreboard.reset_ids.get(EP_A, 0),
                        new_epoch=epoch, kept=1)
    env.router.send_from(EP_B, EP_A, VC_CTRL, flits, env.cycle)
    ups = []
    for _ in range(20):
        ups.append(await a.read(REG_PAIR_UP_LO) >> EP_B & 1)
        await env.cycles(30)
    await env.cycles(200)
    resent = retransmissions(env, EP_A, EP_B) - resent
    after = out[start:]
    confs = [time for time, pkt in after if pkt.ptype == TYPE_RS_CONF]
    requests = [time for time, pkt in after if pkt.ptype == TYPE_RS_REQ]
    restarted = await a.read(REG_STAT + 4 * STAT_PAIR_RESTARTS) - restarts
    env.log.info(f"RS_ACK sent in at cycle {injected}: RS_CONF at {confs}, {resent} retransmissions "
                 f"to b in {env.cycle - injected} cycles ({quiet} in the 800 cycles before), "
                 f"pair bits read {ups}")
    problems = []
    if len(confs) != 1:
        problems.append(f"a answered with {len(confs)} RS_CONF, at cycles {confs}")
    if resent > quiet:
        problems.append(f"a sent {resent} data packets to b again after the RS_ACK, {quiet} in as many "
                        f"cycles before it")
    if requests or restarted:
        problems.append(f"a sent RS_REQ at {requests} and restarted {restarted} times")
    if not all(ups):
        problems.append(f"PAIR_UP_LO of a showed the pair with b down: {ups}")
    assert not problems, "; ".join(problems)
    await settle(env)
