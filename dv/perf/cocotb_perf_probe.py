import os

import cocotb

from dv.env.pair_env import EP_A, EP_B, GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH, bring_up
from dv.perf.probe import delta, snapshot, table

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
WARMUP = int(os.environ.get("THR_PERF_WARMUP", "600"))
WINDOW = int(os.environ.get("THR_PERF_WINDOW", "2400"))
OFFERS = int(os.environ.get("THR_PERF_OFFERS", "1200"))


async def measure(env, dut, title):
    tops = {EP_A: dut.u_a, EP_B: dut.u_b}
    await env.cycles(WARMUP)
    start = {ep: snapshot(top) for ep, top in tops.items()}
    cycle = env.cycle
    transfers = {ep: s.transfers for ep, s in env.sides.items()}
    queued = {ep: s.queued() for ep, s in env.sides.items()}
    await env.cycles(WINDOW)
    cycles = env.cycle - cycle
    for ep, top in tops.items():
        side = env.sides[ep]
        counts = delta(start[ep], snapshot(top))
        if abs(counts["u_ev"][0] - (side.transfers - transfers[ep])) > 2 * env.sizes.cores:
            env.fail(f"{ep}: monitor counts {counts['u_ev'][0]} event transfers, "
                     f"driver {side.transfers - transfers[ep]}")
        dut._log.info(
            f"{title}, instance {ep}, {cycles} cycles, events accepted "
            f"{(side.transfers - transfers[ep]) / cycles:.3f}/cycle, offers queued "
            f"{queued[ep]} at start, {side.queued()} at end\n"
            + table(counts, cycles, env.sizes.cores))
    env.check()


@cocotb.test()
async def multicast_full_rate(dut):
    env = await bring_up(dut, seed=31, layout=LAYOUT, period=600)
    for port in range(env.sizes.cores):
        for _ in range(OFFERS):
            env.a.offer(port, GROUP_TO_BOTH, env.rng.randint(2, 3), env.rng)
    await measure(env, dut, "multicast to both endpoints")


@cocotb.test()
async def unicast_both_ways(dut):
    env = await bring_up(dut, seed=32, layout=LAYOUT, period=600)
    for port in range(env.sizes.cores):
        for _ in range(OFFERS):
            env.a.offer(port, GROUP_TO_B, env.rng.randint(2, 3), env.rng)
            env.b.offer(port, GROUP_TO_A, env.rng.randint(2, 3), env.rng)
    await measure(env, dut, "unicast both ways")
