import cocotb

from dv.env.network import SilentEndpoint
from dv.env.pair_env import (
    EP_A,
    EP_B,
    GROUP_EMPTY,
    LOW_MARK_RESET,
    REG_INT_STATUS,
    REG_LOW_MARK,
    REG_PAIR_UP_LO,
    REG_SILENCE_TIMEOUT,
    SILENCE_TIMEOUT_RESET,
    PairEnv,
)
from dv.model.silence import SilenceModel, skipped_cores

from cocotb_top_fail import (
    CAUSE_PEER_TIMEOUT,
    CAUSE_RETRY_LIMIT,
    GROUPS as PAIR_GROUPS,
    INT_PEER_FAIL,
    INT_STREAM_FAIL,
    INT_TICK_ERROR,
    LAYOUT,
    offer_both,
    read_logs,
    set_timers,
)

EP_SILENT = 14
CAUSE_EP_SILENT = 26

GROUP_TO_SILENT = 4
GROUP_TO_ALL = 5
GROUPS = {**PAIR_GROUPS, GROUP_EMPTY: [], GROUP_TO_SILENT: [EP_SILENT],
          GROUP_TO_ALL: [EP_A, EP_B, EP_SILENT]}

# a quarter of the reset value keeps the test short; the peers' TICK_TIMEOUT stays above it
SILENCE_CYCLES = 4096
TICK_PERIOD = 400
WINDOW = 500
# events per core and window, up to 0.32 events per cycle from each instance, so that the link
# is not saturated; with the link saturated, releases stalled for up to 2,832 cycles without
# any traffic to the silent endpoint
EXCHANGE_PER_WINDOW = 5
# a release later than this would fail the instance at a peer with the TICK_TIMEOUT of the
# resync tests
RELEASE_GAP = 2000

# the cores whose streams to the silent endpoint carry data, per instance
SILENT_CORES = {EP_A: range(0, 8), EP_B: range(8, 16)}


class Problems(list):
    def check(self):
        assert not self, "; ".join(self)


async def start_with_silent(dut, seed, peer, answers, tick_timeout=None):
    """Both instances with a third endpoint in SUB_MASK, and in PEER_MASK when peer is set,
    that never acknowledges, sends no tick-close and no RNR."""
    env = PairEnv(dut, seed=seed, layout=LAYOUT)
    sink = env.router.add_silent(SilentEndpoint(EP_SILENT, epoch=3, answer_resync=answers))
    problems = Problems()
    await env.start()
    for side in env.sides.values():
        silence = await side.read(REG_SILENCE_TIMEOUT)
        low_mark = await side.read(REG_LOW_MARK)
        if (silence, low_mark) != (SILENCE_TIMEOUT_RESET, LOW_MARK_RESET):
            problems.append(f"{side.ep}: SILENCE_TIMEOUT reads {silence} and LOW_MARK {low_mark} "
                            f"after reset, expected {SILENCE_TIMEOUT_RESET} and {LOW_MARK_RESET}")
        await set_timers(env, side, tick_timeout or None, silence=SILENCE_CYCLES)
    await env.configure(groups=GROUPS, sub=[EP_SILENT], peer=[EP_SILENT] if peer else [])
    await env.wait_pairs_up()
    env.start_ticks(1000, TICK_PERIOD)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    if answers:
        for _ in range(40):
            up = [await side.read(REG_PAIR_UP_LO) >> EP_SILENT & 1 for side in env.sides.values()]
            if all(up):
                break
            await env.cycles(100)
        else:
            problems.append(f"pair with the silent endpoint not up at a and b: {up}")
    return env, sink, problems


def offer_silent(env, group, per_core):
    for ep, side in env.sides.items():
        env.offer_random(side, per_core * len(SILENT_CORES[ep]), [group], ahead=(1, 4),
                         ports=list(SILENT_CORES[ep]))


async def exchange_until_silent(env, problems):
    """a and b exchange while their streams to the silent endpoint wait, until each has failed
    the endpoint. Neither may go RELEASE_GAP cycles without a release. Returns the cycles at
    which STREAM_FAIL was seen."""
    scoreboard = env.scoreboard
    start = env.cycle
    delivered = dict(scoreboard.delivered)
    failed = {}
    limit = SILENCE_CYCLES + 6000
    while len(failed) < len(env.sides) and env.cycle - start < limit:
        if all(side.queued() < 100 for side in env.sides.values()):
            offer_both(env, EXCHANGE_PER_WINDOW)
        await env.cycles(WINDOW)
        for ep, side in env.sides.items():
            if ep not in failed and await side.read(REG_INT_STATUS) & INT_STREAM_FAIL:
                failed[ep] = env.cycle
    span = env.cycle - start
    if len(failed) < len(env.sides):
        problems.append(f"STREAM_FAIL raised at {failed} only, {span} cycles after the first "
                        f"copies for the silent endpoint")
    for ep in env.sides:
        times = sorted(t for t in scoreboard.delivered_at[ep].values() if start <= t <= env.cycle)
        gaps = [later - earlier for earlier, later in zip([start] + times, times + [env.cycle])]
        if max(gaps) > RELEASE_GAP:
            problems.append(f"{ep}: no release for {max(gaps)} cycles while the endpoint was silent")
    rates = {ep: (scoreboard.delivered[ep] - delivered[ep]) / span for ep in env.sides}
    env.log.info(f"silent span of {span} cycles, failures seen at {failed}, delivered events "
                 f"per cycle into a {rates[EP_A]:.3f} and b {rates[EP_B]:.3f}")
    return failed


