import cocotb

from dv.env.pair_env import GROUP_TO_BOTH, bring_up


@cocotb.test()
async def test_r2_tick_with_64_open_packets(dut):
    env = await bring_up(dut, seed=41, layout=False, period=400)
    assert env.sizes.cores * 2 == 64
    for lead in (6, 12, 24, 40):
        await env.wait_until(lambda: env.next_tick - env.cycle == lead + 1, 2000, "offer point")
        for side in env.sides.values():
            for port in range(env.sizes.cores):
                side.offer(port, GROUP_TO_BOTH, 1, env.rng)
        await env.wait_offers(limit=lead + 200)
        await env.cycles(800)
    await env.drain()
    await env.check_counters()
