import cocotb

from dv.env.pair_env import ALL_GROUPS, EP_A, EP_B, REG_STAT, bring_up
from dv.env.stats import PauseLog, RnrRecord
from dv.model.scoreboard import CheckError
from goodput import LONG_WINDOW, STAT_PAUSED, STAT_TIMEOUTS, assert_goodput, goodput_run
from cocotb_top_corner import RNR_REACTION

# TREADY of b high in 60% of the cycles
BUSY_B = 0.4
BASE_TIMEOUT = 1024
POLL = 200


@cocotb.test()
async def test_slow_ticks_far_ahead(dut):
    env = await bring_up(dut, seed=51, layout=False, period=3000)
    for side in env.sides.values():
        side.p_valid = 0.05
        env.offer_random(side, 3000, ALL_GROUPS, ahead=(1, 63))
    await env.cycles(30000)
    await env.drain(limit=200000)
    await env.check_counters()


@cocotb.test()
async def test_goodput_lossy(dut):
    _, rows, _ = await goodput_run(dut, "lossy", 52, LONG_WINDOW, lossy=True,
                                   title="goodput, 540-cycle round trip, one flit in 1,000 corrupted")
    assert_goodput(rows)


@cocotb.test()
async def test_goodput_lossless(dut):
    _, rows, _ = await goodput_run(dut, "lossless", 54, LONG_WINDOW, lossy=False,
                                   title="goodput, 540-cycle round trip, no corruption")
    assert_goodput(rows)


class PauseWatch:
    """Pauses of a by b from the wire, and the expiry counters of a sampled every POLL cycles."""

    def __init__(self, env):
        self.env = env
        self.pauses = PauseLog(env.router, EP_A)
        self.rnrs_out = RnrRecord(env.router, EP_B)
        self.samples = []  # (cycle before the read, STAT[26], STAT[43], cycle after)
        self.probe = None

    async def sample(self):
        env = self.env
        before = env.cycle
        timeouts = await env.a.read(REG_STAT + 4 * STAT_TIMEOUTS)
        paused = await env.a.read(REG_STAT + 4 * STAT_PAUSED)
        self.samples.append((before, timeouts, paused, env.cycle))

    async def run(self, cycles):
        end = self.env.cycle + cycles
        while self.env.cycle < end:
            await self.sample()
            if self.probe:
                await self.probe.sample()
            await self.env.cycles(POLL)
        await self.sample()
        if self.probe:
            await self.probe.sample()

    def quiet_spans(self):
        """Spans in which every expiry of a stream to b must count in STAT[43]."""
        return self.pauses.spans(RNR_REACTION, BASE_TIMEOUT)

    def retries_in_pauses(self):
        """Sample intervals inside a quiet span in which STAT[26] of a still rose."""
        spans = self.quiet_spans()
        found = []
        for (start, first, _, _), (_, second, _, end) in zip(self.samples, self.samples[1:]):
            if second > first and any(s <= start and end <= e for s, e in spans):
                found.append((start, end, second - first))
        return found

    def text(self):
        spans = self.quiet_spans()
        covered = sum(e - s for s, e in spans)
        first, last = self.samples[0], self.samples[-1]
        late = self.retries_in_pauses()
        return "\n".join([
            f"RNRs into a {len(self.pauses.rnrs)}, cycles inside a pause or its BASE_TIMEOUT tail "
            f"{covered} of {last[3] - first[0]}",
            f"expiries of a counted as retries {last[1] - first[1]}, as paused {last[2] - first[2]}, "
            f"retries inside a pause or its tail {sum(n for _, _, n in late)}"])


@cocotb.test()
async def test_goodput_backpressure(dut):
    env, rows, watch = await goodput_run(
        dut, "backpressure", 55, LONG_WINDOW, lossy=True, busy_b=BUSY_B, watch=PauseWatch,
        title="goodput, 540-cycle round trip, one flit in 1,000 corrupted, "
              "TREADY of b high in 60% of the cycles")
    # the drain and the counter check already require every event delivered once in its bin
    into_b = rows[(EP_A, EP_B)]
    failures = []
    if not into_b["refusals"] or not into_b["rnrs"]:
        failures.append(f"{into_b['refusals']} refusals and {into_b['rnrs']} RNRs at b")
    for (src, dst), row in rows.items():
        if row["failures"]:
            failures.append(f"{row['failures']} stream failures from {src} to {dst}")
    late = watch.retries_in_pauses()
    if late:
        start, end, count = late[0]
        failures.append(f"{sum(n for _, _, n in late)} expiries of a counted as retries inside "
                        f"a pause, first {count} between cycles {start} and {end}")
    wrong_t = watch.rnrs_out.errors(env.scoreboard.delivered_at[EP_B], RNR_REACTION)
    if wrong_t:
        failures.append(f"{len(wrong_t)} RNRs from b with a wrong release tick, first: {wrong_t[0]}")
    if failures:
        raise CheckError(", ".join(failures))
