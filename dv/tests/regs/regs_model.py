"""Register map of the interface specification (Registers and Error log) as a Python model."""

from dataclasses import dataclass, field

RO, RW, W1C, WO = "RO", "RW", "W1C", "WO"

NUM_MEMS = 10
# registers whose writes do more than store the written fields
SPECIAL = {"ECC_INJECT", "RESYNC"}

# memories with error injection, in ECC_INJECT.MEM order
MEMS = ["MCAST", "RETX_DATA", "RETX_DESC", "SEND_CTX", "WHEEL_HD", "WHEEL_NX", "RX_CTX",
        "TICK_REQ", "ROB_DATA", "ROB_LINK"]

SIZES = {
    "full": {"cores": 32, "endpoints": 64, "table_entries": 4096, "stream_bits": 11},
    "layout": {"cores": 8, "endpoints": 32, "table_entries": 1024, "stream_bits": 8},
}

ID_VALUE = 0x54485241
NUM_STATS = 45
NUM_INT = 8
LOG_DEPTH = 16
OVERFLOW_MAX = 255
STAT_MOD = 1 << 32
CORE_COUNT_MAX = 0xFFFF

# interrupt status bits
INT_BITS = {
    "CORE_FLAG": 0,
    "ERROR_LOGGED": 1,
    "STREAM_FAIL": 2,
    "PEER_FAIL": 3,
    "ECC_UNCORR": 4,
    "ECC_CORR": 5,
    "LOG_OVERFLOW": 6,
    "TICK_ERROR": 7,
}

# logged causes and their numbers
CAUSES = {
    "EMPTY_MAP": 4,
    "TABLE_ECC": 5,
    "CRC": 6,
    "LENGTH": 7,
    "TYPE": 8,
    "FIELD": 9,
    "DEST": 10,
    "SOURCE": 11,
    "LATE_EVENT": 16,
    "RETRY_LIMIT": 17,
    "RETX_ECC": 18,
    "CTX_ECC": 19,
    "PEER_TIMEOUT": 20,
    "ROB_ECC": 21,
    "RESYNC_LOSS": 22,
    "STREAM_SKIP": 23,
    "WHEEL_ECC": 25,
    "EP_SILENT": 26,
}

# per-core drop causes, in the order of CORE_DROP0 low, CORE_DROP0 high, CORE_DROP1 low
DROP_POLICE, DROP_RANGE, DROP_DISABLED = 0, 1, 2

STAT_NAMES = [
    "EV_ACCEPTED", "EV_DROPPED", "COPIES", "EMPTY_MAP", "PKT_CLOSED", "DATA_SENT",
    "RETX_SENT", "CTRL_SENT", "FLITS_SENT", "PKT_RCVD", "FLITS_RCVD", "RX_CRC",
    "RX_LENGTH", "RX_TYPE", "RX_FIELD", "RX_DEST", "RX_SOURCE", "RX_DUPLICATE",
    "RX_EPOCH", "RX_OUT_WINDOW", "RX_ROB_FULL", "RX_ACCEPTED", "EV_DELIVERED",
    "EV_LATE", "ECC_CORRECTED", "ECC_UNCORRECT", "TIMEOUTS", "NAK_RCVD", "SACK_RCVD",
    "NAK_SENT", "SACK_SENT", "TCLOSE_SENT", "TCLOSE_RCVD", "TICKS_RELEASED",
    "TICK_ERRORS", "RNR_SENT", "RNR_RCVD", "STREAM_FAILS", "FAIL_DROPS", "SKIP_SENT",
    "SKIP_RCVD", "RESYNCS", "RX_PEER_FAILED", "PAUSED_EXPIRY",
    "EP_SILENT",
]


@dataclass
class Field:
    name: str
    msb: int
    lsb: int
    reset: int = 0

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


@dataclass
class Reg:
    name: str
    offset: int
    access: str
    fields: list = field(default_factory=list)
    array: str = ""
    index: int = 0

    @property
    def mask(self):
        m = 0
        for f in self.fields:
            m |= f.mask
        return m

    @property
    def reset(self):
        v = 0
        for f in self.fields:
            v |= (f.reset << f.lsb) & f.mask
        return v


