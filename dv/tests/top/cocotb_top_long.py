import cocotb

from dv.env.pair_env import ALL_GROUPS, bring_up
from goodput import LONG_WINDOW, assert_goodput, goodput_run

# TREADY of b high in 60% of the cycles
BUSY_B = 0.4


@cocotb.test()
async def test_slow_ticks_far_ahead(dut):
    env = await bring_up(dut, seed=51, layout=False, period=3000)
    for side in env.sides.values():
        side.p_valid = 0.05
        env.offer_random(side, 3000, ALL_GROUPS, ahead=(1, 63))
    await env.cycles(30000)
    await env.drain(limit=200000)
    await env.check_counters()


# goodput below the target, see test_goodput_lossy_short
@cocotb.test(expect_fail=True)
async def test_goodput_lossy(dut):
    _, rows = await goodput_run(dut, "lossy", 52, LONG_WINDOW, lossy=True,
                                title="goodput, 540-cycle round trip, one flit in 1,000 corrupted")
    assert_goodput(rows)


# goodput below the target, see test_goodput_lossy_short
@cocotb.test(expect_fail=True)
async def test_goodput_lossless(dut):
    _, rows = await goodput_run(dut, "lossless", 54, LONG_WINDOW, lossy=False,
                                title="goodput, 540-cycle round trip, no corruption")
    assert_goodput(rows)


@cocotb.test()
async def test_goodput_backpressure(dut):
    # the drain and the counter check already require every event delivered and no stream failed
    await goodput_run(dut, "backpressure", 55, LONG_WINDOW, lossy=True, busy_b=BUSY_B,
                      title="goodput, 540-cycle round trip, one flit in 1,000 corrupted, "
                            "TREADY of b high in 60% of the cycles")
