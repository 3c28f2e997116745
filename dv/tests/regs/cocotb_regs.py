import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly
from cocotbext.apb import ApbBus, ApbMaster

from regs_model import (
    CAUSES,
    CORE_COUNT_MAX,
    DROP_DISABLED,
    DROP_POLICE,
    DROP_RANGE,
    INT_BITS,
    LOG_DEPTH,
    NUM_INT,
    NUM_MEMS,
    NUM_STATS,
    OVERFLOW_MAX,
    RO,
    RW,
    SIZES,
    SPECIAL,
    STAT_MOD,
    W1C,
    WO,
    RegModel,
    unmapped_offsets,
)

SIZE = os.environ.get("THR_REGS_SIZE", "full")
NUM_ERR_SRC = 5
STAT_INC_W = 6
WATCHDOG_CYCLES = 200_000
SEED = 7

# settings outputs checked against the map, as (port, register, field shift, field mask)
CFG_PORTS = [
    ("cfg_enable_o", "CTRL", 0, 0x1),
    ("cfg_local_ep_o", "LOCAL_EP", 0, 0x3F),
    ("cfg_epoch_o", "EPOCH", 0, 0xF),
    ("cfg_reset_id_o", "RESET_ID", 0, 0xFF),
    ("cfg_base_timeout_o", "BASE_TIMEOUT", 0, 0xFFFF),
    ("cfg_ack_count_o", "ACK_CTRL", 0, 0xF),
    ("cfg_ack_age_o", "ACK_CTRL", 8, 0xFF),
    ("cfg_nak_holdoff_o", "NAK_HOLDOFF", 0, 0xFFFF),
    ("cfg_tc_resend_o", "TC_RESEND", 0, 0xFFFF),
    ("cfg_tick_timeout_o", "TICK_TIMEOUT", 0, 0xFFFFFF),
    ("cfg_rnr_threshold_o", "RNR_CTRL", 0, 0x3FF),
    ("cfg_rnr_pause_o", "RNR_CTRL", 16, 0xFFFF),
    ("cfg_rob_reserve_o", "ROB_RESERVE", 0, 0x3FF),
    ("cfg_silence_timeout_o", "SILENCE_TIMEOUT", 0, 0xFFFFFF),
    ("cfg_low_mark_o", "LOW_MARK", 0, 0x3FF),
]

POLICE_PORTS = [
    ("police_enable_o", "POLICE_CFG", 0, 1),
    ("police_peak_depth_o", "POLICE_CFG", 8, 8),
    ("police_burst_o", "POLICE_CFG", 16, 12),
    ("police_peak_rate_o", "POLICE_PEAK", 0, 16),
    ("police_sustained_rate_o", "POLICE_SUST", 0, 16),
]


def val(sig):
    return int(sig.value)