def register_map(size):
    """Every register of one build size, keyed by name (arrays as NAME[i])."""
    cores = SIZES[size]["cores"]
    endpoints = SIZES[size]["endpoints"]
    table_bits = SIZES[size]["table_entries"].bit_length() - 1
    lo_bits = min(endpoints, 32)
    hi_bits = max(endpoints - 32, 0)

    def half(name, lo):
        # the high word of a 32-endpoint build keeps its field, with an empty mask
        bits = lo_bits if lo else hi_bits
        return [Field(name, bits - 1, 0)]

    regs = [
        Reg("ID", 0x000, RO, [Field("VALUE", 31, 0, ID_VALUE)]),
        Reg("CONFIG", 0x004, RO, [Field("CORES", 7, 0, cores), Field("ENDPOINTS", 15, 8, endpoints)]),
        Reg("CTRL", 0x008, RW, [Field("ENABLE", 0, 0)]),
        Reg("STATUS", 0x00C, RO, [Field("INIT_DONE", 0, 0), Field("TICK_SEEN", 1, 1),
                                   Field("CUR_TICK", 31, 16)]),
        Reg("LOCAL_EP", 0x010, RW, [Field("EP", 5, 0)]),
        Reg("EPOCH", 0x014, RW, [Field("VALUE", 3, 0)]),
        Reg("CORE_ENABLE", 0x018, RW, [Field("CORES", cores - 1, 0, (1 << cores) - 1)]),
        Reg("RESET_ID", 0x01C, RW, [Field("VALUE", 7, 0)]),
        Reg("SUB_MASK_LO", 0x020, RW, half("ENDPOINTS", True)),
        Reg("SUB_MASK_HI", 0x024, RW, half("ENDPOINTS", False)),
        Reg("PEER_MASK_LO", 0x028, RW, half("ENDPOINTS", True)),
        Reg("PEER_MASK_HI", 0x02C, RW, half("ENDPOINTS", False)),
        Reg("BASE_TIMEOUT", 0x030, RW, [Field("CYCLES", 15, 0, 1024)]),
        Reg("ACK_CTRL", 0x034, RW, [Field("ACK_COUNT", 3, 0, 8), Field("ACK_AGE", 15, 8, 128)]),
        Reg("NAK_HOLDOFF", 0x038, RW, [Field("CYCLES", 15, 0, 600)]),
        Reg("TC_RESEND", 0x03C, RW, [Field("CYCLES", 15, 0, 1024)]),
        Reg("TICK_TIMEOUT", 0x040, RW, [Field("CYCLES", 23, 0, 65536)]),
        Reg("RNR_CTRL", 0x044, RW, [Field("RNR_THRESHOLD", 9, 0, 160), Field("RNR_PAUSE", 31, 16, 512)]),
        Reg("ROB_RESERVE", 0x048, RW, [Field("BLOCKS", 9, 0, 124)]),
        Reg("RELEASE_TICK", 0x04C, RO, [Field("TICK", 15, 0, 1)]),
        Reg("CREDITS", 0x050, RO, [Field("VC0", 6, 0), Field("VC1", 14, 8)]),
        Reg("FREE", 0x054, RO, [Field("SLOTS", 8, 0, 256), Field("BLOCKS", 25, 16, 512)]),
        Reg("PAIR_UP_LO", 0x058, RO, half("ENDPOINTS", True)),
        Reg("PAIR_UP_HI", 0x05C, RO, half("ENDPOINTS", False)),
        Reg("INT_STATUS", 0x060, W1C, [Field("BITS", NUM_INT - 1, 0)]),
        Reg("INT_ENABLE", 0x064, RW, [Field("BITS", NUM_INT - 1, 0)]),
        Reg("CORE_FLAGS", 0x068, W1C, [Field("CORES", cores - 1, 0)]),
        Reg("LOG_STATUS", 0x070, RO, [Field("ENTRIES", 4, 0), Field("OVERFLOW", 15, 8)]),
        Reg("LOG_DATA0", 0x074, RO, [Field("CAUSE", 4, 0), Field("ID", 31, 16)]),
        Reg("LOG_DATA1", 0x078, RO, [Field("TICK", 15, 0)]),
        Reg("LOG_POP", 0x07C, WO, [Field("CLEAR_OVERFLOW", 8, 8)]),
        Reg("TBL_ADDR", 0x080, RW, [Field("INDEX", table_bits - 1, 0)]),
        Reg("TBL_DATA_LO", 0x084, RW, half("ENDPOINTS", True)),
        Reg("TBL_DATA_HI", 0x088, RW, half("ENDPOINTS", False)),
        Reg("TBL_CMD", 0x08C, WO, [Field("WRITE", 0, 0), Field("READ", 1, 1)]),
        Reg("STREAM_CLEAR", 0x090, WO, [Field("STREAM", SIZES[size]["stream_bits"] - 1, 0)]),
        Reg("ECC_INJECT", 0x094, RW, [Field("MEM", 3, 0), Field("TWO_BITS", 4, 4),
                                      Field("ARMED", 8, 8)]),
        Reg("RESYNC", 0x098, WO, [Field("PEER", 5, 0)]),
        Reg("SILENCE_TIMEOUT", 0x09C, RW, [Field("CYCLES", 23, 0, 16384)]),
        Reg("LOW_MARK", 0x0A0, RW, [Field("FLITS", 9, 0, 32)]),
    ]
    for c in range(cores):
        regs.append(Reg(f"POLICE_CFG[{c}]", 0x100 + 16 * c, RW,
                        [Field("ENABLE", 0, 0), Field("PEAK_DEPTH", 15, 8, 1),
                         Field("BURST", 27, 16, 16)], "POLICE_CFG", c))
        regs.append(Reg(f"POLICE_PEAK[{c}]", 0x104 + 16 * c, RW,
                        [Field("PEAK_RATE", 15, 0, 65535)], "POLICE_PEAK", c))
        regs.append(Reg(f"POLICE_SUST[{c}]", 0x108 + 16 * c, RW,
                        [Field("SUSTAINED_RATE", 15, 0, 65535)], "POLICE_SUST", c))
    for i in range(NUM_STATS):
        regs.append(Reg(f"STAT[{i}]", 0x400 + 4 * i, RO, [Field("COUNT", 31, 0)], "STAT", i))
    for c in range(cores):
        regs.append(Reg(f"CORE_DROP0[{c}]", 0x600 + 8 * c, RO,
                        [Field("POLICE", 15, 0), Field("RANGE", 31, 16)], "CORE_DROP0", c))
        regs.append(Reg(f"CORE_DROP1[{c}]", 0x604 + 8 * c, RO,
                        [Field("DISABLED", 15, 0)], "CORE_DROP1", c))
    return {r.name: r for r in regs}


