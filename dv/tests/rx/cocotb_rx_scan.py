import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

# receive chapter, status bitmaps: a pending entry is taken by the ENTRIES-th take after it was
# set, within GROUP takes of its group and its group within ENTRIES / GROUP takes


class Scan:
    """Drives pending_i and take_i from the falling edge and records every take."""

    def __init__(self, dut):
        self.dut = dut
        self.entries = int(dut.ENTRIES.value)
        self.group = int(dut.GROUP.value)
        self.groups = self.entries // self.group
        self.bound = self.entries
        self.pending = 0
        self.cycle = 0
        self.takes = 0
        self.taken_before = False
        self.take_log = []
        self.since = {}
        self.waits = {}

    async def start(self):
        dut = self.dut
        assert len(dut.pending_i) == self.entries
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        dut.rst_ni.value = 0
        dut.pending_i.value = 0
        dut.take_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def set(self, entry):
        if not self.pending >> entry & 1:
            self.pending |= 1 << entry
            self.since[entry] = self.takes

    def clear(self, entry):
        self.pending &= ~(1 << entry)
        self.since.pop(entry, None)

    def wait_of(self, entry):
        """Takes since the entry became pending, its own take included."""
        return self.takes - self.since[entry] + 1

    async def step(self, take_rate=1.0, rng=None):
        """One cycle with the pending set as it stands; returns the entry taken or None."""
        dut = self.dut
        dut.pending_i.value = self.pending
        dut.take_i.value = 0
        await Timer(1, unit="ns")

        valid = int(dut.cand_valid_o.value)
        if self.taken_before:
            assert not valid, f"cycle {self.cycle}: a candidate offered the cycle after a take"
        taken = None
        if valid:
            entry = int(dut.cand_o.value)
            assert int(dut.group_valid_o.value), f"cycle {self.cycle}: candidate without a group"
            assert self.pending >> entry & 1, f"cycle {self.cycle}: entry {entry} offered, not pending"
            if rng is None or rng.random() < take_rate:
                dut.take_i.value = 1
                taken = entry
                wait = self.wait_of(entry)
                self.waits[entry] = max(self.waits.get(entry, 0), wait)
                self.takes += 1
                self.take_log.append((self.cycle, entry, wait))
                self.since[entry] = self.takes
        self.taken_before = taken is not None

        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return taken

    def worst(self):
        """The longest wait in takes, of an entry taken or of one still pending."""
        waits = dict(self.waits)
        for entry, since in self.since.items():
            if self.pending >> entry & 1:
                waits[entry] = max(waits.get(entry, 0), self.takes - since)
        entry = max(waits, key=waits.get)
        return entry, waits[entry]


@cocotb.test()
async def scan_starved_high_entry(dut):
    """The top entry of group 0 stays set while the others are set again after each take."""
    scan = Scan(dut)
    await scan.start()
    top = scan.group - 1
    for entry in range(scan.group):
        scan.set(entry)

    cleared = None
    while scan.takes < 3 * scan.bound:
        if cleared is not None:
            scan.set(cleared)
        taken = await scan.step()
        cleared = None
        if taken is not None and taken != top:
            scan.clear(taken)
            cleared = taken

    tops = [wait for _, entry, wait in scan.take_log if entry == top]
    dut._log.info("entry %d taken %d times in %d takes, waits %s", top, len(tops), scan.takes,
                  tops[:8])
    assert tops, f"entry {top} never taken in {scan.takes} takes"
    worst = max(tops + [scan.wait_of(top) - 1])
    assert worst <= scan.bound, f"entry {top} waited {worst} takes, bound {scan.bound}"


@cocotb.test()
async def scan_random_bounded_wait(dut):
    """Random sets, hot groups and a user that skips at random: every entry is taken within
    the bound, counted in takes from the cycle it became pending."""
    rng = random.Random(41)
    scan = Scan(dut)
    await scan.start()
    entries, group = scan.entries, scan.group

    # phases of sparse, hot-group and heavy sets
    phases = ["sparse", "hot", "heavy", "hot", "sparse", "hot", "heavy"]
    for phase in phases:
        take_rate = rng.choice([1.0, 0.8, 0.5])
        hot = rng.randrange(scan.groups)
        for _ in range(1500):
            if phase == "sparse":
                if rng.random() < 0.2:
                    scan.set(rng.randrange(entries))
            elif phase == "hot":
                for entry in range(hot * group, (hot + 1) * group):
                    if rng.random() < 0.3:
                        scan.set(entry)
                if rng.random() < 0.1:
                    scan.set(rng.randrange(entries))
            else:
                for _ in range(2):
                    scan.set(rng.randrange(entries))
            taken = await scan.step(take_rate, rng)
            if taken is not None:
                scan.clear(taken)
        entry, worst = scan.worst()
        dut._log.info("%s phase, take rate %.1f: %d takes so far, worst wait %d takes (entry %d)",
                      phase, take_rate, scan.takes, worst, entry)

    # drain
    for _ in range(4 * entries + 100):
        if not scan.pending:
            break
        taken = await scan.step()
        if taken is not None:
            scan.clear(taken)
    assert not scan.pending, f"entries {scan.pending:#x} still pending after the drain"
    entry, worst = scan.worst()
    dut._log.info("%d takes in %d cycles, worst wait %d takes (entry %d)", scan.takes,
                  scan.cycle, worst, entry)
    late = sorted((wait, entry) for entry, wait in scan.waits.items() if wait > scan.bound)
    assert not late, f"waits over {scan.bound} takes (wait, entry): {late[-8:]}"


@cocotb.test()
async def scan_cadence(dut):
    """Every group keeps entries pending and every candidate is taken: a take every other
    cycle, and a full set drains at that rate with at most one empty slot per group."""
    rng = random.Random(42)
    scan = Scan(dut)
    await scan.start()
    for entry in range(scan.entries):
        scan.set(entry)

    # entries come back the cycle after their take
    cleared = None
    for _ in range(8 * scan.entries):
        if cleared is not None:
            scan.set(cleared)
        cleared = await scan.step()
        if cleared is not None:
            scan.clear(cleared)
    cycles = [cycle for cycle, _, _ in scan.take_log]
    gaps = {b - a for a, b in zip(cycles, cycles[1:])}
    dut._log.info("first take in cycle %d after reset, gaps %s", cycles[0], sorted(gaps))
    assert cycles[0] <= 4 and gaps == {2}, f"first take {cycles[0]}, gaps {sorted(gaps)}"

    # a random full set, taken until empty
    if cleared is not None:
        scan.set(cleared)
    for entry in range(scan.entries):
        if rng.random() < 0.5:
            scan.clear(entry)
        else:
            scan.set(entry)
    count = bin(scan.pending).count("1")
    start, takes = scan.cycle, scan.takes
    while scan.pending and scan.cycle - start < 4 * scan.entries:
        taken = await scan.step()
        if taken is not None:
            scan.clear(taken)
    assert not scan.pending, f"entries {scan.pending:#x} left"
    assert scan.takes - takes == count
    cycles = scan.cycle - start
    dut._log.info("%d entries drained in %d cycles", count, cycles)
    assert cycles <= 2 * count + 2 * scan.groups + 4, (count, cycles)
