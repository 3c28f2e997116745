import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge


async def reset(dut):
    dut.push_valid_i.value = 0
    dut.push_data_i.value = 0
    dut.pop_ready_i.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


async def run_traffic(dut, rng, cycles, push_rate, pop_rate, model, stats):
    depth = int(dut.DEPTH.value)
    width = len(dut.push_data_i)
    for _ in range(cycles):
        # at the falling edge: compare state outputs, then drive the next cycle
        count = int(dut.count_o.value)
        assert count == len(model), f"count {count}, model {len(model)}"
        assert int(dut.push_ready_o.value) == (len(model) < depth)
        assert int(dut.pop_valid_o.value) == (len(model) > 0)
        if model:
            assert int(dut.pop_data_o.value) == model[0]
        push_valid = rng.random() < push_rate
        pop_ready = rng.random() < pop_rate
        data = rng.getrandbits(width)
        dut.push_valid_i.value = push_valid
        dut.push_data_i.value = data
        dut.pop_ready_i.value = pop_ready
        popped = pop_ready and len(model) > 0
        pushed = push_valid and len(model) < depth
        if len(model) == depth:
            stats["full"] += 1
            if push_valid:
                stats["refused"] += 1
        if not model:
            stats["empty"] += 1
        if pushed and popped:
            stats["both"] += 1
        await RisingEdge(dut.clk_i)
        if popped:
            model.popleft()
        if pushed:
            model.append(data)
        await FallingEdge(dut.clk_i)


@cocotb.test()
async def fifo_random(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    depth = int(dut.DEPTH.value)
    rng = random.Random(17 + depth)
    await reset(dut)
    model = deque()
    stats = {"full": 0, "empty": 0, "refused": 0, "both": 0}
    for push_rate, pop_rate in [(0.9, 0.3), (0.5, 0.5), (0.3, 0.9), (1.0, 1.0), (0.8, 0.6)]:
        await run_traffic(dut, rng, 1500, push_rate, pop_rate, model, stats)
    dut._log.info("stats %s", stats)
    assert stats["full"] > 50 and stats["empty"] > 50
    assert stats["refused"] > 20 and stats["both"] > 100


@cocotb.test()
async def fifo_fill_drain(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    depth = int(dut.DEPTH.value)
    await reset(dut)
    # fill to full, one refused push, then drain
    for i in range(depth + 1):
        dut.push_valid_i.value = 1
        dut.push_data_i.value = i + 1
        await FallingEdge(dut.clk_i)
    assert int(dut.count_o.value) == depth
    assert int(dut.push_ready_o.value) == 0
    dut.push_valid_i.value = 0
    dut.pop_ready_i.value = 1
    for i in range(depth):
        assert int(dut.pop_valid_o.value) == 1
        assert int(dut.pop_data_o.value) == i + 1
        await FallingEdge(dut.clk_i)
    assert int(dut.pop_valid_o.value) == 0
    assert int(dut.count_o.value) == 0
    # reset in mid-traffic empties the queue
    dut.pop_ready_i.value = 0
    dut.push_valid_i.value = 1
    await ClockCycles(dut.clk_i, 2)
    await reset(dut)
    assert int(dut.count_o.value) == 0
    assert int(dut.pop_valid_o.value) == 0
    # access in the first cycle after reset
    dut.push_valid_i.value = 1
    dut.push_data_i.value = 0x5A
    await FallingEdge(dut.clk_i)
    dut.push_valid_i.value = 0
    assert int(dut.pop_valid_o.value) == 1
    assert int(dut.pop_data_o.value) == 0x5A
