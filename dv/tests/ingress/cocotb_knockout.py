import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly


class RoundRobin:
    """Grants the first `limit` requests in circular order from the input after the last grant."""

    def __init__(self, inputs):
        self.inputs = inputs
        self.next = 0

    def grant(self, request, limit):
        order = [(self.next + i) % self.inputs for i in range(self.inputs)]
        winners = [i for i in order if (request >> i) & 1][:limit]
        if winners:
            self.next = (winners[-1] + 1) % self.inputs
        return winners


@cocotb.test()
async def knockout_against_round_robin(dut):
    """Exactly min(K, limit) grants per cycle, in section order, against a round-robin model."""
    inputs = len(dut.request_i)
    outputs = len(dut.win_valid_o)
    index_w = (inputs - 1).bit_length()
    rng = random.Random(21)
    Clock(dut.clk_i, 2, unit="ns").start()
    dut.rst_ni.value = 0
    dut.request_i.value = 0
    dut.limit_i.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    model = RoundRobin(inputs)
    last = None
    served = [0] * inputs
    for cycle in range(20000):
        await FallingEdge(dut.clk_i)
        load = rng.choice((0.02, 0.1, 0.3, 0.7, 1.0))
        request = sum(1 << i for i in range(inputs) if rng.random() < load)
        limit = rng.choice((outputs,) * 4 + tuple(range(outputs)))
        dut.request_i.value = request
        dut.limit_i.value = limit
        await ReadOnly()

        # winners of the previous cycle, registered
        if last is not None:
            valid = int(dut.win_valid_o.value)
            index = int(dut.win_index_o.value)
            got = [(index >> (s * index_w)) & ((1 << index_w) - 1) for s in range(outputs) if (valid >> s) & 1]
            assert valid == (1 << len(got)) - 1, f"sections out of order {valid:b}"
            assert got == last, f"cycle {cycle}: winners {got} expected {last}"

        winners = model.grant(request, limit)
        grant = int(dut.grant_o.value)
        assert grant == sum(1 << i for i in winners), f"cycle {cycle}: grant {grant:x} winners {winners}"
        assert int(dut.grant_count_o.value) == min(bin(request).count("1"), limit)
        for i in winners:
            served[i] += 1
        last = winners
    assert min(served) > 0
