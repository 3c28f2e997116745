import os

import cocotb

from dv.env.network import MINIMUM_CREDITS
from dv.env.pair_env import GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH, bring_up

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
ALL_GROUPS = [GROUP_TO_A, GROUP_TO_B, GROUP_TO_BOTH]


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
    env = await bring_up(dut, seed=13, layout=LAYOUT, period=250)
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 40 * env.sizes.cores, ALL_GROUPS, ahead=(1, 8))
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_ticks_ahead(dut):
    env = await bring_up(dut, seed=14, layout=LAYOUT, period=150)
    for side in env.sides.values():
        side.p_valid = 0.2
        env.offer_random(side, 400, ALL_GROUPS, ahead=(1, 63))
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_delivery_backpressure(dut):
    env = await bring_up(dut, seed=15, layout=LAYOUT, period=300)
    for side in env.sides.values():
        env.random_ready(side, 0.6)
        side.p_valid = 0.5
        env.offer_random(side, 30 * env.sizes.cores, ALL_GROUPS, ahead=(1, 6))
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_minimum_credits(dut):
    env = await bring_up(dut, seed=16, layout=LAYOUT, period=300, credits=MINIMUM_CREDITS,
                         drain=0.5)
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 30 * env.sizes.cores, ALL_GROUPS, ahead=(1, 6))
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def test_tick_wrap(dut):
    env = await bring_up(dut, seed=17, layout=LAYOUT, period=200, first_tick=65530)
    for side in env.sides.values():
        side.p_valid = 0.3
        env.offer_random(side, 300, ALL_GROUPS, ahead=(1, 10))
    await env.drain()
    await env.check_counters()
