import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

SLICE = 64


def check_width(data_w):
    # Hsiao SECDED check bits, 57 data bits raised to 8
    for limit, bits in [(1, 3), (4, 4), (11, 5), (26, 6), (56, 7), (64, 8)]:
        if data_w <= limit:
            return bits
    raise ValueError(data_w)


def slice_layout(width):
    """(code base, code width) of every 64-bit slice, low slice first."""
    layout, base = [], 0
    for start in range(0, width, SLICE):
        data_w = min(SLICE, width - start)
        layout.append((base, data_w + check_width(data_w)))
        base += data_w + check_width(data_w)
    return layout


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.words = int(dut.WORDS.value)
        self.width = len(dut.wr_data_i)
        self.two_port = int(dut.TWO_PORT.value)
        self.layout = slice_layout(self.width)
        self.code_w = sum(w for _, w in self.layout)

    def idle(self):
        dut = self.dut
        dut.rd_req_i.value = 0
        dut.wr_req_i.value = 0
        dut.rd_addr_i.value = 0
        dut.wr_addr_i.value = 0
        dut.wr_data_i.value = 0
        dut.inj_arm_i.value = 0
        dut.inj_two_i.value = 0
        dut.flip_enable_i.value = 0
        dut.flip_mask_i.value = 0

    async def reset(self):
        """Reset, then count the cycles until init_done_o."""
        dut = self.dut
        self.idle()
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cycles = 0
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            cycles += 1
            assert cycles <= self.words + 4, "init sweep did not end"
        return cycles

    async def write(self, addr, data, mask=0):
        dut = self.dut
        dut.wr_req_i.value = 1
        dut.wr_addr_i.value = addr
        dut.wr_data_i.value = data
        dut.flip_mask_i.value = mask
        dut.flip_enable_i.value = int(mask != 0)
        await FallingEdge(self.dut.clk_i)
        dut.wr_req_i.value = 0
        dut.flip_enable_i.value = 0
        dut.flip_mask_i.value = 0

    async def read(self, addr):
        dut = self.dut
        dut.rd_req_i.value = 1
        dut.rd_addr_i.value = addr
        await RisingEdge(dut.clk_i)
        # move the address away so that err_addr_o must come from the request
        dut.rd_req_i.value = 0
        dut.rd_addr_i.value = (addr + 1) % self.words
        await FallingEdge(dut.clk_i)
        return self.sample()

    def sample(self):
        dut = self.dut
        return (
            int(dut.rd_data_o.value),
            int(dut.err_cor_o.value),
            int(dut.err_unc_o.value),
            int(dut.err_addr_o.value),
        )