async def check_silence_records(env, sink, problems, logs):
    """One EP_SILENT per spell of silence, and the streams that failed are those that sent to
    the endpoint, which the SKIPs name."""
    await read_logs(env, logs)
    for ep in env.sides:
        model = SilenceModel(env.silence_timeout[ep])
        accepted = env.scoreboard.sink_accepted.get((ep, sink.ep), [])
        spells, close = model.from_sink(sink, ep, env.cycle, accepted)
        if close:
            problems.append(f"{ep}: stimulus too close to the end of a spell of silence: {close}")
        records = [e for e in logs[ep] if e[0] == CAUSE_EP_SILENT]
        if len(records) != len(spells) or any(e[1] != EP_SILENT for e in records):
            problems.append(f"{ep}: EP_SILENT records (cause, id, tick) {records}, expected "
                            f"{len(spells)} with id {EP_SILENT}")
        retry = [e for e in logs[ep] if e[0] == CAUSE_RETRY_LIMIT]
        if retry:
            problems.append(f"{ep}: RETRY_LIMIT records {retry} after a silence failure")
        cores = set().union(*(spell.cores for spell in spells)) if spells else set()
        skipped = skipped_cores(sink, ep)
        if skipped != cores:
            problems.append(f"{ep}: SKIPs to the silent endpoint for cores {sorted(skipped)}, "
                            f"streams that sent to it {sorted(cores)}")


async def silent_case(dut, seed, peer=False, answers=True):
    tick_timeout = 2000 if peer else None
    env, sink, problems = await start_with_silent(dut, seed, peer, answers, tick_timeout)
    scoreboard = env.scoreboard
    logs = {ep: [] for ep in env.sides}
    if peer:
        scoreboard.timeout_flags.update(env.sides)
    for side in env.sides.values():
        side.p_valid = 0.5

    if peer:
        # the first bin of each instance waits TICK_TIMEOUT for the silent peer
        await env.wait_until(lambda: all(scoreboard.delivered_ticks[ep] for ep in env.sides),
                             3 * tick_timeout, "first release")

    # copies for the silent endpoint from a few cores, with the exchange running
    offer_both(env, EXCHANGE_PER_WINDOW)
    offer_silent(env, GROUP_TO_ALL, 6)
    failed = await exchange_until_silent(env, problems)

    # later copies on the failed streams are dropped and counted
    if failed:
        offer_silent(env, GROUP_TO_SILENT, 4)
        offer_both(env, EXCHANGE_PER_WINDOW)
    await env.drain()

    if peer:
        await check_peer_failure(env, problems, logs, tick_timeout)
    try:
        await env.check_counters()
    except AssertionError as error:
        problems.append(str(error))
    await check_silence_records(env, sink, problems, logs)
    problems.check()


async def check_peer_failure(env, problems, logs, tick_timeout):
    """The silent peer fails once by TICK_TIMEOUT on each instance; every later bin carries the
    error flag, and none waits for it again."""
    scoreboard = env.scoreboard
    await read_logs(env, logs)
    for ep, side in env.sides.items():
        timeouts = [e for e in logs[ep] if e[0] == CAUSE_PEER_TIMEOUT]
        if [e[1] for e in timeouts] != [EP_SILENT]:
            problems.append(f"{ep}: PEER_TIMEOUT records {timeouts}, expected one for {EP_SILENT}")
        pending = await side.read(REG_INT_STATUS)
        if pending & (INT_PEER_FAIL | INT_TICK_ERROR) != INT_PEER_FAIL | INT_TICK_ERROR:
            problems.append(f"{ep}: INT_STATUS {pending:#x} without PEER_FAIL and TICK_ERROR")
        done = scoreboard.delivered_ticks[ep]
        flagged = set(scoreboard.error_ticks[ep])
        clear = [tick for tick in done if tick not in flagged]
        if clear:
            problems.append(f"{ep}: ticks {clear[:8]} released without the error flag while the "
                            f"silent peer had closed none")
        pulses = {number: when for when, number in scoreboard.tick_times[ep]}
        waits = []
        for tick in done[1:]:
            pulse = pulses.get(tick)
            if pulse is not None and scoreboard.delivered_at[ep][tick] - pulse >= tick_timeout - 200:
                waits.append((tick, scoreboard.delivered_at[ep][tick] - pulse))
        if waits:
            problems.append(f"{ep}: bins that waited after the failure (tick, cycles after its "
                            f"pulse): {waits[:8]}")


@cocotb.test()
async def test_silent_endpoint_subscribed(dut):
    """A third endpoint in SUB_MASK comes up and then never answers: a and b go on exchanging
    without the error flag, and each fails it once by SILENCE_TIMEOUT."""
    await silent_case(dut, seed=81)


@cocotb.test()
async def test_silent_endpoint_peer(dut):
    """As test_silent_endpoint_subscribed with the endpoint in PEER_MASK as well: the first bin
    of each instance waits TICK_TIMEOUT and carries the error flag, later bins no longer wait."""
    await silent_case(dut, seed=83, peer=True)


@cocotb.test()
async def test_silent_endpoint_never_up(dut):
    """The third endpoint in SUB_MASK answers nothing, its resync request included."""
    await silent_case(dut, seed=85, answers=False)
