import zlib
from dataclasses import dataclass, field

FLIT_BYTES = 16
FLIT_MASK = (1 << 128) - 1
SEQ_MOD = 1 << 16
TICK_MOD = 1 << 16

VC_DATA = 0
VC_CTRL = 1

TYPE_DATA = 1
TYPE_SACK = 2
TYPE_NAK = 3
TYPE_RNR = 4
TYPE_TCLOSE = 5
TYPE_TC_ACK = 6
TYPE_RS_REQ = 7
TYPE_RS_ACK = 8
TYPE_RS_CONF = 9
TYPE_SKIP = 10
TYPE_SKIP_ACK = 11

TYPE_NAMES = {
    TYPE_DATA: "DATA",
    TYPE_SACK: "SACK",
    TYPE_NAK: "NAK",
    TYPE_RNR: "RNR",
    TYPE_TCLOSE: "TCLOSE",
    TYPE_TC_ACK: "TC_ACK",
    TYPE_RS_REQ: "RS_REQ",
    TYPE_RS_ACK: "RS_ACK",
    TYPE_RS_CONF: "RS_CONF",
    TYPE_SKIP: "SKIP",
    TYPE_SKIP_ACK: "SKIP_ACK",
}

MAX_EVENTS = 14
MAX_PAYLOAD_FLITS = 7

# (name, lsb, width) of the event word
EVENT_FIELDS = (
    ("flags", 0, 15),
    ("payload", 15, 8),
    ("tick", 23, 16),
    ("neuron", 39, 14),
    ("core", 53, 7),
    ("chip", 60, 4),
)

COMMON_HDR_FIELDS = (
    ("type", 0, 4),
    ("dst", 4, 6),
    ("src", 10, 6),
    ("epoch", 16, 4),
)

DATA_HDR_FIELDS = COMMON_HDR_FIELDS + (
    ("core", 20, 5),
    ("seq", 25, 16),
    ("nflits", 41, 3),
    ("nevents", 44, 4),
    ("emit_tick", 48, 16),
    ("ack_valid", 64, 1),
    ("ack_core", 65, 5),
    ("ack_seq", 70, 16),
    ("reserved", 86, 10),
    ("crc", 96, 32),
)

CTRL_HDR_FIELDS = COMMON_HDR_FIELDS + (
    ("tc_ack_valid", 20, 1),
    ("tc_ack_tick", 21, 16),
    ("body", 37, 59),
    ("crc", 96, 32),
)

ACK_BODY_FIELDS = (("core", 37, 5), ("seq", 42, 16), ("bitmap", 58, 32))
RNR_BODY_FIELDS = (("pause", 37, 16), ("release_tick", 53, 16))
TCLOSE_BODY_FIELDS = (("tick", 37, 16), ("mask", 53, 32), ("nflits", 85, 3))
RESYNC_BODY_FIELDS = (("reset_id", 37, 8), ("new_epoch", 45, 4), ("kept", 49, 1))
SKIP_BODY_FIELDS = (("core", 37, 5), ("seq", 42, 16))

BODY_FIELDS = {
    TYPE_SACK: ACK_BODY_FIELDS,
    TYPE_NAK: ACK_BODY_FIELDS,
    TYPE_RNR: RNR_BODY_FIELDS,
    TYPE_TCLOSE: TCLOSE_BODY_FIELDS,
    TYPE_TC_ACK: (),
    TYPE_RS_REQ: RESYNC_BODY_FIELDS,
    TYPE_RS_ACK: RESYNC_BODY_FIELDS,
    TYPE_RS_CONF: RESYNC_BODY_FIELDS,
    TYPE_SKIP: SKIP_BODY_FIELDS,
    TYPE_SKIP_ACK: SKIP_BODY_FIELDS,
}


def get_bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def put_bits(word, lsb, width, value):
    """Set a field, cutting the value to its width (out-of-range fields are built on purpose)."""
    mask = (1 << width) - 1
    return (word & ~(mask << lsb)) | ((value & mask) << lsb)


