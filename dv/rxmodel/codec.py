import zlib
from dataclasses import dataclass, field

FLIT_BYTES = 16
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

MAX_EVENTS = 14
SEQS_PER_FLIT = 8


def put(word, lsb, width, value):
    mask = (1 << width) - 1
    return (word & ~(mask << lsb)) | ((value & mask) << lsb)


def get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def flit_bytes(flit):
    return flit.to_bytes(FLIT_BYTES, "little")


def crc_of(header, payload):
    """zlib CRC-32 of the payload flits then header bytes 0 to 11."""
    data = b"".join(flit_bytes(f) for f in payload) + flit_bytes(header)[0:12]
    return zlib.crc32(data)


def seal(header, payload):
    return put(header, 96, 32, crc_of(header, payload))


def make_event(chip, core, neuron, tick, payload, flags):
    word = 0
    word = put(word, 60, 4, chip)
    word = put(word, 53, 7, core)
    word = put(word, 39, 14, neuron)
    word = put(word, 23, 16, tick)
    word = put(word, 15, 8, payload)
    word = put(word, 0, 15, flags)
    return word


def event_tick(event):
    return get(event, 23, 16)


def pack_events(events):
    flits = []
    for index in range(0, len(events), 2):
        low = events[index]
        high = events[index + 1] if index + 1 < len(events) else 0
        flits.append(low | (high << 64))
    return flits


@dataclass
class Packet:
    """One packet as flits, with the fields it was built from."""

    vc: int
    flits: list
    kind: int
    src: int
    fields: dict = field(default_factory=dict)


def data_packet(dst, src, epoch, core, seq, emit_tick, events, ack=None, vc=VC_DATA):
    nflits = (len(events) + 1) // 2
    header = 0
    header = put(header, 0, 4, TYPE_DATA)
    header = put(header, 4, 6, dst)
    header = put(header, 10, 6, src)
    header = put(header, 16, 4, epoch)
    header = put(header, 20, 5, core)
    header = put(header, 25, 16, seq)
    header = put(header, 41, 3, nflits)
    header = put(header, 44, 4, len(events))
    header = put(header, 48, 16, emit_tick)
    if ack is not None:
        header = put(header, 64, 1, 1)
        header = put(header, 65, 5, ack[0])
        header = put(header, 70, 16, ack[1])
    payload = pack_events(events)
    header = seal(header, payload)
    return Packet(vc, [header] + payload, TYPE_DATA, src,
                  dict(core=core, seq=seq, emit_tick=emit_tick, events=list(events), ack=ack))


def ctrl_header(ptype, dst, src, epoch, tc_ack=None):
    header = 0
    header = put(header, 0, 4, ptype)
    header = put(header, 4, 6, dst)
    header = put(header, 10, 6, src)
    header = put(header, 16, 4, epoch)
    if tc_ack is not None:
        header = put(header, 20, 1, 1)
        header = put(header, 21, 16, tc_ack)
    return header


def ack_packet(ptype, dst, src, epoch, core, seq, bitmap, tc_ack=None):
    header = ctrl_header(ptype, dst, src, epoch, tc_ack)
    header = put(header, 37, 5, core)
    header = put(header, 42, 16, seq)
    header = put(header, 58, 32, bitmap)
    return Packet(VC_CTRL, [seal(header, [])], ptype, src,
                  dict(core=core, seq=seq, bitmap=bitmap, tc_ack=tc_ack))


def rnr_packet(dst, src, epoch, pause, tc_ack=None):
    header = put(ctrl_header(TYPE_RNR, dst, src, epoch, tc_ack), 37, 16, pause)
    return Packet(VC_CTRL, [seal(header, [])], TYPE_RNR, src, dict(pause=pause, tc_ack=tc_ack))


def tc_ack_packet(dst, src, epoch, tick):
    header = ctrl_header(TYPE_TC_ACK, dst, src, epoch, tick)
    return Packet(VC_CTRL, [seal(header, [])], TYPE_TC_ACK, src, dict(tc_ack=tick))


def tclose_packet(dst, src, epoch, tick, seqs, tc_ack=None):
    """seqs maps each listed core to its next sequence."""
    cores = sorted(seqs)
    mask = 0
    for core in cores:
        mask |= 1 << core
    payload = []
    for start in range(0, len(cores), SEQS_PER_FLIT):
        flit = 0
        for slot, core in enumerate(cores[start:start + SEQS_PER_FLIT]):
            flit = put(flit, 16 * slot, 16, seqs[core])
        payload.append(flit)
    header = ctrl_header(TYPE_TCLOSE, dst, src, epoch, tc_ack)
    header = put(header, 37, 16, tick)
    header = put(header, 53, 32, mask)
    header = put(header, 85, 3, len(payload))
    header = seal(header, payload)
    return Packet(VC_CTRL, [header] + payload, TYPE_TCLOSE, src,
                  dict(tick=tick, seqs=dict(seqs), tc_ack=tc_ack))


def reseal(packet):
    """Recompute the CRC after a field was changed on purpose."""
    flits = list(packet.flits)
    flits[0] = seal(flits[0], flits[1:])
    return Packet(packet.vc, flits, packet.kind, packet.src, dict(packet.fields))
