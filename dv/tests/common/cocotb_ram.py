import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge


def address_pool(rng, words):
    # a small pool so that reads hit written words, spread over every macro row
    pool = {0, words - 1}
    while len(pool) < min(words, 48):
        pool.add(rng.randrange(words))
    return sorted(pool)


def check_read(dut, expected, stats):
    if expected is None:
        return
    got = int(dut.rdata_o.value)
    assert got == expected, f"read {got:#x}, expected {expected:#x}"
    stats["checked"] += 1


@cocotb.test()
async def ram_1p_random(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    words = int(dut.WORDS.value)
    width = len(dut.wdata_i)
    rng = random.Random(23 + words + width)
    pool = address_pool(rng, words)
    model = {}
    expected = None
    stats = {"checked": 0, "held": 0}
    dut.req_i.value = 0
    dut.we_i.value = 0
    await FallingEdge(dut.clk_i)
    for _ in range(int(os.environ.get("RAM_CYCLES", "4000"))):
        check_read(dut, expected, stats)
        req = rng.random() < 0.7
        we = rng.random() < 0.5
        addr = rng.choice(pool)
        data = rng.getrandbits(width)
        dut.req_i.value = req
        dut.we_i.value = we
        dut.addr_i.value = addr
        dut.wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if req and we:
            model[addr] = data
            if expected is not None:
                stats["held"] += 1
        elif req:
            expected = model.get(addr)
        elif expected is not None:
            stats["held"] += 1
    dut._log.info("stats %s", stats)
    assert stats["checked"] > 1000 and stats["held"] > 500


@cocotb.test()
async def ram_1r1w_random(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    words = int(dut.WORDS.value)
    width = len(dut.wdata_i)
    rng = random.Random(29 + words + width)
    pool = address_pool(rng, words)
    model = {}
    expected = None
    stats = {"checked": 0, "held": 0, "collisions": 0}
    dut.re_i.value = 0
    dut.we_i.value = 0
    await FallingEdge(dut.clk_i)
    for _ in range(int(os.environ.get("RAM_CYCLES", "4000"))):
        check_read(dut, expected, stats)
        re = rng.random() < 0.6
        we = rng.random() < 0.6
        raddr = rng.choice(pool)
        waddr = raddr if rng.random() < 0.2 else rng.choice(pool)
        data = rng.getrandbits(width)
        dut.re_i.value = re
        dut.raddr_i.value = raddr
        dut.we_i.value = we
        dut.waddr_i.value = waddr
        dut.wdata_i.value = data
        await FallingEdge(dut.clk_i)
        if re:
            # the old word on a same-address write
            expected = model.get(raddr)
            if we and waddr == raddr and expected is not None:
                stats["collisions"] += 1
        elif expected is not None:
            stats["held"] += 1
        if we:
            model[waddr] = data
    dut._log.info("stats %s", stats)
    assert stats["checked"] > 1000 and stats["held"] > 500 and stats["collisions"] > 100
