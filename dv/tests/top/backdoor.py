from itertools import combinations

from dv.model.scoreboard import CheckError

# data widths of the context words; the wider ones carry bits added since
SEND_WIDTHS = (112, 102, 62, 61, 60)
RECEIVE_WIDTHS = (119, 117)
# a word wider than this is coded as two slices
RECEIVE_LOW = 64
SEND_LOW = 64
# from 102 data bits: the first sequence of the last close's tick at bit 62 and four copies of
# the top two bits of N from bit 94
SEND_TICK_FIRST = 62
SEND_TOP_COPIES = 94


def check_width(data_w):
    """Hsiao check bits for a data width: the fewest that give enough odd-weight columns, with
    57 data bits raised to 8 as the common blocks do."""
    if data_w == 57:
        return 8
    width = 3
    while len(columns(width)) < data_w:
        width += 1
    return width


def columns(check_w):
    found = []
    for weight in (3, 5, 7):
        found += sorted(sum(1 << b for b in bits) for bits in combinations(range(check_w), weight))
    return found


def check_bits(data, data_w):
    check = 0
    for i, column in enumerate(columns(check_width(data_w))[:data_w]):
        if data >> i & 1:
            check ^= column
    return check


def encode(data, data_w):
    return data | check_bits(data, data_w) << data_w


def is_code(code, data_w):
    data = code & ((1 << data_w) - 1)
    return code >> data_w == check_bits(data, data_w)


class MacroArray:
    """A RAM tiled on macros, read and written through the models' arrays, one word per index."""

    def __init__(self, macros):
        self.macros = macros
        first = macros.g_row[0].g_column[0]
        self.block = [child for child in first if child._name.startswith("g_fake")][0]._name
        model = self.model(0, 0)
        self.depth = len(model.mem_q)
        self.width = len(model.mem_q[0])
        self.columns = len(macros.g_row[0].g_column)

    def model(self, row, column):
        return getattr(self.macros.g_row[row].g_column[column], self.block).u_macro.u_model

    def read(self, index):
        row, address = divmod(index, self.depth)
        word = 0
        for column in reversed(range(self.columns)):
            word = word << self.width | int(self.model(row, column).mem_q[address].value)
        return word

    def write(self, index, word):
        row, address = divmod(index, self.depth)
        mask = (1 << self.width) - 1
        for column in range(self.columns):
            self.model(row, column).mem_q[address].value = word >> (column * self.width) & mask


class SendContexts:
    """Send contexts of one instance: N in data bits 15:0 and U in 31:16 of a SECDED word."""

    def __init__(self, top, endpoints):
        self.ram = MacroArray(top.u_send.u_ctx.u_ctx_ram.g_two_port.u_ram.g_macros)
        self.endpoints = endpoints
        self.data_w = None

    def index(self, core, dst):
        return core * self.endpoints + dst

    @staticmethod
    def slices(data_w):
        return [SEND_LOW, data_w - SEND_LOW] if data_w > SEND_LOW else [data_w]

    def decode(self, word, data_w):
        """The data word, or None when a slice is no code word."""
        data, shift = 0, 0
        for slice_w in self.slices(data_w):
            code_w = slice_w + check_width(slice_w)
            code = word & ((1 << code_w) - 1)
            if not is_code(code, slice_w):
                return None
            data |= (code & ((1 << slice_w) - 1)) << shift
            word >>= code_w
            shift += slice_w
        return data

    def encode(self, data, data_w):
        word, shift = 0, 0
        for slice_w in self.slices(data_w):
            word |= encode(data & ((1 << slice_w) - 1), slice_w) << shift
            data >>= slice_w
            shift += slice_w + check_width(slice_w)
        return word

    def calibrate(self, core, dst, next_seq):
        """Find the word width from a stream whose N and U both equal next_seq."""
        word = self.ram.read(self.index(core, dst))
        for data_w in SEND_WIDTHS:
            data = self.decode(word, data_w)
            if data is not None:
                data &= 0xFFFFFFFF
                if data != next_seq << 16 | next_seq:
                    raise CheckError(f"send context ({core}, {dst}) holds N {data & 0xFFFF} and U "
                                     f"{data >> 16}, expected {next_seq}")
                self.data_w = data_w
                return data_w
        raise CheckError(f"send context ({core}, {dst}) word {word:#x} is no code word of "
                         f"{' or '.join(map(str, SEND_WIDTHS))} data bits")

    def preload(self, core, dst, seq):
        """An idle stream with N = U = seq, and from 102 data bits the first sequence of the last
        tick and the copies of N's top bits to match, every other field zero."""
        data = seq << 16 | seq
        if self.data_w >= 102:
            data |= seq << SEND_TICK_FIRST
            for copy in range(4):
                data |= (seq >> 14) << (SEND_TOP_COPIES + 2 * copy)
        self.ram.write(self.index(core, dst), self.encode(data, self.data_w))


class ReceiveContexts:
    """Receive contexts of one instance: E, the bitmap and the requirement at the top of the
    data word, coded as a 64-bit slice and the slice of the bits above it."""

    def __init__(self, top, cores):
        self.ram = MacroArray(top.u_rx.u_ctx.u_read.u_ram.g_two_port.u_ram.g_macros)
        self.cores = cores
        self.data_w = None

    def index(self, src, core):
        return src * self.cores + core

    @staticmethod
    def low_code_w():
        return RECEIVE_LOW + check_width(RECEIVE_LOW)

    def decode(self, word, data_w):
        """The data word, or None when either slice is no code word."""
        low_w = self.low_code_w()
        high_w = data_w - RECEIVE_LOW
        low, high = word & ((1 << low_w) - 1), word >> low_w
        high &= (1 << (high_w + check_width(high_w))) - 1
        if not is_code(low, RECEIVE_LOW) or not is_code(high, high_w):
            return None
        return (low & ((1 << RECEIVE_LOW) - 1)) | (high & ((1 << high_w) - 1)) << RECEIVE_LOW

    def encode(self, data, data_w):
        high_w = data_w - RECEIVE_LOW
        low = encode(data & ((1 << RECEIVE_LOW) - 1), RECEIVE_LOW)
        return low | encode(data >> RECEIVE_LOW, high_w) << self.low_code_w()

    def fields(self, data, data_w):
        return dict(expected=data >> (data_w - 16), bitmap=data >> (data_w - 47) & 0x7FFFFFFF,
                    required=data >> (data_w - 63) & 0xFFFF)

    def calibrate(self, src, core, expected):
        """Find the word width from a context whose E and requirement both equal expected."""
        word = self.ram.read(self.index(src, core))
        for data_w in RECEIVE_WIDTHS:
            data = self.decode(word, data_w)
            if data is None:
                continue
            fields = self.fields(data, data_w)
            if fields == dict(expected=expected, bitmap=0, required=expected):
                self.data_w = data_w
                return data_w
        raise CheckError(f"receive context ({src}, {core}) word {word:#x} does not hold E and "
                         f"requirement {expected} in any known layout")

    def preload(self, src, core, seq):
        """E = seq with an empty bitmap and a requirement of seq, every other field zero."""
        data_w = self.data_w
        data = seq << (data_w - 16) | seq << (data_w - 63)
        self.ram.write(self.index(src, core), self.encode(data, data_w))