def unmapped_offsets(size):
    """A sample of word addresses that the map leaves free, plus an unaligned one."""
    cores = SIZES[size]["cores"]
    mapped = {r.offset for r in register_map(size).values()}
    picks = [0x058, 0x05C, 0x06C, 0x094, 0x09C, 0x0FC, 0x10C, 0x10C + 16 * (cores - 1),
             0x100 + 16 * cores, 0x3FC, 0x400 + 4 * NUM_STATS, 0x4FC, 0x5FC,
             0x600 + 8 * cores, 0x7FC, 0xFFC, 0x009]
    return [a for a in picks if a not in mapped]


class RegModel:
    """Values software should read back, given the writes and status it has seen."""

    def __init__(self, size):
        self.size = size
        self.map = register_map(size)
        self.by_offset = {r.offset: r for r in self.map.values()}
        self.reset()

    def reset(self):
        self.values = {n: r.reset for n, r in self.map.items() if r.access in (RW, W1C)}
        self.status = {"STATUS": 0, "RELEASE_TICK": 0, "CREDITS": 0, "FREE": 0, "PAIR_UP_LO": 0,
                       "PAIR_UP_HI": 0}

    def write(self, name, data):
        reg = self.map[name]
        if name == "ECC_INJECT":
            if not self.values[name] >> 8 & 1:
                self.values[name] = (data & 0x1F) | 0x100
            elif not data >> 8 & 1:
                self.values[name] &= 0x1F
        elif reg.access == RW:
            self.values[name] = data & reg.mask
        elif reg.access == W1C:
            self.values[name] &= ~data & reg.mask

    def expect(self, name):
        """Expected read value for registers the model owns, None for counters and the log."""
        reg = self.map[name]
        if reg.access in (RW, W1C):
            return self.values[name]
        if reg.access == WO:
            return 0
        if name in self.status:
            return self.status[name] & reg.mask
        if name in ("ID", "CONFIG"):
            return reg.reset
        return None
