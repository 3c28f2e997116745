import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CORE_W = 5
EP_W = 6
NUM_ENDPOINTS = 64
GROUP_W = 7
ENTRY_W = 1 + CORE_W + 16 + 64
COPY_W = 1 + CORE_W + EP_W + 16 + 64
# bits of thr_cfg_t below sub_mask, peer_mask up to low_mark
SUB_MASK_LSB = 218
ERR_EMPTY_MAP = 4
ERR_TABLE_ECC = 5
WATCHDOG = 100_000
ALL_ENDPOINTS = (1 << NUM_ENDPOINTS) - 1


def make_event(rng, neuron):
    chip = rng.getrandbits(4)
    core = rng.getrandbits(7)
    tick = rng.getrandbits(16)
    payload = rng.getrandbits(8)
    flags = rng.getrandbits(15)
    return (chip << 60) | (core << 53) | (neuron << 39) | (tick << 23) | (payload << 15) | flags


def pack_entry(marker, core, tick, event):
    return (marker << (CORE_W + 16 + 64)) | (core << (16 + 64)) | (tick << 64) | event


def unpack_copy(value):
    return {
        "event": value & ((1 << 64) - 1),
        "tick": (value >> 64) & 0xFFFF,
        "stream": (value >> 80) & ((1 << (CORE_W + EP_W)) - 1),
        "marker": value >> (80 + CORE_W + EP_W),
    }


def table_index(core, event):
    group = (event >> 46) & ((1 << GROUP_W) - 1)
    return (core << GROUP_W) | group


