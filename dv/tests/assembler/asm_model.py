"""Reference checks for the packet assembler, written from the unit's specification."""

import zlib
from collections import deque

CORE_W = 5
EP_W = 6
STREAM_W = CORE_W + EP_W
TICK_W = 16
EVENT_W = 64
SLOT_W = 8
NUM_SLOTS = 256
MAX_EVENTS = 14
ROW_EVENTS = 4
AGE_LIMIT = 64
OPEN_ASM = 64

COPY_W = 1 + STREAM_W + TICK_W + EVENT_W
ROW_W = SLOT_W + 2 + 256
DESC_W = SLOT_W + 3 + 4 + 32 + 16
CLOSE_W = 1 + TICK_W + STREAM_W + SLOT_W + 3

MASK64 = (1 << 64) - 1


def pack_copy(marker, stream, tick, event):
    return (marker << (STREAM_W + TICK_W + EVENT_W)) | (stream << (TICK_W + EVENT_W)) | (tick << EVENT_W) | event


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def unpack_row(value):
    return {
        "data": field(value, 0, 256),
        "row": field(value, 256, 2),
        "slot": field(value, 258, SLOT_W),
    }


def unpack_desc(value):
    return {
        "tick": field(value, 0, 16),
        "crc": field(value, 16, 32),
        "nevents": field(value, 48, 4),
        "nflits": field(value, 52, 3),
        "slot": field(value, 55, SLOT_W),
    }


def unpack_close(value):
    return {
        "nflits": field(value, 0, 3),
        "slot": field(value, 3, SLOT_W),
        "stream": field(value, 3 + SLOT_W, STREAM_W),
        "tick": field(value, 3 + SLOT_W + STREAM_W, TICK_W),
        "marker": field(value, 3 + SLOT_W + STREAM_W + TICK_W, 1),
    }


def payload_bytes(events):
    """Payload flits of a packet as they go on the wire, zero in a missing last half."""
    padded = list(events) + ([0] if len(events) % 2 else [])
    out = bytearray()
    for k in range(0, len(padded), 2):
        flit = padded[k] | (padded[k + 1] << 64)
        out += flit.to_bytes(16, "little")
    return bytes(out)


class AssemblerChecker:
    """Follows copies in, rows, descriptors and closes out, and checks every packet."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.expected = {}  # stream -> deque of (event, tick, epoch)
        self.epoch = 0  # markers accepted so far
        self.accepted = {}  # epoch -> copies accepted
        self.closed = {}  # epoch -> events closed
        self.markers_out = 0
        self.rows = {}  # slot -> {row: data}
        self.descs = {}  # slot -> desc
        self.taken = set()
        self.packets = []  # closed packets, for the directed tests
        self.marker_ticks = deque()
        self.copies_in = 0
        self.events_out = 0

    def copy_in(self, marker, stream, tick, event, cycle):
        self.copies_in += 1
        if marker:
            self.marker_ticks.append(tick)
            self.epoch += 1
            return
        self.expected.setdefault(stream, deque()).append((event, tick, self.epoch, cycle))
        self.accepted[self.epoch] = self.accepted.get(self.epoch, 0) + 1

    def slot_taken(self, slot):
        assert slot not in self.taken, f"slot {slot} handed out twice"
        self.taken.add(slot)
        self.rows[slot] = {}
        self.descs.pop(slot, None)

    def row_write(self, value):
        row = unpack_row(value)
        slot = row["slot"]
        assert slot in self.taken, f"row write to slot {slot} not held by an assembler"
        assert row["row"] not in self.rows[slot], f"slot {slot} row {row['row']} written twice"
        self.rows[slot][row["row"]] = row["data"]

    def desc_write(self, value):
        desc = unpack_desc(value)
        slot = desc["slot"]
        assert slot in self.taken, f"descriptor for slot {slot} not held by an assembler"
        assert slot not in self.descs, f"slot {slot} descriptor written twice"
        self.descs[slot] = desc

    def close(self, value, cycle):
        close = unpack_close(value)
        if close["marker"]:
            assert self.marker_ticks, "marker out with none in"
            tick = self.marker_ticks.popleft()
            assert close["tick"] == tick, f"marker tick {close['tick']:#x}, expected {tick:#x}"
            epoch = self.markers_out
            got = self.closed.get(epoch, 0)
            want = self.accepted.get(epoch, 0)
            assert got == want, f"marker {epoch} out after {got} of its {want} events"
            self.markers_out += 1
            self.packets.append({"marker": True, "tick": tick, "cycle": cycle})
            return None
        slot = close["slot"]
        assert slot in self.taken, f"close of slot {slot} not held"
        assert slot in self.descs, f"close of slot {slot} before its descriptor"
        desc = self.descs.pop(slot)
        rows = self.rows.pop(slot)
        self.taken.discard(slot)
        n = desc["nevents"]
        assert 1 <= n <= MAX_EVENTS, f"packet of {n} events"
        assert desc["nflits"] == (n + 1) // 2, f"nflits {desc['nflits']} for {n} events"
        assert close["nflits"] == desc["nflits"]
        nrows = (n + ROW_EVENTS - 1) // ROW_EVENTS
        assert sorted(rows) == list(range(nrows)), f"rows {sorted(rows)} for {n} events"
        events = []
        for j in range(n):
            events.append((rows[j // 4] >> (64 * (j % 4))) & MASK64)
        if n % 2:
            missing = (rows[n // 4] >> (64 * (n % 4))) & MASK64
            assert missing == 0, "missing last event is not zero"
        crc = zlib.crc32(payload_bytes(events))
        assert crc == (~desc["crc"]) & 0xFFFFFFFF, f"crc residue {desc['crc']:#x}, zlib {crc:#x}"
        stream = close["stream"]
        queue = self.expected.get(stream)
        assert queue and len(queue) >= n, f"stream {stream:#x} closed {n} events, {len(queue or [])} sent"
        epoch = None
        first_cycle = None
        for j, event in enumerate(events):
            want, tick, ev_epoch, in_cycle = queue.popleft()
            assert event == want, f"stream {stream:#x} event {j}: {event:#x}, expected {want:#x}"
            assert tick == desc["tick"], f"event tick {tick:#x} in packet of tick {desc['tick']:#x}"
            epoch = ev_epoch if epoch is None else epoch
            assert ev_epoch == epoch, "packet spans a tick marker"
            first_cycle = in_cycle if first_cycle is None else first_cycle
        assert epoch >= self.markers_out, "packet closed after the marker that ends its tick"
        self.closed[epoch] = self.closed.get(epoch, 0) + n
        self.events_out += n
        packet = {"marker": False, "stream": stream, "n": n, "slot": slot, "cycle": cycle,
                  "first_cycle": first_cycle, "tick": desc["tick"]}
        self.packets.append(packet)
        return packet

    def pending_events(self):
        return sum(len(q) for q in self.expected.values())
