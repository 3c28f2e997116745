import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly


class TwoStageKnockout:
    """Round robin from the offset of each set, decided half in the cycle the set enters and half
    in the next. A request offered in one set sits out the next, and the last winner of a set
    gives the offset of the set two cycles later."""

    def __init__(self, inputs, outputs):
        self.inputs = inputs
        self.first = outputs // 2
        self.offset = 0
        self.busy = 0
        self.carry = ([], 0, 0)

    def cycle(self, request, limit):
        order, set_limit, carry_next = self.carry
        late = order[self.first :][: max(0, set_limit - self.first)]
        offset_next = (late[-1] + 1) % self.inputs if late else carry_next

        offer = request & ~self.busy
        order = [(self.offset + i) % self.inputs for i in range(self.inputs)]
        order = [i for i in order if (offer >> i) & 1]
        early = order[: min(limit, self.first)]
        self.busy = offer & ~sum(1 << i for i in early)
        self.carry = (order, limit, (early[-1] + 1) % self.inputs if early else self.offset)
        self.offset = offset_next
        return late + early, min(len(order), limit), offer


@cocotb.test()
async def knockout_against_round_robin(dut):
    """Exactly min(K, limit) grants per set, in section order, against a two-stage model."""
    inputs = len(dut.request_i)
    outputs = len(dut.win_valid_o)
    index_w = (inputs - 1).bit_length()
    rng = random.Random(21)
    Clock(dut.clk_i, 2, unit="ns").start(start_high=False)
    dut.rst_ni.value = 0
    dut.request_i.value = 0
    dut.limit_i.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    model = TwoStageKnockout(inputs, outputs)
    last = None
    served = [0] * inputs
    held = 0
    for cycle in range(20000):
        await FallingEdge(dut.clk_i)
        # requests stay up until granted, as port registers do, with some fresh ones
        load = rng.choice((0.02, 0.1, 0.3, 0.7, 1.0))
        request = held | sum(1 << i for i in range(inputs) if rng.random() < load)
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

        winners, count, _ = model.cycle(request, limit)
        grant = int(dut.grant_o.value)
        assert grant == sum(1 << i for i in winners), f"cycle {cycle}: grant {grant:x} winners {winners}"
        assert int(dut.grant_count_o.value) == count, f"cycle {cycle}: grant count"
        for i in winners:
            served[i] += 1
        held = request & ~grant
        last = winners
    assert min(served) > 0