class Bench:
    """Drives entries and table commands; predicts copies from its own copy of the table."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = {}
        self.sub_mask = ALL_ENDPOINTS
        self.entries = deque()  # (marker, core, tick, event)
        self.commands = deque()  # (write, addr, data)
        self.expected = deque()  # copies in order
        self.expected_errors = deque()
        self.responses = deque()
        self.out_ready_rate = 1.0
        self.command_rate = 1.0
        self.lookup_cycles = set()
        self.cycle = 0
        self.copies_out = 0
        self.copies_counted = 0
        self.empties = 0
        self.empties_counted = 0
        self.output_cycles = []
        self.input_cycles = []
        self.errors_lost = 0
        self.corrupt = {}  # table index -> bits flipped in the stored word
        self.cor_pulses = 0
        self.unc_pulses = 0
        self.unc_lookups = 0
        self.write_cycles = []
        self.inject_bits = 0  # bits flipped by the armed injection, 0 when disarmed
        self.inject_done = 0
        for sig in ("in_valid_i", "in_entry_i", "out_ready_i", "tbl_req_valid_i", "tbl_req_write_i",
                    "tbl_req_addr_i", "tbl_req_data_i", "init_done_i", "inject_i"):
            getattr(dut, sig).value = 0
        self.set_sub_mask(ALL_ENDPOINTS)

    def set_sub_mask(self, mask):
        self.sub_mask = mask
        self.dut.cfg_i.value = mask << SUB_MASK_LSB

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        self.table.clear()
        self.entries.clear()
        self.commands.clear()
        self.expected.clear()
        self.expected_errors.clear()
        self.responses.clear()
        self.copies_out = self.copies_counted = 0
        self.empties = self.empties_counted = 0
        await FallingEdge(dut.clk_i)
        # ports stay closed until the sweep ends
        while not int(dut.init_done_o.value):
            assert int(dut.in_ready_o.value) == 0, "entry accepted during the init sweep"
            assert int(dut.tbl_req_ready_o.value) == 0
            await FallingEdge(dut.clk_i)
        dut.init_done_i.value = 1

    def send_event(self, core, neuron):
        tick = self.rng.getrandbits(16)
        self.entries.append((0, core, tick, make_event(self.rng, neuron)))

    def send_marker(self, tick):
        self.entries.append((1, 0, tick, 0))

    def lookup(self, marker, core, tick, event):
        if marker:
            self.expected.append({"marker": 1, "stream": 0, "tick": tick, "event": event})
            return
        index = table_index(core, event)
        if self.corrupt.get(index, 0) >= 2:
            # treated as an empty bitmap, but logged with its own cause
            self.expected_errors.append((ERR_TABLE_ECC, index, tick))
            self.unc_lookups += 1
            self.empties += 1
            return
        bitmap = self.table.get(index, 0) & self.sub_mask
        if bitmap == 0:
            self.expected_errors.append((ERR_EMPTY_MAP, index, tick))
            self.empties += 1
            return
        for ep in range(NUM_ENDPOINTS):
            if (bitmap >> ep) & 1:
                self.expected.append({"marker": 0, "stream": (core << EP_W) | ep, "tick": tick,
                                      "event": event})

    async def step(self):
        dut = self.dut
        lanes = list(self.entries)[:2]
        valid = 0
        packed = 0
        for i, entry in enumerate(lanes):
            valid |= 1 << i
            packed |= pack_entry(*entry) << (ENTRY_W * i)
        dut.in_valid_i.value = valid
        dut.in_entry_i.value = packed
        command = self.commands[0] if self.commands else None
        if command and self.rng.random() >= self.command_rate:
            command = None
        dut.tbl_req_valid_i.value = int(command is not None)
        if command:
            dut.tbl_req_write_i.value = command[0]
            dut.tbl_req_addr_i.value = command[1]
            dut.tbl_req_data_i.value = command[2]
        ready_out = 3 if self.rng.random() < self.out_ready_rate else (
            1 if self.rng.random() < 0.5 else 0)
        dut.out_ready_i.value = ready_out
        await ReadOnly()
        ready = int(dut.in_ready_o.value)
        moved = [i for i in range(len(lanes)) if (ready >> i) & 1]
        for _ in moved:
            self.lookup(*self.entries.popleft())
            self.lookup_cycles.add(self.cycle)
        self.input_cycles.append(len(moved))
        if command and int(dut.tbl_req_ready_o.value):
            assert not moved, "lookup in the cycle of a table command"
            self.commands.popleft()
            write, addr, data = command
            if write:
                self.table[addr] = data
                self.corrupt.pop(addr, None)
                self.write_cycles.append(self.cycle)
                if self.inject_bits and not self.inject_taken:
                    self.corrupt[addr] = self.inject_bits
                    self.inject_taken = True
            elif self.corrupt.get(addr, 0) >= 2:
                self.responses.append(0)
            else:
                self.responses.append(self.table.get(addr, 0))
        if int(dut.tbl_rsp_valid_o.value):
            assert self.responses, "table response without a read"
            want = self.responses.popleft()
            got = int(dut.tbl_rsp_data_o.value)
            assert got == want, f"table read {got:#x}, expected {want:#x}"
        out_valid = int(dut.out_valid_o.value)
        # lanes that are not valid may hold unknown bits, so only taken lanes are converted
        copies = str(dut.out_copy_o.value)
        taken = 0
        for lane in range(2):
            if (out_valid >> lane) & 1 and (ready_out >> lane) & 1:
                copy = unpack_copy(int(copies[len(copies) - COPY_W * (lane + 1):len(copies) - COPY_W * lane], 2))
                assert self.expected, f"unexpected copy {copy}"
                want = self.expected.popleft()
                assert copy == want, f"copy {copy}, expected {want}"
                taken += 0 if copy["marker"] else 1
        assert out_valid in (0, 1, 3), "lane 1 valid without lane 0"
        self.copies_out += taken
        self.output_cycles.append(taken)
        self.copies_counted += int(dut.copies_o.value)
        self.empties_counted += int(dut.empty_map_o.value)
        if int(dut.err_valid_o.value):
            rec = int(dut.err_rec_o.value)
            got = (rec >> 32, (rec >> 16) & 0xFFFF, rec & 0xFFFF)
            assert self.expected_errors, f"unexpected error record {got}"
            want = self.expected_errors.popleft()
            assert got == want, f"error record {got}, expected {want}"
        # a second drop in the cycle of a logged one is passed on as lost
        lost = int(dut.err_lost_o.value)
        if lost:
            assert int(dut.err_valid_o.value), "report lost without one logged"
            assert len(self.expected_errors) >= lost, f"{lost} reports lost, none expected"
            for _ in range(lost):
                self.expected_errors.popleft()
            self.errors_lost += lost
        if int(dut.inject_done_o.value):
            assert self.inject_bits and self.inject_taken, "injection done without a request"
            self.inject_done += 1
            # the registers clear ARMED on the done pulse
            self.inject_bits = 0
        self.cor_pulses += int(dut.ecc_cor_o.value)
        self.unc_pulses += int(dut.ecc_unc_o.value)
        if not self.corrupt:
            assert int(dut.ecc_unc_o.value) == 0 and int(dut.ecc_cor_o.value) == 0
        await FallingEdge(dut.clk_i)
        if not self.inject_bits:
            dut.inject_i.value = 0
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog expired"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        start = self.cycle
        while (self.entries or self.commands or self.expected or self.responses or
               self.expected_errors):
            await self.step()
            assert self.cycle - start < limit, "drain did not finish"
        await self.run(4)
        assert not self.expected_errors, "error records missing"
        assert self.copies_counted == self.copies_out, "copies_o does not match the copies sent"
        assert self.empties_counted == self.empties, "empty_map_o does not match the drops"

    def flip_stored_bits(self, index, bits):
        """Flips data bits of the stored code word in both table copies."""
        for copy in range(2):
            macros = self.dut.g_table[copy].u_table.g_single_port.u_ram.g_macros
            first = next(child for child in macros.g_row[0].g_column[0]
                         if child._name.startswith("g_fakeram"))
            depth = len(first.u_macro.u_model.mem_q)
            column = macros.g_row[index // depth].g_column[0]
            word = getattr(column, first._name).u_macro.u_model.mem_q[index % depth]
            value = int(word.value)
            for bit in bits:
                value ^= 1 << bit
            word.value = value
        self.corrupt[index] = len(bits)

    def arm_injection(self, mem, bits):
        """Drive inject_i as the registers do after an ECC_INJECT write."""
        self.inject_bits = bits
        self.inject_taken = False
        self.dut.inject_i.value = (1 << 5) | (mem << 1) | int(bits == 2)

    def write(self, addr, data):
        self.commands.append((1, addr, data))

    def read(self, addr):
        self.commands.append((0, addr, 0))


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


def random_bitmap(rng, bits):
    value = 0
    for ep in rng.sample(range(NUM_ENDPOINTS), bits):
        value |= 1 << ep
    return value


@cocotb.test()
async def random_bitmaps(dut):
    """Random table contents, random events and markers, backpressure on the copies."""
    bench = await start(dut, 11)
    rng = bench.rng
    cores = list(range(32))
    groups = list(range(8))
    for core in cores:
        for group in groups:
            bits = rng.choice([0, 1, 1, 2, 3, 5, 17, 64])
            bench.write((core << GROUP_W) | group, random_bitmap(rng, bits))
    for _ in range(20):
        bench.read((rng.choice(cores) << GROUP_W) | rng.choice(groups))
    await bench.drain()
    bench.out_ready_rate = 0.7
    for burst in range(20):
        for _ in range(rng.randint(5, 60)):
            bench.send_event(rng.choice(cores), (rng.choice(groups) << 7) | rng.getrandbits(7))
        bench.send_marker(burst)
        await bench.run(rng.randint(0, 40))
    await bench.drain()
    dut._log.info("%d copies, %d empty bitmaps", bench.copies_out, bench.empties)
    assert bench.empties > 10


@cocotb.test()
async def two_copies_per_cycle(dut):
    """One-copy and many-copy events both leave at two copies per cycle."""
    bench = await start(dut, 12)
    rng = bench.rng
    for core in range(4):
        bench.write(core << GROUP_W, 1 << (core * 3))
        bench.write((core << GROUP_W) | 1, random_bitmap(rng, 5))
    await bench.drain()
    for groups, label in (([0], "one copy"), ([1], "five copies"), ([0, 1], "mixed")):
        for _ in range(1000):
            bench.send_event(rng.randrange(4), rng.choice(groups) << 7)
        await bench.run(20)
        begin = len(bench.output_cycles)
        while len(bench.entries) > 10:
            await bench.step()
        window = bench.output_cycles[begin:]
        rate = sum(window) / len(window)
        dut._log.info("%s per event: %.3f copies per cycle over %d cycles", label, rate,
                      len(window))
        assert rate >= 1.95, f"{label}: {rate:.3f} copies per cycle"
        await bench.drain()


@cocotb.test()
async def empty_bitmaps_two_per_cycle(dut):
    """Events with empty bitmaps, alone and after one-copy events, are taken at two per cycle."""
    bench = await start(dut, 17)
    rng = bench.rng
    for core in range(4):
        bench.write(core << GROUP_W, 1 << (core * 3))
    await bench.drain()
    cases = (("empty table", lambda i: 1), ("one copy then empty", lambda i: i % 2))
    for label, group in cases:
        for index in range(1000):
            bench.send_event(rng.randrange(4), group(index) << 7)
        await bench.run(20)
        begin = len(bench.input_cycles)
        while len(bench.entries) > 10:
            await bench.step()
        window = bench.input_cycles[begin:]
        rate = sum(window) / len(window)
        dut._log.info("%s: %.3f events per cycle over %d cycles", label, rate, len(window))
        assert rate >= 1.95, f"{label}: {rate:.3f} events per cycle"
        await bench.drain()
    assert bench.errors_lost > 400, f"only {bench.errors_lost} reports passed on as lost"


@cocotb.test()
async def markers_in_order(dut):
    """Markers keep their place among events, also back to back and in lane 1."""
    bench = await start(dut, 13)
    rng = bench.rng
    bench.write(0, 0b1011)
    bench.write(1 << GROUP_W, 0)
    await bench.drain()
    bench.out_ready_rate = 0.5
    for i in range(400):
        choice = rng.random()
        if choice < 0.3:
            bench.send_marker(i)
        elif choice < 0.4:
            bench.send_event(1, 0)
        else:
            bench.send_event(0, rng.getrandbits(7))
    await bench.drain()


@cocotb.test()
async def table_writes_during_lookups(dut):
    """Writes to an entry under lookup: earlier lookups see the old map, later the new."""
    bench = await start(dut, 14)
    rng = bench.rng
    await bench.drain()
    for _ in range(30):
        for _ in range(rng.randint(4, 20)):
            bench.send_event(5, rng.getrandbits(7))
        bench.write(5 << GROUP_W, random_bitmap(rng, rng.choice([0, 1, 2, 4])))
    # offer the writes now and then, so that they land between lookups
    bench.command_rate = 0.1
    await bench.drain()
    assert len(bench.write_cycles) == 30
    between = [w for w in bench.write_cycles
               if w - 1 in bench.lookup_cycles and w + 1 in bench.lookup_cycles]
    dut._log.info("%d of 30 writes had lookups in the cycles before and after", len(between))
    assert len(between) >= 10, "writes did not land between lookups"


@cocotb.test()
async def sub_mask_masking(dut):
    """Copies go only to subscribed endpoints; a fully masked map is an empty map."""
    bench = await start(dut, 15)
    rng = bench.rng
    for core in range(8):
        bench.write(core << GROUP_W, random_bitmap(rng, 8))
    await bench.drain()
    for mask in (random_bitmap(rng, 32), 0xF0F0_0000_0000_0F0F, 0, ALL_ENDPOINTS):
        bench.set_sub_mask(mask)
        for _ in range(150):
            bench.send_event(rng.randrange(8), 0)
        await bench.drain()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with copies in flight; the table is cleared and the first access works."""
    bench = await start(dut, 16)
    rng = bench.rng
    bench.write(0, 0xFF)
    await bench.drain()
    for _ in range(100):
        bench.send_event(0, 0)
    await bench.run(25)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    assert int(dut.out_valid_o.value) == 0 and int(dut.in_ready_o.value) == 0
    await bench.reset()
    # first cycle after the sweep: a read of the cleared entry and an event for it
    bench.read(0)
    bench.send_event(0, 0)
    await bench.drain()
    assert bench.empties == 1
    bench.write(0, 0x3)
    bench.send_event(0, 0)
    await bench.drain()
    assert bench.copies_out == 2