@cocotb.test()
async def ecc_ram_all(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    bench = Bench(dut)
    rng = random.Random(31 + bench.words + bench.width)
    assert len(dut.flip_mask_i) == bench.code_w, f"code width {len(dut.flip_mask_i)}"

    # init sweep, then every word reads as zero
    cycles = await bench.reset()
    assert cycles == bench.words, f"sweep took {cycles} cycles"
    for addr in range(bench.words):
        assert await bench.read(addr) == (0, 0, 0, addr)

    # clean writes and reads
    model = {}
    for _ in range(200):
        addr = rng.randrange(bench.words)
        model[addr] = rng.getrandbits(bench.width)
        await bench.write(addr, model[addr])
    for addr, data in model.items():
        assert await bench.read(addr) == (data, 0, 0, addr)

    # every single-bit flip is corrected and flagged once
    corrected = 0
    for bit in range(bench.code_w):
        addr = rng.randrange(bench.words)
        data = rng.getrandbits(bench.width)
        await bench.write(addr, data, 1 << bit)
        got = await bench.read(addr)
        assert got == (data, 1, 0, addr), f"bit {bit}: {got}"
        corrected += got[1]
        dut._log.debug("bit %d corrected", bit)
    assert corrected == bench.code_w

    # two flips in one slice are detected, in two slices both are corrected
    detected = 0
    for _ in range(300):
        base, code_w = rng.choice(bench.layout)
        first, second = rng.sample(range(base, base + code_w), 2)
        addr = rng.randrange(bench.words)
        data = rng.getrandbits(bench.width)
        await bench.write(addr, data, (1 << first) | (1 << second))
        _, cor, unc, err_addr = await bench.read(addr)
        assert (cor, unc, err_addr) == (0, 1, addr), f"bits {first},{second}"
        detected += unc
    assert detected == 300
    if len(bench.layout) > 1:
        for _ in range(50):
            (base_a, width_a), (base_b, width_b) = rng.sample(bench.layout, 2)
            mask = (1 << rng.randrange(base_a, base_a + width_a)) | (
                1 << rng.randrange(base_b, base_b + width_b)
            )
            addr = rng.randrange(bench.words)
            data = rng.getrandbits(bench.width)
            await bench.write(addr, data, mask)
            assert await bench.read(addr) == (data, 1, 0, addr)

    # back-to-back reads report each address in turn
    addrs = [rng.randrange(bench.words) for _ in range(16)]
    flips = {}
    for addr in set(addrs):
        data = rng.getrandbits(bench.width)
        bit = rng.randrange(bench.code_w) if rng.random() < 0.5 else None
        flips[addr] = (data, bit is not None)
        await bench.write(addr, data, 0 if bit is None else 1 << bit)
    dut.rd_req_i.value = 1
    dut.rd_addr_i.value = addrs[0]
    for index in range(len(addrs)):
        await RisingEdge(dut.clk_i)
        if index + 1 < len(addrs):
            dut.rd_addr_i.value = addrs[index + 1]
        else:
            dut.rd_req_i.value = 0
        await FallingEdge(dut.clk_i)
        got = bench.sample()
        data, flipped = flips[addrs[index]]
        assert got == (data, int(flipped), 0, addrs[index])

    # same-cycle read and write on the two-port array returns the old word
    if bench.two_port:
        addr = rng.randrange(bench.words)
        old = rng.getrandbits(bench.width)
        new = rng.getrandbits(bench.width)
        await bench.write(addr, old)
        dut.rd_req_i.value = 1
        dut.rd_addr_i.value = addr
        dut.wr_req_i.value = 1
        dut.wr_addr_i.value = addr
        dut.wr_data_i.value = new
        await FallingEdge(dut.clk_i)
        bench.idle()
        assert bench.sample() == (old, 0, 0, addr)
        assert await bench.read(addr) == (new, 0, 0, addr)

    # armed injection flips data bit 0, or bits 0 and 1, of the next write only
    async def check_injected(addr, data, two):
        got = await bench.read(addr)
        if two:
            assert got[1:] == (0, 1, addr), f"two-bit injection read {got}"
        else:
            assert got == (data, 1, 0, addr), f"one-bit injection read {got}"

    for two in (0, 1, 0, 1):
        first, second, third = rng.sample(range(bench.words), 3)
        data = [rng.getrandbits(bench.width) for _ in range(3)]
        dut.inj_two_i.value = two
        dut.inj_arm_i.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            assert not int(dut.inj_done_o.value), "done without a write"
        done = 0
        dut.wr_req_i.value = 1
        dut.wr_addr_i.value = first
        dut.wr_data_i.value = data[0]
        await FallingEdge(dut.clk_i)
        dut.wr_addr_i.value = second
        dut.wr_data_i.value = data[1]
        done += int(dut.inj_done_o.value)
        await FallingEdge(dut.clk_i)
        dut.wr_req_i.value = 0
        done += int(dut.inj_done_o.value)
        # the arm input stays high while the done pulse travels back
        await FallingEdge(dut.clk_i)
        done += int(dut.inj_done_o.value)
        await bench.write(third, data[2])
        done += int(dut.inj_done_o.value)
        assert done == 1, f"{done} done pulses"
        dut.inj_arm_i.value = 0
        await check_injected(first, data[0], two)
        assert await bench.read(second) == (data[1], 0, 0, second)
        assert await bench.read(third) == (data[2], 0, 0, third)

        # after the arm input drops, a new request is taken again
        dut.inj_arm_i.value = 1
        await bench.write(second, data[1])
        dut.inj_arm_i.value = 0
        await FallingEdge(dut.clk_i)
        await check_injected(second, data[1], two)

    # reset in mid-traffic clears the array again
    dut.wr_req_i.value = 1
    dut.wr_addr_i.value = 1
    dut.wr_data_i.value = rng.getrandbits(bench.width)
    await ClockCycles(dut.clk_i, 1)
    assert await bench.reset() == bench.words
    for addr in list(model)[:20] + [1]:
        assert await bench.read(addr) == (0, 0, 0, addr)

    # a write in the first cycle after the sweep
    await bench.write(0, 0x5A)
    assert await bench.read(0) == (0x5A, 0, 0, 0)