def pack_fields(layout, values, strict=True):
    word = 0
    for name, lsb, width in layout:
        value = values.get(name, 0)
        if strict and value >> width:
            raise ValueError(f"{name}={value:#x} does not fit in {width} bits")
        word = put_bits(word, lsb, width, value)
    return word


def unpack_fields(layout, word):
    return {name: get_bits(word, lsb, width) for name, lsb, width in layout}


# events

def make_event(chip=0, core=0, neuron=0, tick=0, payload=0, flags=0):
    return pack_fields(
        EVENT_FIELDS,
        dict(chip=chip, core=core, neuron=neuron, tick=tick, payload=payload, flags=flags),
    )


def event_fields(event):
    return unpack_fields(EVENT_FIELDS, event)


def event_tick(event):
    return get_bits(event, 23, 16)


def event_neuron(event):
    return get_bits(event, 39, 14)


def with_source(event, chip, core):
    """Overwrite the chip and core fields as the sender does."""
    keep = event & ((1 << 53) - 1)
    return keep | (core << 53) | (chip << 60)


# modular arithmetic

def seq_sub(a, b):
    return (a - b) % SEQ_MOD


def tick_sub(a, b):
    return (a - b) % TICK_MOD


def tick_after(a, b):
    """True when tick a lies after tick b within half the tick space."""
    diff = tick_sub(a, b)
    return diff != 0 and diff < TICK_MOD // 2


def tick_at_or_after(a, b):
    return a == b or tick_after(a, b)


# flits and crc

def flit_bytes(flit):
    return flit.to_bytes(FLIT_BYTES, "little")


def packet_crc(header, payload_flits):
    data = b"".join(flit_bytes(f) for f in payload_flits) + flit_bytes(header)[:12]
    return zlib.crc32(data) & 0xFFFFFFFF


def seal(header, payload_flits):
    header &= (1 << 96) - 1
    return header | (packet_crc(header, payload_flits) << 96)


def event_flits(events):
    flits = []
    for k in range(0, len(events), 2):
        low = events[k]
        high = events[k + 1] if k + 1 < len(events) else 0
        flits.append(low | (high << 64))
    return flits


def tclose_flits(seqs):
    flits = []
    for k in range(0, len(seqs), 8):
        word = 0
        for j, seq in enumerate(seqs[k:k + 8]):
            word |= seq << (16 * j)
        flits.append(word)
    return flits


def encode_data(dst, src, epoch, core, seq, emit_tick, events, ack=None):
    """Flits of a data packet. ack is (core, seq) or None."""
    if not 1 <= len(events) <= MAX_EVENTS:
        raise ValueError(f"{len(events)} events in one packet")
    payload = event_flits(events)
    values = dict(
        type=TYPE_DATA, dst=dst, src=src, epoch=epoch, core=core, seq=seq,
        nflits=len(payload), nevents=len(events), emit_tick=emit_tick,
    )
    if ack is not None:
        values.update(ack_valid=1, ack_core=ack[0], ack_seq=ack[1])
    header = pack_fields(DATA_HDR_FIELDS, values)
    return [seal(header, payload)] + payload


def encode_ctrl(ptype, dst, src, epoch, tc_ack=None, payload=(), **body):
    """Flits of a control packet. tc_ack is the acknowledged tick or None."""
    values = dict(type=ptype, dst=dst, src=src, epoch=epoch)
    if tc_ack is not None:
        values.update(tc_ack_valid=1, tc_ack_tick=tc_ack)
    header = pack_fields(CTRL_HDR_FIELDS, values)
    header |= pack_fields(BODY_FIELDS[ptype], body)
    payload = list(payload)
    return [seal(header, payload)] + payload


