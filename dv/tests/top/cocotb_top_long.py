import os

import cocotb

from dv.env.network import ChannelFaults
from dv.env.pair_env import EP_A, EP_B, GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH, bring_up
from cocotb_top_perf import Window, record, table

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
GOODPUT_TARGET = 1.4
ALL_GROUPS = [GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH]


@cocotb.test()
async def test_slow_ticks_far_ahead(dut):
    env = await bring_up(dut, seed=51, layout=LAYOUT, period=3000)
    for side in env.sides.values():
        side.p_valid = 0.05
        env.offer_random(side, 3000, ALL_GROUPS, ahead=(1, 63))
    await env.cycles(30000)
    await env.drain(limit=200000)
    await env.check_counters()


@cocotb.test()
async def test_goodput_lossy(dut):
    # a round trip of 540 cycles and one flit in 1,000 corrupted, as packets of up to 8 flits
    faults = [ChannelFaults(delay=270, corrupt=0.008), ChannelFaults(delay=270, corrupt=0.002)]
    env = await bring_up(dut, seed=52, layout=LAYOUT, period=1000, faults=faults)
    for port in range(env.sizes.cores):
        for _ in range(180000 // env.sizes.cores):
            env.a.offer(port, GROUP_TO_B, env.rng.randint(1, 2), env.rng)
            env.b.offer(port, GROUP_TO_A, env.rng.randint(1, 2), env.rng)
    await env.cycles(2000)
    window = Window(env)
    await env.cycles(100000)
    rates, cycles = window.rates()
    record(table("goodput, round trip 540 cycles, one flit in 1,000 corrupted", rates, cycles),
           "goodput.txt")
    await env.drain(limit=400000)
    assert rates[EP_B]["delivered"] >= GOODPUT_TARGET, (
        f"goodput {rates[EP_B]['delivered']:.3f} events per cycle into b, target {GOODPUT_TARGET}")
