import os

import cocotb

from dv.env.network import MINIMUM_CREDITS
from dv.env.pair_env import ALL_GROUPS, GROUP_TO_BOTH, bring_up, random_traffic

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"


@cocotb.test()
async def test_unicast_multicast(dut):
    env = await bring_up(dut, seed=11, layout=LAYOUT, period=300)
    for side in env.sides.values():
        side.p_valid = 0.3
        for group in ALL_GROUPS:
            env.offer_random(side, 60, [group])
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_all_cores(dut):
    env = await bring_up(dut, seed=12, layout=LAYOUT, period=300)
    for side in env.sides.values():
        for port in range(env.sizes.cores):
            for _ in range(30):
                side.offer(port, GROUP_TO_BOTH, env.rng.randint(1, 4), env.rng)
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_many_streams(dut):
    await random_traffic(dut, 13, 250, 0.5, per_core=40, ahead=(1, 8), layout=LAYOUT)


@cocotb.test()
async def test_ticks_ahead(dut):
    await random_traffic(dut, 14, 150, 0.2, total=400, ahead=(1, 63), layout=LAYOUT)


@cocotb.test()
async def test_delivery_backpressure(dut):
    await random_traffic(dut, 15, 300, 0.5, per_core=30, ahead=(1, 6), busy=0.6, layout=LAYOUT)


@cocotb.test()
async def test_minimum_credits(dut):
    await random_traffic(dut, 16, 300, 0.5, per_core=30, ahead=(1, 6), layout=LAYOUT,
                         credits=MINIMUM_CREDITS, drain=0.5)


@cocotb.test()
async def test_tick_wrap(dut):
    await random_traffic(dut, 17, 200, 0.3, total=300, ahead=(1, 10), layout=LAYOUT,
                         first_tick=65530)