def encode_tclose(dst, src, epoch, tick, next_seqs, tc_ack=None):
    """next_seqs maps local core to its next sequence toward dst."""
    cores = sorted(next_seqs)
    mask = sum(1 << c for c in cores)
    payload = tclose_flits([next_seqs[c] for c in cores])
    return encode_ctrl(TYPE_TCLOSE, dst, src, epoch, tc_ack=tc_ack, payload=payload,
                       tick=tick, mask=mask, nflits=len(payload))


# decoding

@dataclass
class Packet:
    vc: int
    flits: list
    ptype: int = 0
    header: dict = field(default_factory=dict)
    body: dict = field(default_factory=dict)
    events: list = field(default_factory=list)
    next_seqs: dict = field(default_factory=dict)
    crc_ok: bool = False
    errors: list = field(default_factory=list)

    @property
    def name(self):
        return TYPE_NAMES.get(self.ptype, f"type{self.ptype}")

    @property
    def is_data(self):
        return self.ptype == TYPE_DATA

    def __str__(self):
        fields = " ".join(f"{k}={v}" for k, v in {**self.header, **self.body}.items()
                          if k not in ("type", "crc", "reserved", "body"))
        return f"{self.name}({fields}, {len(self.flits)} flits)"


def decode(flits, vc):
    """Decode one packet as it was seen on the wire and list what is wrong with it."""
    pkt = Packet(vc=vc, flits=list(flits))
    if not flits:
        pkt.errors.append("empty packet")
        return pkt
    head, payload = flits[0], list(flits[1:])
    pkt.ptype = get_bits(head, 0, 4)
    pkt.crc_ok = get_bits(head, 96, 32) == packet_crc(head, payload)
    if not pkt.crc_ok:
        pkt.errors.append("crc")

    if pkt.ptype == TYPE_DATA:
        pkt.header = unpack_fields(DATA_HDR_FIELDS, head)
        h = pkt.header
        if vc != VC_DATA:
            pkt.errors.append("data on the control channel")
        if h["reserved"]:
            pkt.errors.append("reserved header bits set")
        if not 1 <= h["nflits"] <= MAX_PAYLOAD_FLITS or h["nflits"] != (h["nevents"] + 1) // 2:
            pkt.errors.append(f"nflits {h['nflits']} nevents {h['nevents']}")
        if not 1 <= h["nevents"] <= MAX_EVENTS:
            pkt.errors.append(f"nevents {h['nevents']}")
        if len(payload) != h["nflits"]:
            pkt.errors.append(f"{len(payload)} payload flits, header says {h['nflits']}")
        for flit in payload:
            pkt.events += [flit & ((1 << 64) - 1), flit >> 64]
        if h["nevents"] % 2 and len(pkt.events) >= h["nevents"] + 1:
            if pkt.events[h["nevents"]]:
                pkt.errors.append("upper half of the last flit not zero")
        pkt.events = pkt.events[:h["nevents"]]
        for event in pkt.events:
            if not 1 <= tick_sub(event_tick(event), h["emit_tick"]) <= 63:
                pkt.errors.append(f"event tick {event_tick(event)} emit tick {h['emit_tick']}")
        return pkt

    if pkt.ptype not in BODY_FIELDS:
        pkt.header = unpack_fields(COMMON_HDR_FIELDS, head)
        pkt.errors.append(f"unknown type {pkt.ptype}")
        return pkt
    pkt.header = unpack_fields(CTRL_HDR_FIELDS, head)
    pkt.body = unpack_fields(BODY_FIELDS[pkt.ptype], head)
    if vc != VC_CTRL:
        pkt.errors.append("control on the data channel")
    used = pack_fields(BODY_FIELDS[pkt.ptype],
                       {name: (1 << width) - 1 for name, _, width in BODY_FIELDS[pkt.ptype]})
    if head & (((1 << 59) - 1) << 37) & ~used:
        pkt.errors.append("reserved body bits set")
    if pkt.ptype == TYPE_TCLOSE:
        cores = [c for c in range(32) if pkt.body["mask"] >> c & 1]
        expect = (len(cores) + 7) // 8
        if pkt.body["nflits"] != expect or len(payload) != expect:
            pkt.errors.append(f"tick-close with {len(cores)} cores and {len(payload)} flits")
        words = []
        for flit in payload:
            words += [get_bits(flit, 16 * j, 16) for j in range(8)]
        pkt.next_seqs = dict(zip(cores, words))
        if len(words) > len(cores) and any(words[len(cores):]):
            pkt.errors.append("unused tick-close sequences not zero")
    elif payload:
        pkt.errors.append(f"one-flit {pkt.name} with payload")
    return pkt


