import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotb.simtime import get_sim_time

from dv.env.pair_env import EP_A, EP_B, GROUP_TO_BOTH, PERIOD_PS, CheckError, PairEnv

# outputs that a testbench or a link partner acts on without a qualifier
CONTROL_OUTPUTS = ("ev_ready", "m_axis_tvalid", "apb_pready", "apb_pslverr", "irq", "link_down",
                   "link_tx_valid", "link_rx_credit")

# inputs held low around the reset, so that nothing but the start state can be unknown
INPUTS = ("ev_valid", "ev_data", "m_axis_tready", "apb_psel", "apb_penable", "apb_pwrite",
          "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot", "tick", "tick_num",
          "link_tx_credit", "link_rx_valid", "link_rx_vc", "link_rx_last", "link_rx_flit")

RESET_CYCLES = 10
WATCH_CYCLES = 40
TICK_PERIOD = 100
DELIVERY_LIMIT = 1200


def unknown_outputs(dut):
    found = []
    for side in ("a", "b"):
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, f"{side}_{name}").value
            if not value.is_resolvable:
                found.append(f"{side}_{name}={value}")
    return found


async def report_init(dut):
    while int(dut.a_link_down.value) or int(dut.b_link_down.value):
        await RisingEdge(dut.clk)
    dut._log.info(f"memories cleared at {get_sim_time('us'):.2f} us")


async def report_progress(dut):
    while True:
        await Timer(1, "us")
        dut._log.info(f"simulated {get_sim_time('us'):.0f} us")


@cocotb.test()
async def test_reset_known(dut):
    """From the start state of the simulator, every control output is known in reset and after it."""
    dut.clk.value = 0
    for side in ("a", "b"):
        for name in INPUTS:
            getattr(dut, f"{side}_{name}").value = 0
    for level in (1, 0):
        dut.a_rst_n.value = level
        dut.b_rst_n.value = level
        await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False))

    failures = []
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        if cycle == RESET_CYCLES - 1:
            failures += [f"in reset: {text}" for text in unknown_outputs(dut)]
    dut.a_rst_n.value = 1
    dut.b_rst_n.value = 1
    for cycle in range(WATCH_CYCLES):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        failures += [f"cycle {cycle} after reset: {text}" for text in unknown_outputs(dut)]
    dut._log.info("checked " + ", ".join(CONTROL_OUTPUTS) + f" of both instances for "
                  f"{WATCH_CYCLES} cycles after reset")
    if failures:
        raise CheckError(f"{len(failures)} unknown control outputs, first: {failures[:4]}")


@cocotb.test()
async def test_events_one_tick(dut):
    """One event from each core port of both instances to both endpoints, delivered in one tick."""
    cocotb.start_soon(report_progress(dut))

    # bring-up with the one multicast group that the test uses
    env = PairEnv(dut, seed=21, layout=True)
    await env.start()
    cocotb.start_soon(report_init(dut))
    await env.configure(groups={GROUP_TO_BOTH: [EP_A, EP_B]})
    dut._log.info(f"configured at {get_sim_time('us'):.2f} us")
    await env.wait_pairs_up()
    dut._log.info(f"pairs up at {get_sim_time('us'):.2f} us")
    env.start_ticks(1000, TICK_PERIOD)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")

    # every copy is due in the tick after the first one
    first = env.tick_number
    for side in env.sides.values():
        for port in range(env.sizes.cores):
            side.offer(port, GROUP_TO_BOTH, 1, env.rng)
    await env.wait_offers(limit=TICK_PERIOD // 2)
    dut._log.info(f"offers taken at {get_sim_time('us'):.2f} us")
    if env.tick_number != first:
        raise CheckError(f"offers ran into tick {env.tick_number}, the test wants all in {first}")

    await env.wait_until(lambda: all(env.scoreboard.pending[ep] == 0 for ep in env.sides),
                         DELIVERY_LIMIT, "delivery of every event")
    delivered = {ep: list(env.scoreboard.delivered_ticks[ep]) for ep in env.sides}
    env.scoreboard.finish()
    env.check()
    dut._log.info(f"delivered {dict(env.scoreboard.delivered)} events in ticks {delivered} "
                  f"at {get_sim_time('us'):.2f} us")
    for ep, ticks in delivered.items():
        if (first + 1) % 65536 not in ticks:
            raise CheckError(f"{ep}: tick {(first + 1) % 65536} not delivered, delivered {ticks}")