class TableModel:
    """Multicast table seen from the registers: ready only after init, read answer two cycles later."""

    def __init__(self, dut, rng, entries):
        self.dut = dut
        self.rng = rng
        self.entries = entries
        self.mem = {}
        self.ready_prob = 0.5
        self.pipe = deque([None, None])
        self.requests = []
        self.early_requests = 0

    def reset(self):
        self.pipe = deque([None, None])
        self.dut.tbl_req_ready_i.value = 0
        self.dut.tbl_rsp_valid_i.value = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not val(dut.rst_ni):
                self.reset()
                continue
            answer = self.pipe.popleft()
            if answer is None:
                dut.tbl_rsp_valid_i.value = 0
                dut.tbl_rsp_data_i.value = self.rng.getrandbits(len(dut.tbl_rsp_data_i))
            else:
                dut.tbl_rsp_valid_i.value = 1
                dut.tbl_rsp_data_i.value = answer
            init = val(dut.init_done_i)
            ready = init and self.rng.random() < self.ready_prob
            dut.tbl_req_ready_i.value = int(ready)
            await ReadOnly()
            taken = None
            if val(dut.tbl_req_valid_o):
                if not init:
                    self.early_requests += 1
                if ready:
                    addr = val(dut.tbl_req_addr_o)
                    if val(dut.tbl_req_write_o):
                        self.mem[addr] = val(dut.tbl_req_data_o)
                        self.requests.append(("write", addr, self.mem[addr]))
                    else:
                        taken = self.mem.get(addr, 0)
                        self.requests.append(("read", addr, taken))
            self.pipe.append(taken)


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(SEED)
        self.size = SIZE
        self.cores = SIZES[SIZE]["cores"]
        self.endpoints = SIZES[SIZE]["endpoints"]
        self.model = RegModel(SIZE)
        self.table = TableModel(dut, self.rng, SIZES[SIZE]["table_entries"])
        self.cycle = 0
        self.apb = None
        self.status = dict.fromkeys(("init_done", "tick_seen", "cur_tick", "release_tick",
                                     "vc0_credits", "vc1_credits", "free_slots", "rob_free",
                                     "pair_up"), 0)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        assert len(dut.cfg_core_enable_o) == self.cores
        assert len(dut.cfg_sub_mask_o) == self.endpoints
        assert len(dut.stat_inc_i) == NUM_STATS * STAT_INC_W, "counter count differs from the map"
        self.idle_inputs()
        dut.rst_ni.value = 0
        self.new_master()
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.table.run())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def new_master(self):
        if self.apb is not None:
            self.apb._run_coroutine_obj.kill()
        dut = self.dut
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk_i, timeout_max=WATCHDOG_CYCLES)
        self.apb.return_int = True

    def idle_inputs(self):
        dut = self.dut
        dut.init_done_i.value = 0
        for name in ("status_init_done_i", "status_tick_seen_i", "status_cur_tick_i",
                     "status_release_tick_i", "status_vc0_credits_i", "status_vc1_credits_i",
                     "status_free_slots_i", "status_rob_free_i", "status_pair_up_i",
                     "tbl_req_ready_i",
                     "tbl_rsp_valid_i", "tbl_rsp_data_i", "int_set_i", "core_flag_set_i",
                     "err_valid_i", "err_cause_i", "err_id_i", "err_tick_i", "stat_inc_i",
                     "core_drop_valid_i", "core_drop_cause_i", "inject_done_i",
                     "err_lost_i"):
            getattr(dut, name).value = 0

    async def watchdog(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

    # register access by name

    async def read(self, name, error=False):
        return await self.apb.read(self.model.map[name].offset, error_expected=error)

    async def write(self, name, data, strb=-1, error=False):
        await self.apb.write(self.model.map[name].offset, data, strb=strb, error_expected=error)
        if not error:
            self.model.write(name, data)

    async def check_model(self, names=None):
        for name in names or self.model.map:
            expected = self.model.expect(name)
            if expected is None:
                continue
            got = await self.read(name)
            assert got == expected, f"{name}: read {got:#x}, expected {expected:#x}"
        await self.check_ports()

    async def check_ports(self):
        await FallingEdge(self.dut.clk_i)
        values = self.model.values
        for port, reg, shift, mask in CFG_PORTS:
            got = val(getattr(self.dut, port))
            assert got == (values[reg] >> shift) & mask, f"{port} = {got:#x}"
        assert val(self.dut.cfg_core_enable_o) == values["CORE_ENABLE"]
        for mask in ("SUB_MASK", "PEER_MASK"):
            expected = values[f"{mask}_LO"] | (values[f"{mask}_HI"] << 32)
            got = val(getattr(self.dut, f"cfg_{mask.lower()}_o"))
            assert got == expected, f"{mask} port {got:#x}, expected {expected:#x}"
        for port, reg, shift, width in POLICE_PORTS:
            packed = val(getattr(self.dut, port))
            for c in range(self.cores):
                got = (packed >> (width * c)) & ((1 << width) - 1)
                expected = (values[f"{reg}[{c}]"] >> shift) & ((1 << width) - 1)
                assert got == expected, f"{port}[{c}] = {got:#x}, expected {expected:#x}"

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.dut.init_done_i.value = 0
        self.new_master()
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()

    def set_status(self, **fields):
        self.status.update(fields)
        for name, value in fields.items():
            getattr(self.dut, f"status_{name}_i").value = value
        s = self.status
        self.model.status = {
            "STATUS": s["init_done"] | (s["tick_seen"] << 1) | (s["cur_tick"] << 16),
            "RELEASE_TICK": s["release_tick"],
            "CREDITS": s["vc0_credits"] | (s["vc1_credits"] << 8),
            "FREE": s["free_slots"] | (s["rob_free"] << 16),
            "PAIR_UP_LO": s["pair_up"] & 0xFFFFFFFF,
            "PAIR_UP_HI": s["pair_up"] >> 32,
        }

    async def pulse_in_access(self, offset, signal, value):
        """Drive a set pulse in exactly the access cycle of the next write to offset."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if (val(dut.s_apb_psel) and val(dut.s_apb_penable) and val(dut.s_apb_pwrite)
                    and val(dut.s_apb_paddr) == offset):
                signal.value = value
                await FallingEdge(dut.clk_i)
                signal.value = 0
                return


async def settle(dut, cycles=3):
    """Let a write that just ended and the registered irq take effect."""
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value and the settings ports carry the defaults."""
    env = Env(dut)
    await env.start()
    await env.check_model()
    assert val(dut.irq_o) == 0
    for name, reg in env.model.map.items():
        if reg.array in ("STAT", "CORE_DROP0", "CORE_DROP1") or name in ("LOG_STATUS",
                                                                          "LOG_DATA0",
                                                                          "LOG_DATA1"):
            assert await env.read(name) == 0, name


@cocotb.test()
async def read_write_fields(dut):
    """Random and all-ones writes to every RW register read back masked; RO status reads through."""
    env = Env(dut)
    await env.start()
    rw = [n for n, r in env.model.map.items() if r.access == RW and n not in SPECIAL]
    for pattern in ("ones", "random", "random", "zeros"):
        for name in rw:
            data = {"ones": 0xFFFFFFFF, "zeros": 0}.get(pattern, env.rng.getrandbits(32))
            await env.write(name, data)
        await env.check_model(rw)
    for name in [n for n, r in env.model.map.items()
                 if r.access == WO and n != "TBL_CMD" and n not in SPECIAL]:
        await env.write(name, 0xFFFFFFFF)
        assert await env.read(name) == 0
    for _ in range(4):
        env.set_status(init_done=env.rng.getrandbits(1), tick_seen=env.rng.getrandbits(1),
                       cur_tick=env.rng.getrandbits(16), release_tick=env.rng.getrandbits(16),
                       vc0_credits=env.rng.getrandbits(7), vc1_credits=env.rng.getrandbits(7),
                       free_slots=env.rng.getrandbits(9), rob_free=env.rng.getrandbits(10),
                       pair_up=env.rng.getrandbits(env.endpoints))
        await env.check_model(["STATUS", "RELEASE_TICK", "CREDITS", "FREE", "PAIR_UP_LO",
                               "PAIR_UP_HI", "ID", "CONFIG"])


@cocotb.test()
async def refused_accesses(dut):
    """Unmapped, read-only, partial-strobe and double table commands end in PSLVERR and change nothing."""
    env = Env(dut)
    await env.start()
    rw = [n for n, r in env.model.map.items() if r.access == RW and n not in SPECIAL]
    for name in rw:
        await env.write(name, env.rng.getrandbits(32))
    dut.int_set_i.value = 0xFF
    dut.core_flag_set_i.value = (1 << env.cores) - 1
    await RisingEdge(dut.clk_i)
    dut.int_set_i.value = 0
    dut.core_flag_set_i.value = 0
    env.model.values["INT_STATUS"] = 0xFF
    env.model.values["CORE_FLAGS"] = (1 << env.cores) - 1
    await env.check_model()

    for offset in unmapped_offsets(SIZE):
        await env.apb.read(offset, error_expected=True)
        await env.apb.write(offset, 0xFFFFFFFF, error_expected=True)
    for name, reg in env.model.map.items():
        if reg.access == RO:
            await env.write(name, 0xFFFFFFFF, error=True)
    for name, reg in env.model.map.items():
        if reg.access in (RW, W1C) or name in ("LOG_POP", "TBL_CMD", "STREAM_CLEAR", "RESYNC"):
            for strb in (0x0, 0x1, 0x7, 0xE, 0x5):
                await env.write(name, 0xFFFFFFFF, strb=strb, error=True)
    dut.init_done_i.value = 1
    await env.write("TBL_CMD", 0x3, error=True)
    await env.write("TBL_CMD", 0xFFFFFFFF, error=True)
    await ClockCycles(dut.clk_i, 5)
    assert env.table.requests == [], "a refused table command reached the table"
    await env.check_model()


@cocotb.test()
async def write_one_to_clear(dut):
    """W1C clears only the written ones, a set in the clearing cycle wins, irq follows status and enable."""
    env = Env(dut)
    await env.start()
    int_off = env.model.map["INT_STATUS"].offset
    flag_off = env.model.map["CORE_FLAGS"].offset
    all_cores = (1 << env.cores) - 1

    for _ in range(6):
        bits = env.rng.getrandbits(NUM_INT)
        flags = env.rng.getrandbits(env.cores)
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = bits
        dut.core_flag_set_i.value = flags
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = 0
        dut.core_flag_set_i.value = 0
        env.model.values["INT_STATUS"] |= bits
        env.model.values["CORE_FLAGS"] |= flags
        await env.check_model(["INT_STATUS", "CORE_FLAGS"])

        clear = env.rng.getrandbits(NUM_INT)
        keep = env.rng.getrandbits(NUM_INT)
        pulse = cocotb.start_soon(env.pulse_in_access(int_off, dut.int_set_i, keep))
        await env.write("INT_STATUS", clear)
        await pulse
        env.model.values["INT_STATUS"] |= keep
        clear_flags = env.rng.getrandbits(env.cores)
        keep_flags = env.rng.getrandbits(env.cores)
        pulse = cocotb.start_soon(env.pulse_in_access(flag_off, dut.core_flag_set_i, keep_flags))
        await env.write("CORE_FLAGS", clear_flags)
        await pulse
        env.model.values["CORE_FLAGS"] |= keep_flags
        await env.check_model(["INT_STATUS", "CORE_FLAGS"])

    await env.write("INT_STATUS", 0xFF)
    await env.write("CORE_FLAGS", all_cores)
    await env.check_model(["INT_STATUS", "CORE_FLAGS"])

    # interrupt line
    for bit in range(NUM_INT):
        await env.write("INT_ENABLE", 1 << bit)
        await settle(dut)
        assert val(dut.irq_o) == 0
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = 0xFF ^ (1 << bit)
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = 0
        await settle(dut)
        assert val(dut.irq_o) == 0, "irq from a disabled bit"
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = 1 << bit
        await FallingEdge(dut.clk_i)
        dut.int_set_i.value = 0
        await settle(dut)
        assert val(dut.irq_o) == 1, f"no irq from bit {bit}"
        await env.write("INT_ENABLE", 0)
        await settle(dut)
        assert val(dut.irq_o) == 0
        await env.write("INT_ENABLE", 0xFF)
        await settle(dut)
        assert val(dut.irq_o) == 1
        await env.write("INT_STATUS", 0xFF)
        await settle(dut)
        assert val(dut.irq_o) == 0, "irq stays after clear"
    env.model.values["INT_ENABLE"] = 0xFF
    env.model.values["INT_STATUS"] = 0
    await env.check_model(["INT_STATUS", "INT_ENABLE"])


@cocotb.test()
async def table_commands(dut):
    """Table writes and reads wait for init and for the table, read answers land in TBL_DATA."""
    env = Env(dut)
    await env.start()
    table = env.table
    index_mask = env.model.map["TBL_ADDR"].mask
    lo_mask = env.model.map["TBL_DATA_LO"].mask
    hi_mask = env.model.map["TBL_DATA_HI"].mask

    # a command before init waits for it
    await env.write("TBL_ADDR", 5)
    await env.write("TBL_DATA_LO", 0x1234_5678)
    await env.write("TBL_DATA_HI", 0x9ABC_DEF0)
    start = env.cycle
    cmd = cocotb.start_soon(env.write("TBL_CMD", 0x1))
    await ClockCycles(dut.clk_i, 40)
    assert not cmd.done(), "table command ended before init"
    assert table.requests == []
    dut.init_done_i.value = 1
    await cmd
    assert env.cycle - start > 40
    assert table.requests == [("write", 5, 0x1234_5678 | ((0x9ABC_DEF0 & hi_mask) << 32))]

    # random commands against the table model
    reference = {5: table.mem[5]}
    for step in range(60):
        table.ready_prob = env.rng.choice([0.1, 0.5, 1.0])
        addr = env.rng.getrandbits(16) & index_mask
        if env.rng.random() < 0.3 and reference:
            addr = env.rng.choice(list(reference))
        await env.write("TBL_ADDR", env.rng.getrandbits(32))
        await env.write("TBL_ADDR", addr)
        if env.rng.random() < 0.5:
            lo, hi = env.rng.getrandbits(32), env.rng.getrandbits(32)
            await env.write("TBL_DATA_LO", lo)
            await env.write("TBL_DATA_HI", hi)
            await env.write("TBL_CMD", 0x1)
            reference[addr] = (lo & lo_mask) | ((hi & hi_mask) << 32)
            assert table.mem[addr] == reference[addr]
        else:
            await env.write("TBL_CMD", 0x2)
            expected = reference.get(addr, 0)
            env.model.values["TBL_DATA_LO"] = expected & 0xFFFFFFFF
            env.model.values["TBL_DATA_HI"] = expected >> 32
            await env.check_model(["TBL_DATA_LO", "TBL_DATA_HI", "TBL_ADDR"])
    await env.write("TBL_CMD", 0x0)
    assert table.early_requests == 0


@cocotb.test()
async def error_log(dut):
    """Order, lowest source first, overflow counts for losers and a full log, saturation, pop."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    log = deque()
    overflow = 0
    cause_values = list(CAUSES.values())

    def record():
        return (rng.choice(cause_values), rng.getrandbits(16), rng.getrandbits(16))

    async def report(cycles, density):
        nonlocal overflow
        lost = False
        logged = False
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            valid = 0
            recs = [record() for _ in range(NUM_ERR_SRC)]
            for src in range(NUM_ERR_SRC):
                if rng.random() < density:
                    valid |= 1 << src
            dut.err_valid_i.value = valid
            dut.err_cause_i.value = sum(r[0] << (5 * i) for i, r in enumerate(recs))
            dut.err_id_i.value = sum(r[1] << (16 * i) for i, r in enumerate(recs))
            dut.err_tick_i.value = sum(r[2] << (16 * i) for i, r in enumerate(recs))
            sources = [s for s in range(NUM_ERR_SRC) if valid >> s & 1]
            if sources:
                if len(log) < LOG_DEPTH:
                    log.append(recs[sources[0]])
                    logged = True
                    losses = len(sources) - 1
                else:
                    losses = len(sources)
                overflow = min(OVERFLOW_MAX, overflow + losses)
                lost = lost or losses > 0
        await FallingEdge(dut.clk_i)
        dut.err_valid_i.value = 0
        return logged, lost

    async def check_log():
        status = await env.read("LOG_STATUS")
        assert status == len(log) | (overflow << 8), f"LOG_STATUS {status:#x}, log {len(log)} ovf {overflow}"
        head = log[0] if log else (0, 0, 0)
        assert await env.read("LOG_DATA0") == head[0] | (head[1] << 16)
        assert await env.read("LOG_DATA1") == head[2]

    async def pop(count):
        for _ in range(count):
            await env.write("LOG_POP", 0)
            if log:
                log.popleft()
            await check_log()

    await check_log()
    await pop(2)

    # one source per cycle, in order
    for src in range(NUM_ERR_SRC):
        await FallingEdge(dut.clk_i)
        dut.err_valid_i.value = 1 << src
        dut.err_cause_i.value = sum((CAUSES["CRC"] + i) << (5 * i) for i in range(NUM_ERR_SRC))
        dut.err_id_i.value = sum((0x100 + i) << (16 * i) for i in range(NUM_ERR_SRC))
        dut.err_tick_i.value = sum((0x200 + i) << (16 * i) for i in range(NUM_ERR_SRC))
        log.append((CAUSES["CRC"] + src, 0x100 + src, 0x200 + src))
    await FallingEdge(dut.clk_i)
    dut.err_valid_i.value = 0
    await check_log()
    assert await env.read("INT_STATUS") == 1 << INT_BITS["ERROR_LOGGED"]
    await pop(NUM_ERR_SRC)
    await env.write("INT_STATUS", 0xFF)

    # several sources at once
    logged, lost = await report(8, 0.5)
    await check_log()
    expected_int = (logged << INT_BITS["ERROR_LOGGED"]) | (lost << INT_BITS["LOG_OVERFLOW"])
    assert await env.read("INT_STATUS") == expected_int
    await pop(len(log) + 1)

    # fill, overflow, drain, refill
    await report(40, 0.3)
    assert len(log) == LOG_DEPTH
    await check_log()
    await pop(5)
    await report(10, 0.2)
    await check_log()
    await pop(LOG_DEPTH + 2)

    # saturation
    await report(200, 0.9)
    assert overflow == OVERFLOW_MAX
    await check_log()
    await pop(3)
    await report(5, 0.9)
    await check_log()
    assert await env.read("INT_STATUS") & (1 << INT_BITS["LOG_OVERFLOW"])


@cocotb.test()
async def statistics(dut):
    """Wrapping 32-bit counters and saturating per-core drop counters against sums in the model."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    stats = [0] * NUM_STATS
    drops = [[0, 0, 0] for _ in range(env.cores)]

    async def check():
        await ClockCycles(dut.clk_i, 3)
        for i in range(NUM_STATS):
            got = await env.read(f"STAT[{i}]")
            assert got == stats[i], f"STAT[{i}] {got:#x}, expected {stats[i]:#x}"
        for c in range(env.cores):
            d0 = drops[c][DROP_POLICE] | (drops[c][DROP_RANGE] << 16)
            assert await env.read(f"CORE_DROP0[{c}]") == d0, f"CORE_DROP0[{c}]"
            assert await env.read(f"CORE_DROP1[{c}]") == drops[c][DROP_DISABLED], f"CORE_DROP1[{c}]"

    async def drive(cycles, max_inc, drop_prob):
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            valid, causes = 0, 0
            for c in range(env.cores):
                if rng.random() < drop_prob:
                    cause = rng.choice([DROP_POLICE, DROP_RANGE, DROP_DISABLED])
                    valid |= 1 << c
                    causes |= cause << (2 * c)
                    drops[c][cause] = min(CORE_COUNT_MAX, drops[c][cause] + 1)
            dropped = bin(valid).count("1")
            incs = [rng.randint(0, max_inc) for _ in range(NUM_STATS)]
            # a port stores or drops at most one event per cycle, and drops come from their own ports
            incs[0] = rng.randint(0, env.cores - dropped)
            incs[1] = 0
            dut.stat_inc_i.value = sum(v << (STAT_INC_W * i) for i, v in enumerate(incs))
            dut.core_drop_valid_i.value = valid
            dut.core_drop_cause_i.value = causes
            incs[0] += dropped
            incs[1] = dropped
            for i, v in enumerate(incs):
                stats[i] = (stats[i] + v) % STAT_MOD
        await FallingEdge(dut.clk_i)
        dut.stat_inc_i.value = 0
        dut.core_drop_valid_i.value = 0

    await drive(300, (1 << STAT_INC_W) - 1, 0.5)
    await check()

    # Counters are preset near their limits through the simulator, because reaching a 32-bit
    # wrap by increments alone would take tens of millions of cycles.
    await FallingEdge(dut.clk_i)
    near_wrap = [STAT_MOD - rng.randint(1, 200) for _ in range(NUM_STATS)]
    dut.u_regs.u_stats.stat_q.value = sum(v << (32 * i) for i, v in enumerate(near_wrap))
    near_full = [[CORE_COUNT_MAX - rng.randint(0, 40) for _ in range(3)] for _ in range(env.cores)]
    dut.u_regs.u_stats.drop_q.value = sum(
        v << (16 * (3 * c + k)) for c in range(env.cores) for k, v in enumerate(near_full[c]))
    stats = list(near_wrap)
    drops = [list(x) for x in near_full]
    await check()
    await drive(400, (1 << STAT_INC_W) - 1, 0.6)
    assert all(v < 1 << 20 for v in stats), "not every counter wrapped"
    assert all(d == CORE_COUNT_MAX for row in drops for d in row), "not every drop counter saturated"
    await check()

    await env.reset()
    stats = [0] * NUM_STATS
    drops = [[0, 0, 0] for _ in range(env.cores)]
    await check()


@cocotb.test()
async def first_cycle_after_reset(dut):
    """PREADY is low in reset, and a read and a write right after reset end with zero wait."""
    env = Env(dut)
    await env.start()
    await env.write("CTRL", 1)
    await env.write("EPOCH", 9)

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env.new_master()
    dut.s_apb_psel.value = 1
    dut.s_apb_paddr.value = env.model.map["ID"].offset
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.s_apb_penable.value = 1
    await ReadOnly()
    assert val(dut.s_apb_pready) == 0, "PREADY high in reset"
    await FallingEdge(dut.clk_i)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    env.model.reset()

    # rst_ni rises here, and the setup phase of the first access is in the cycle that follows
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    dut.s_apb_psel.value = 1
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = env.model.map["EPOCH"].offset
    await RisingEdge(dut.clk_i)
    dut.s_apb_penable.value = 1
    await FallingEdge(dut.clk_i)
    assert val(dut.s_apb_pready) == 1, "first access after reset waits"
    assert val(dut.s_apb_pslverr) == 0
    assert val(dut.s_apb_prdata) == 0, "EPOCH not back to its reset value"
    await RisingEdge(dut.clk_i)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    assert await env.read("ID") == 0x54485241
    await env.write("CTRL", 1)
    await env.check_model()


@cocotb.test()
async def reset_in_table_command(dut):
    """A reset while a table read waits ends it, outputs go quiet, and commands work after init."""
    env = Env(dut)
    await env.start()
    await env.write("TBL_ADDR", 3)
    await env.write("TBL_DATA_LO", 0xAAAA5555)
    cmd = cocotb.start_soon(env.write("TBL_CMD", 0x2))
    await ClockCycles(dut.clk_i, 10)
    assert not cmd.done()
    cmd.cancel()
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    env.new_master()
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 1
    await ReadOnly()
    assert val(dut.s_apb_pready) == 0
    assert val(dut.tbl_req_valid_o) == 0
    assert val(dut.irq_o) == 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.rst_ni.value = 1
    env.model.reset()
    await env.check_model()
    assert env.table.requests == []

    # commands after init
    dut.init_done_i.value = 1
    await env.write("TBL_ADDR", 3)
    await env.write("TBL_DATA_LO", 0x0F0F0F0F)
    await env.write("TBL_CMD", 0x1)
    await env.write("TBL_DATA_LO", 0)
    await env.write("TBL_CMD", 0x2)
    env.model.values["TBL_DATA_LO"] = 0x0F0F0F0F & env.model.map["TBL_DATA_LO"].mask
    env.model.values["TBL_DATA_HI"] = 0
    await env.check_model(["TBL_DATA_LO", "TBL_DATA_HI"])

    # reset while the table holds back a write, then once more with the read answer in flight
    env.table.ready_prob = 0.0
    cmd = cocotb.start_soon(env.write("TBL_CMD", 0x1))
    await ClockCycles(dut.clk_i, 6)
    assert val(dut.tbl_req_valid_o) == 1
    cmd.cancel()
    await env.reset()
    assert val(dut.tbl_req_valid_o) == 0
    dut.init_done_i.value = 1
    env.table.ready_prob = 1.0
    await env.write("TBL_ADDR", 3)
    cmd = cocotb.start_soon(env.write("TBL_CMD", 0x2))
    while not val(dut.tbl_req_valid_o):
        await FallingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    cmd.cancel()
    await env.reset()
    await ClockCycles(dut.clk_i, 4)
    await env.check_model()


@cocotb.test()
async def ecc_inject(dut):
    """A write arms ECC_INJECT once, the done pulse clears ARMED, an unknown memory is refused."""
    env = Env(dut)
    await env.start()

    async def check(mem, two, armed):
        expected = mem | (two << 4) | (armed << 8)
        assert await env.read("ECC_INJECT") == expected
        await FallingEdge(dut.clk_i)
        assert (val(dut.inject_armed_o), val(dut.inject_mem_o), val(dut.inject_two_o)) == (
            armed, mem, two)

    async def done_pulse():
        await FallingEdge(dut.clk_i)
        dut.inject_done_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.inject_done_i.value = 0

    await check(0, 0, 0)
    for mem in range(NUM_MEMS):
        two = env.rng.getrandbits(1)
        await env.write("ECC_INJECT", mem | (two << 4) | (env.rng.getrandbits(1) << 8)
                        | (env.rng.getrandbits(16) << 16))
        await check(mem, two, 1)
        # a second write with ARMED set changes nothing
        await env.write("ECC_INJECT", ((mem + 1) % NUM_MEMS) | ((1 - two) << 4) | 0x100)
        await check(mem, two, 1)
        await ClockCycles(dut.clk_i, env.rng.randint(0, 20))
        await done_pulse()
        await check(mem, two, 0)
    last_two = two
    for mem in range(NUM_MEMS, 16):
        await env.write("ECC_INJECT", mem, error=True)
        await check(NUM_MEMS - 1, last_two, 0)

    # a done pulse in the access cycle of a write wins, and the write is lost
    await env.write("ECC_INJECT", 3)
    offset = env.model.map["ECC_INJECT"].offset
    pulse = cocotb.start_soon(env.pulse_in_access(offset, dut.inject_done_i, 1))
    await env.apb.write(offset, 5)
    await pulse
    await check(3, 0, 0)


@cocotb.test()
async def ecc_inject_cancel(dut):
    """A write with ARMED clear cancels an armed request and keeps MEM and TWO_BITS; a done
    pulse in the cycle after the cancel is taken quietly, and the request can be armed again."""
    env = Env(dut)
    await env.start()
    offset = env.model.map["ECC_INJECT"].offset

    async def check(mem, two, armed):
        assert await env.read("ECC_INJECT") == mem | (two << 4) | (armed << 8)
        await FallingEdge(dut.clk_i)
        assert (val(dut.inject_armed_o), val(dut.inject_mem_o), val(dut.inject_two_o)) == (
            armed, mem, two)

    for mem in range(NUM_MEMS):
        two = env.rng.getrandbits(1)
        await env.write("ECC_INJECT", mem | (two << 4))
        await check(mem, two, 1)
        await ClockCycles(dut.clk_i, env.rng.randint(0, 10))
        await env.write("ECC_INJECT", ((mem + 3) % NUM_MEMS) | ((1 - two) << 4))
        await check(mem, two, 0)
        # a write of the cancelled state arms again
        await env.write("ECC_INJECT", mem | (two << 4))
        await check(mem, two, 1)
        await env.write("ECC_INJECT", 0)
        await check(mem, two, 0)

    # the memory written in the access cycle of the cancel reports its flip one cycle later
    await env.write("ECC_INJECT", 6 | 0x10)
    await check(6, 1, 1)
    await FallingEdge(dut.clk_i)
    write = cocotb.start_soon(env.apb.write(offset, 0))
    while not (val(dut.s_apb_psel) and val(dut.s_apb_penable)):
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.inject_done_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.inject_done_i.value = 0
    await write
    await check(6, 1, 0)
    await env.write("ECC_INJECT", 2)
    await check(2, 0, 1)


@cocotb.test()
async def software_requests(dut):
    """STREAM_CLEAR and RESYNC give one-cycle requests, an absent peer is refused, PAIR_UP reads."""
    env = Env(dut)
    await env.start()
    stream_mask = env.model.map["STREAM_CLEAR"].mask
    seen = []

    async def monitor():
        while True:
            await FallingEdge(dut.clk_i)
            if val(dut.stream_clear_valid_o):
                seen.append(("clear", val(dut.stream_clear_stream_o)))
            if val(dut.resync_req_valid_o):
                seen.append(("resync", val(dut.resync_req_peer_o)))

    cocotb.start_soon(monitor())
    expected = []
    for _ in range(20):
        data = env.rng.getrandbits(32)
        await env.write("STREAM_CLEAR", data)
        expected.append(("clear", data & stream_mask))
        peer = env.rng.randrange(64)
        refused = peer >= env.endpoints
        await env.write("RESYNC", peer | (env.rng.getrandbits(26) << 6), error=refused)
        if not refused:
            expected.append(("resync", peer))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    assert seen == expected, f"requests {seen}, expected {expected}"
    assert await env.read("RESYNC") == 0 and await env.read("STREAM_CLEAR") == 0

    # back-to-back writes give one request each
    seen.clear()
    for peer in (1, 1, 2):
        await env.write("RESYNC", peer)
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    assert seen == [("resync", 1), ("resync", 1), ("resync", 2)], seen

    for pattern in (0, (1 << env.endpoints) - 1, env.rng.getrandbits(env.endpoints)):
        env.set_status(pair_up=pattern)
        await env.check_model(["PAIR_UP_LO", "PAIR_UP_HI"])


@cocotb.test()
async def error_log_overflow_rules(dut):
    """Reports and pops in one cycle, what a full log keeps, clearing the overflow count."""
    env = Env(dut)
    await env.start()
    pop_offset = env.model.map["LOG_POP"].offset
    serial = 0

    def records(count):
        nonlocal serial
        recs = []
        for _ in range(count):
            serial += 1
            recs.append((CAUSES["CRC"], serial, 0x1000 + serial))
        return recs

    def drive(valid, recs):
        dut.err_cause_i.value = sum(r[0] << (5 * i) for i, r in enumerate(recs))
        dut.err_id_i.value = sum(r[1] << (16 * i) for i, r in enumerate(recs))
        dut.err_tick_i.value = sum(r[2] << (16 * i) for i, r in enumerate(recs))
        dut.err_valid_i.value = valid

    async def report(valid):
        recs = records(NUM_ERR_SRC)
        await FallingEdge(dut.clk_i)
        drive(valid, recs)
        await FallingEdge(dut.clk_i)
        dut.err_valid_i.value = 0
        return recs

    async def status():
        value = await env.read("LOG_STATUS")
        return value & 0x1F, value >> 8 & 0xFF

    async def head():
        d0 = await env.read("LOG_DATA0")
        return (d0 & 0x1F, d0 >> 16, await env.read("LOG_DATA1"))

    async def pop_with_report(valid, data=0):
        """A LOG_POP write with reports from the sources in valid in its access cycle."""
        recs = records(NUM_ERR_SRC)
        drive(0, recs)
        pulse = cocotb.start_soon(env.pulse_in_access(pop_offset, dut.err_valid_i, valid))
        await env.write("LOG_POP", data)
        await pulse
        return recs

    # fill the log with one report per cycle, the first sixteen are kept
    kept = []
    for _ in range(LOG_DEPTH):
        kept.append((await report(0b1))[0])
    assert await status() == (LOG_DEPTH, 0)
    lost = await report(0b100)
    assert await status() == (LOG_DEPTH, 1), "a report to a full log was not counted"
    assert await head() == kept[0], "a full log did not keep its oldest entry"

    # a report in the cycle of a pop from a full log is lost, and the pop is taken
    await pop_with_report(0b1)
    kept.pop(0)
    assert await status() == (LOG_DEPTH - 1, 2)
    assert await head() == kept[0]

    # with room, a report in the cycle of a pop is written
    recs = await pop_with_report(0b10)
    kept.pop(0)
    kept.append(recs[1])
    assert await status() == (LOG_DEPTH - 1, 2)

    # several sources with room: the lowest is logged, the others counted
    recs = await report(0b11100)
    kept.append(recs[2])
    assert await status() == (LOG_DEPTH, 4)
    assert lost[2] not in kept

    # clearing the count, also with a loss in the clearing cycle
    await pop_with_report(0, data=1 << 8)
    kept.pop(0)
    assert await status() == (LOG_DEPTH - 1, 0)
    await report(0b11)
    assert await status() == (LOG_DEPTH, 1)
    await pop_with_report(0b111, data=1 << 8)
    assert await status() == (LOG_DEPTH - 1, 3), "losses in the clearing cycle were not counted"

    # a report a unit dropped itself counts as a loss, with and without its own record
    await FallingEdge(dut.clk_i)
    dut.err_lost_i.value = 0b01_00_00_00_01
    await FallingEdge(dut.clk_i)
    dut.err_lost_i.value = 0
    assert await status() == (LOG_DEPTH - 1, 5)
    await env.write("INT_STATUS", 0xFF)
    recs = records(NUM_ERR_SRC)
    await FallingEdge(dut.clk_i)
    drive(0b10, recs)
    dut.err_lost_i.value = 0b01_00
    await FallingEdge(dut.clk_i)
    dut.err_valid_i.value = 0
    dut.err_lost_i.value = 0
    assert await status() == (LOG_DEPTH, 6)
    assert await env.read("INT_STATUS") == (1 << INT_BITS["ERROR_LOGGED"]) | (
        1 << INT_BITS["LOG_OVERFLOW"])

    # drain in order, then a pop of the empty log changes nothing
    entries = (await status())[0]
    for _ in range(entries):
        await env.write("LOG_POP", 0)
    assert await status() == (0, 6)
    assert await head() == (0, 0, 0)
    await env.write("LOG_POP", 0)
    assert await status() == (0, 6)


@cocotb.test()
async def interrupt_masks(dut):
    """Every status bit is set whatever INT_ENABLE holds, and only enabled bits drive irq_o."""
    env = Env(dut)
    await env.start()

    async def irq_after(cycles=2):
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        return val(dut.irq_o)

    async def log_report(sources):
        await FallingEdge(dut.clk_i)
        dut.err_cause_i.value = 0
        dut.err_valid_i.value = sources
        await FallingEdge(dut.clk_i)
        dut.err_valid_i.value = 0

    for enable in (0x00, 0xFF, 1 << INT_BITS["ERROR_LOGGED"], 1 << INT_BITS["LOG_OVERFLOW"],
                   0xFF ^ (1 << INT_BITS["ERROR_LOGGED"]) ^ (1 << INT_BITS["LOG_OVERFLOW"])):
        await env.write("INT_ENABLE", enable)
        await env.write("INT_STATUS", 0xFF)
        assert await irq_after() == 0

        # a single report sets ERROR_LOGGED only
        await log_report(0b1)
        status = 1 << INT_BITS["ERROR_LOGGED"]
        assert await env.read("INT_STATUS") == status
        assert await irq_after() == int(bool(status & enable)), f"enable {enable:#x}"

        # two at once also set LOG_OVERFLOW
        await log_report(0b11)
        status |= 1 << INT_BITS["LOG_OVERFLOW"]
        assert await env.read("INT_STATUS") == status
        assert await irq_after() == int(bool(status & enable)), f"enable {enable:#x}"

        # clearing one bit leaves irq_o to the other
        await env.write("INT_STATUS", 1 << INT_BITS["ERROR_LOGGED"])
        status &= ~(1 << INT_BITS["ERROR_LOGGED"])
        assert await env.read("INT_STATUS") == status
        assert await irq_after() == int(bool(status & enable)), f"enable {enable:#x}"

        # every external source, one at a time
        for bit in range(NUM_INT):
            await env.write("INT_STATUS", 0xFF)
            await FallingEdge(dut.clk_i)
            dut.int_set_i.value = 1 << bit
            await FallingEdge(dut.clk_i)
            dut.int_set_i.value = 0
            assert await env.read("INT_STATUS") == 1 << bit
            assert await irq_after() == (enable >> bit & 1), f"bit {bit}, enable {enable:#x}"
        while (await env.read("LOG_STATUS")) & 0x1F:
            await env.write("LOG_POP", 1 << 8)
        await env.write("LOG_POP", 1 << 8)
        assert await env.read("LOG_STATUS") == 0


@cocotb.test()
async def accepted_counts_drops(dut):
    """STAT[0] counts every event accepted at the ports, the ones the port checks drop included."""
    env = Env(dut)
    await env.start()
    rng = env.rng
    ports = env.cores
    accepted = dropped = 0
    # heavy offers: most ports take an event in most cycles, and a share of them is dropped
    for _ in range(500):
        await FallingEdge(dut.clk_i)
        taken = [c for c in range(ports) if rng.random() < 0.8]
        drops = [c for c in taken if rng.random() < 0.1]
        stored = len(taken) - len(drops)
        dut.stat_inc_i.value = stored
        dut.core_drop_valid_i.value = sum(1 << c for c in drops)
        dut.core_drop_cause_i.value = sum(DROP_RANGE << (2 * c) for c in drops)
        accepted += len(taken)
        dropped += len(drops)
    await FallingEdge(dut.clk_i)
    dut.stat_inc_i.value = 0
    dut.core_drop_valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await env.read("STAT[1]") == dropped
    got = await env.read("STAT[0]")
    assert got == accepted, f"STAT[0] reads {got}, {accepted} events accepted ({dropped} dropped)"


@cocotb.test()
async def counter_read_timing(dut):
    """A read holds every increment taken up to two cycles before the end of its setup phase."""
    env = Env(dut)
    await env.start()
    index = 5
    offset = env.model.map[f"STAT[{index}]"].offset
    total = 0
    for lead in range(1, 6):
        # increments of 1, 2, 4, ... taken at the edges lead, lead - 1, ... before the setup end
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        weights = {}
        for edge in range(lead, -1, -1):
            amount = 1 << (lead - edge)
            dut.stat_inc_i.value = amount << (STAT_INC_W * index)
            weights[edge] = amount
            if edge == 0:
                # setup phase ends at the next edge, that is at edge 0
                dut.s_apb_psel.value = 1
                dut.s_apb_penable.value = 0
                dut.s_apb_pwrite.value = 0
                dut.s_apb_paddr.value = offset
            await FallingEdge(dut.clk_i)
        dut.stat_inc_i.value = 0
        dut.s_apb_penable.value = 1
        await ReadOnly()
        assert val(dut.s_apb_pready) == 1
        got = val(dut.s_apb_prdata)
        await FallingEdge(dut.clk_i)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        expected = total + sum(w for edge, w in weights.items() if edge >= 2)
        assert got == expected, f"lead {lead}: read {got}, expected {expected}"
        total += sum(weights.values())
        await ClockCycles(dut.clk_i, 3)
        assert await env.read(f"STAT[{index}]") == total