# packets built by the receive-path bench, with the fields they were built from

@dataclass
class Frame:
    vc: int
    flits: list
    kind: int
    src: int
    fields: dict = field(default_factory=dict)


def data_packet(dst, src, epoch, core, seq, emit_tick, events, ack=None, vc=VC_DATA):
    payload = event_flits(events)
    values = dict(type=TYPE_DATA, dst=dst, src=src, epoch=epoch, core=core, seq=seq,
                  nflits=len(payload), nevents=len(events), emit_tick=emit_tick)
    if ack is not None:
        values.update(ack_valid=1, ack_core=ack[0], ack_seq=ack[1])
    header = seal(pack_fields(DATA_HDR_FIELDS, values, strict=False), payload)
    return Frame(vc, [header] + payload, TYPE_DATA, src,
                 dict(core=core, seq=seq, emit_tick=emit_tick, events=list(events), ack=ack))


def _ctrl_frame(ptype, dst, src, epoch, tc_ack, payload=(), **body):
    values = dict(type=ptype, dst=dst, src=src, epoch=epoch)
    if tc_ack is not None:
        values.update(tc_ack_valid=1, tc_ack_tick=tc_ack)
    header = pack_fields(CTRL_HDR_FIELDS, values, strict=False)
    header |= pack_fields(BODY_FIELDS[ptype], body, strict=False)
    payload = list(payload)
    return [seal(header, payload)] + payload


def ack_packet(ptype, dst, src, epoch, core, seq, bitmap, tc_ack=None):
    flits = _ctrl_frame(ptype, dst, src, epoch, tc_ack, core=core, seq=seq, bitmap=bitmap)
    return Frame(VC_CTRL, flits, ptype, src, dict(core=core, seq=seq, bitmap=bitmap, tc_ack=tc_ack))


def rnr_packet(dst, src, epoch, pause, tc_ack=None, release_tick=0):
    flits = _ctrl_frame(TYPE_RNR, dst, src, epoch, tc_ack, pause=pause, release_tick=release_tick)
    return Frame(VC_CTRL, flits, TYPE_RNR, src,
                 dict(pause=pause, release_tick=release_tick, tc_ack=tc_ack))


def tc_ack_packet(dst, src, epoch, tick):
    return Frame(VC_CTRL, _ctrl_frame(TYPE_TC_ACK, dst, src, epoch, tick), TYPE_TC_ACK, src,
                 dict(tc_ack=tick))


def tclose_packet(dst, src, epoch, tick, seqs, tc_ack=None):
    """seqs maps each listed core to its next sequence."""
    cores = sorted(seqs)
    payload = tclose_flits([seqs[c] for c in cores])
    flits = _ctrl_frame(TYPE_TCLOSE, dst, src, epoch, tc_ack, payload, tick=tick,
                        mask=sum(1 << c for c in cores), nflits=len(payload))
    return Frame(VC_CTRL, flits, TYPE_TCLOSE, src, dict(tick=tick, seqs=dict(seqs), tc_ack=tc_ack))


def reseal(frame):
    """Recompute the CRC after a field was changed on purpose."""
    flits = list(frame.flits)
    flits[0] = seal(flits[0], flits[1:])
    return Frame(frame.vc, flits, frame.kind, frame.src, dict(frame.fields))