@cocotb.test()
async def table_ecc_errors(dut):
    """A single flipped bit is corrected; a double one drops the event and logs the index."""
    bench = await start(dut, 17)
    rng = bench.rng
    single, double = (3 << GROUP_W) | 9, (4 << GROUP_W) | 100
    bench.write(single, 0b110)
    bench.write(double, 0b1)
    await bench.drain()
    bench.flip_stored_bits(single, [5])
    bench.flip_stored_bits(double, [2, 30])
    for _ in range(60):
        core, group = rng.choice([(3, 9), (4, 100)])
        bench.send_event(core, group << 7)
    bench.read(single)
    await bench.drain()
    dut._log.info("%d corrected and %d uncorrectable pulses, %d dropped lookups",
                  bench.cor_pulses, bench.unc_pulses, bench.unc_lookups)
    assert bench.cor_pulses >= 1 and bench.unc_pulses >= 1 and bench.unc_lookups >= 1
    assert bench.unc_pulses <= bench.unc_lookups
    # a rewrite stores a clean word again
    bench.write(double, 0b1)
    bench.send_event(4, 100 << 7)
    await bench.drain()


MEM_MCAST = 0
MEM_RETX_DATA = 1


@cocotb.test()
async def table_ecc_injected(dut):
    """Errors planted through the injection port: single corrected, double dropped until rewritten."""
    bench = await start(dut, 18)
    rng = bench.rng
    good, single, double = (1 << GROUP_W) | 3, (2 << GROUP_W) | 40, (5 << GROUP_W) | 77
    bench.write(good, 0b1001)
    await bench.drain()

    # a request for another memory is never taken here
    bench.arm_injection(MEM_RETX_DATA, 2)
    bench.inject_taken = True
    bench.write(double, 0b110)
    await bench.drain()
    assert bench.inject_done == 0
    bench.inject_bits = 0
    await bench.run(2)

    # one flipped bit, the request held over several idle cycles first
    bench.arm_injection(MEM_MCAST, 1)
    await bench.run(20)
    assert bench.inject_done == 0, "done without a write"
    bench.write(single, 0b11 << 20)
    bench.write(good, 0b1001)
    await bench.drain()
    assert bench.inject_done == 1 and bench.corrupt == {single: 1}, bench.corrupt

    # two flipped bits
    bench.arm_injection(MEM_MCAST, 2)
    bench.write(double, 0b110)
    await bench.drain()
    assert bench.inject_done == 2 and bench.corrupt == {single: 1, double: 2}, bench.corrupt

    # events on all three entries, backpressure on the copies, table reads among them
    bench.out_ready_rate = 0.7
    unc_before = bench.unc_pulses
    for _ in range(150):
        core, group = rng.choice([(1, 3), (2, 40), (5, 77)])
        bench.send_event(core, (group << 7) | rng.getrandbits(7))
    bench.read(double)
    bench.read(single)
    await bench.drain()
    dut._log.info("%d dropped lookups, %d uncorrectable and %d corrected pulses",
                  bench.unc_lookups, bench.unc_pulses - unc_before, bench.cor_pulses)
    assert bench.unc_lookups > 20 and bench.cor_pulses > 20
    assert bench.unc_pulses - unc_before >= 1

    # the entry stays bad until software writes it again
    lookups = bench.unc_lookups
    for _ in range(10):
        bench.send_event(5, 77 << 7)
    await bench.drain()
    assert bench.unc_lookups == lookups + 10
    bench.write(double, 0b110)
    bench.read(double)
    for _ in range(10):
        bench.send_event(5, 77 << 7)
    await bench.drain()
    assert bench.unc_lookups == lookups + 10, "a rewritten entry still drops events"
