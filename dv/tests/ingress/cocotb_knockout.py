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
    await reset(dut)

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


async def reset(dut):
    Clock(dut.clk_i, 2, unit="ns").start(start_high=False)
    dut.rst_ni.value = 0
    dut.request_i.value = 0
    dut.limit_i.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


# entries freed per cycle by a read side that takes at most two, in repeating patterns, with the
# queue full, so that the credits come to the sets in these patterns
FREED_PATTERNS = {
    "two_in_even_cycles": (2, 0),
    "two_then_one": (2, 1),
    "one_in_three": (1, 0, 0),
    "two_in_three": (0, 2, 0),
    "one_per_cycle": (1,),
    "two_one_zero_one": (2, 1, 0, 1),
}


# the two round robins let credits that come to the sets of one parity starve the registers of
# the other, see the known issues
@cocotb.test(expect_fail=True)
async def full_queue_wait_bound(dut):
    """With the queue full and entries freed in a pattern, every request is taken after at most
    2 (inputs - 1) other grants. A granted input requests again after a delay of two or three
    cycles, so that refills fall into one parity of sets, and the model is checked in every cycle
    as in the random test."""
    inputs = len(dut.request_i)
    outputs = len(dut.win_valid_o)
    rng = random.Random(22)
    await reset(dut)
    model = TwoStageKnockout(inputs, outputs)
    bound = 2 * (inputs - 1)
    worst = {}
    request = (1 << inputs) - 1
    seen = [0] * inputs
    back = {}
    credits = 0
    cycle = 0
    for name, pattern in list(FREED_PATTERNS.items()) + [("random", None)]:
        delay = [rng.choice((2, 3, 4, 5)) if name == "random" else 2 + (i % 2) for i in range(inputs)]
        worst[name] = 0
        for step in range(6000):
            await FallingEdge(dut.clk_i)
            cycle += 1
            for i, when in list(back.items()):
                if when <= cycle:
                    request |= 1 << i
                    seen[i] = 0
                    del back[i]
            limit = min(credits, outputs)
            dut.request_i.value = request
            dut.limit_i.value = limit
            await ReadOnly()
            winners, count, _ = model.cycle(request, limit)
            grant = int(dut.grant_o.value)
            assert grant == sum(1 << i for i in winners), f"{name} cycle {cycle}: grant {grant:x} winners {winners}"
            assert int(dut.grant_count_o.value) == count
            credits -= count
            credits += rng.choice((0, 1, 2)) if pattern is None else pattern[step % len(pattern)]
            for i in range(inputs):
                if (request >> i) & 1:
                    # grants ahead of it in its own set count as well
                    if i in winners:
                        seen[i] += winners.index(i)
                        worst[name] = max(worst[name], seen[i])
                        request &= ~(1 << i)
                        back[i] = cycle + delay[i]
                    else:
                        seen[i] += len(winners)
            waiting = [seen[i] for i in range(inputs) if (request >> i) & 1]
            worst[name] = max([worst[name]] + waiting)
    dut._log.info("most other grants seen by a request, per pattern of freed entries: %s", worst)
    assert max(worst.values()) <= bound, worst
