import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from dv.env.pair_env import (
    ALL_GROUPS,
    EP_B,
    GROUP_TO_BOTH,
    ID_VALUE,
    REG_ID,
    REG_LOCAL_EP,
    REG_STATUS,
    PERIOD_PS,
    bring_up,
)
from dv.model.codec import make_event

LAYOUT = os.environ.get("THR_LAYOUT", "1") == "1"
NEW_FIRST_TICK = 3000
APB_WAIT_STATES = 2
# setup, the two wait states and the cycle with PREADY
APB_ACCESS_CYCLES = 4


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await bring_up(dut, seed=21, layout=LAYOUT, period=300)
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 50 * env.sizes.cores, ALL_GROUPS, ahead=(1, 4))
    await env.cycles(1500)
    assert env.a.transfers and env.b.transfers, "no traffic before the reset"
    assert env.scoreboard.packets["data"], "no packets before the reset"

    # the first cycle after reset carries an apb access on both sides and an event offer on a
    first_event = make_event(neuron=(GROUP_TO_BOTH << 7) | 1, tick=NEW_FIRST_TICK + 2, flags=0x7FFF,
                             payload=0xFF)

    def first_cycle():
        dut.a_apb_psel.value = 1
        dut.a_apb_penable.value = 0
        dut.a_apb_pwrite.value = 0
        dut.a_apb_paddr.value = REG_ID
        dut.b_apb_psel.value = 1
        dut.b_apb_penable.value = 0
        dut.b_apb_pwrite.value = 1
        dut.b_apb_paddr.value = REG_LOCAL_EP
        dut.b_apb_pwdata.value = EP_B
        dut.b_apb_pstrb.value = 0xF
        env.a.data[0] = first_event
        env.a.valid |= 1
        env.a.drive_events()

    await env.restart(reset_cycles=20, on_release=first_cycle)
    await RisingEdge(dut.clk)
    dut.a_apb_penable.value = 1
    dut.b_apb_penable.value = 1
    # two wait states at the registered apb port
    for _ in range(APB_WAIT_STATES):
        await RisingEdge(dut.clk)
        waiting = (int(dut.a_apb_pready.value), int(dut.b_apb_pready.value))
        assert waiting == (0, 0), f"pready in a wait state of the first access after reset: {waiting}"
    await RisingEdge(dut.clk)
    seen = (int(dut.a_apb_pready.value), int(dut.a_apb_prdata.value), int(dut.a_apb_pslverr.value),
            int(dut.b_apb_pready.value), int(dut.b_apb_pslverr.value))
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
        getattr(dut, f"a_apb_{name}").value = 0
        getattr(dut, f"b_apb_{name}").value = 0
    assert seen == (1, ID_VALUE, 0, 1, 0), (
        f"first access after reset: a pready, prdata, pslverr, b pready, pslverr = {seen}")
    await RisingEdge(dut.clk)
    local_ep = await env.b.read(REG_LOCAL_EP)
    assert local_ep == EP_B, f"LOCAL_EP written in the first cycle reads {local_ep}"

    # new life of the pair, same epoch on both sides
    await env.configure(epoch=5)
    await env.wait_pairs_up()
    env.start_ticks(NEW_FIRST_TICK, 300)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 30 * env.sizes.cores, ALL_GROUPS, ahead=(1, 4))
    await env.drain()
    marked = [n for table in env.scoreboard.expected.values() for e, n in table.items()
              if e & 0x7FFFFF == first_event & 0x7FFFFF]
    assert marked == [1, 1], f"event offered in the first cycle after reset delivered {marked} times"
    await env.check_counters()


@cocotb.test()
async def test_apb_access_held_across_reset(dut):
    env = await bring_up(dut, seed=23, layout=LAYOUT, period=300)
    pins = {side: {name: getattr(dut, f"{side}_apb_{name}") for name in (
        "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pready", "prdata", "pslverr")}
        for side in "ab"}
    for width in range(1, 7):
        for side in env.sides.values():
            side.p_valid = 0.5
            env.offer_random(side, 10 * env.sizes.cores, ALL_GROUPS, ahead=(1, 4))
        await env.cycles(400)

        # a reads STATUS and b writes LOCAL_EP, and rst_ni falls in the first access cycle
        await RisingEdge(dut.clk)
        for side, write, addr in (("a", 0, REG_STATUS), ("b", 1, REG_LOCAL_EP)):
            bus = pins[side]
            bus["psel"].value, bus["penable"].value = 1, 0
            bus["pwrite"].value, bus["paddr"].value = write, addr
            bus["pwdata"].value, bus["pstrb"].value = EP_B, 0xF
        await RisingEdge(dut.clk)
        for bus in pins.values():
            bus["penable"].value = 1
        await Timer(PERIOD_PS // 2, unit="ps")
        await env.restart(reset_cycles=width)

        # the master holds the access until PREADY
        done = {}
        for cycle in range(1, 4001):
            await RisingEdge(dut.clk)
            for side, bus in pins.items():
                if side not in done and int(bus["pready"].value):
                    done[side] = (cycle, int(bus["prdata"].value), int(bus["pslverr"].value))
                    bus["psel"].value, bus["penable"].value = 0, 0
            if len(done) == 2:
                break
        assert len(done) == 2, f"reset of {width} cycles: PREADY only on {sorted(done)}"
        for side, (cycle, data, error) in done.items():
            assert cycle <= APB_ACCESS_CYCLES, (
                f"reset of {width} cycles: PREADY of {side} {cycle} cycles after the release")
            assert error == 0, f"reset of {width} cycles: PSLVERR on {side}"
        assert done["a"][1] == 0, f"STATUS read across the reset returns {done['a'][1]:#x}"
        await RisingEdge(dut.clk)
        local_ep = await env.b.read(REG_LOCAL_EP)
        assert local_ep == EP_B, f"LOCAL_EP written across the reset reads {local_ep}"

        await env.configure(epoch=5 + width)
        await env.wait_pairs_up()
        env.start_ticks(NEW_FIRST_TICK + 100 * width, 300)
        await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000,
                             "first tick")

    for side in env.sides.values():
        side.p_valid = 0.5
        env.offer_random(side, 20 * env.sizes.cores, ALL_GROUPS, ahead=(1, 4))
    await env.drain()
    await env.check_counters()
