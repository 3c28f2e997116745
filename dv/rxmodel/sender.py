from dataclasses import dataclass, field

from dv.model import codec

SEQ_MOD = codec.SEQ_MOD


@dataclass
class Sent:
    """A data packet as its stream numbered it."""

    peer: int
    core: int
    seq: int
    emit_tick: int
    events: list
    accepted: bool = False
    given: int = 0
    owner: dict = None

    def mark_accepted(self):
        self.accepted = True
        if self.owner is not None:
            self.owner.pop(self.seq, None)


@dataclass
class Stream:
    """packets holds the ones not yet accepted."""

    core: int
    next_seq: int
    packets: dict = field(default_factory=dict)


class Peer:
    """Send side of one peer endpoint towards the block under test."""

    def __init__(self, ep, cores, local_ep, epoch, start_seq=0):
        self.ep = ep
        self.local_ep = local_ep
        self.epoch = epoch
        self.streams = {core: Stream(core, start_seq % SEQ_MOD) for core in cores}
        self.acked_tick = None
        self.builds = {}

    def event_source(self, core):
        return self.ep >> 2, ((self.ep & 3) << 5) | core

    def produce(self, core, emit_tick, ticks, serials):
        """Number a packet of events for the given delivery ticks."""
        stream = self.streams[core]
        chip, source_core = self.event_source(core)
        events = []
        for tick in ticks:
            serial = next(serials)
            events.append(codec.make_event(chip, source_core, (serial >> 23) & 0x3FFF,
                                           tick % codec.TICK_MOD, (serial >> 15) & 0xFF,
                                           serial & 0x7FFF))
        sent = Sent(self.ep, core, stream.next_seq, emit_tick, events, owner=stream.packets)
        stream.packets[stream.next_seq] = sent
        stream.next_seq = (stream.next_seq + 1) % SEQ_MOD
        return sent

    def packet(self, sent, ack=None, epoch=None):
        return codec.data_packet(self.local_ep, self.ep, self.epoch if epoch is None else epoch,
                                 sent.core, sent.seq, sent.emit_tick % codec.TICK_MOD,
                                 sent.events, ack=ack)

    def next_seqs(self):
        return {core: stream.next_seq for core, stream in self.streams.items()}

    def close(self, tick, everything=False):
        """Build the tick-close for a tick from the current stream state.

        Every build of the acknowledged tick is compared, because a receiver
        applies only the first copy of a tick and the sender cannot tell which
        one that was.
        """
        current = self.next_seqs()
        if everything or self.acked_tick is None or self.acked_tick not in self.builds:
            listed = dict(current)
        else:
            listed = {}
            for core, seq in current.items():
                if any(build.get(core) != seq for build in self.builds[self.acked_tick]):
                    listed[core] = seq
        self.builds.setdefault(tick, []).append(current)
        return listed

    def acknowledge(self, tick):
        if tick in self.builds:
            self.acked_tick = tick
            for old in [old for old in self.builds if old < tick]:
                del self.builds[old]

    def unaccepted(self):
        for stream in self.streams.values():
            yield from stream.packets.values()
