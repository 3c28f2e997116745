from dataclasses import dataclass, field

from .codec import TYPE_SKIP


@dataclass
class SilentSpell:
    """One run of the silence count of a sender toward one endpoint."""

    start: int
    end: int
    cores: set = field(default_factory=set)


class SilenceModel:
    """Endpoint silence failures that a sender owes toward an endpoint that never acknowledges.

    The count starts with the first packet that the sender holds for the endpoint or has sent
    to it, and no acknowledgment restarts it, so the endpoint fails SILENCE_TIMEOUT cycles
    later or a little after, and with it every stream that had a packet for it. A
    stream that failed sends nothing more, so the next spell starts with a packet of another
    stream. The model takes a packet from the acceptance of its first copy or from the wire;
    margin gives the cycles that a stimulus must keep a new stream's first packet away from the
    end of a spell, and that the end of a spell may lie after the model's end.
    """

    def __init__(self, timeout, margin=600):
        self.timeout = timeout
        self.margin = margin

    def spells(self, packets, now):
        """packets: (cycle, source core) of the data packets to the endpoint, in any order.
        Returns the spells that ended by now, and the packets that lie too close to an end."""
        found, close = [], []
        failed = set()
        spell = None
        for cycle, core in sorted(packets):
            if spell and cycle >= spell.end:
                found.append(spell)
                failed |= spell.cores
                spell = None
            if spell and core not in spell.cores and spell.end - cycle < self.margin:
                close.append((cycle, core))
            if core in failed:
                continue
            if spell is None:
                spell = SilentSpell(cycle, cycle + self.timeout)
            spell.cores.add(core)
        if spell and now >= spell.end + self.margin:
            found.append(spell)
        elif spell and now >= spell.end - self.margin:
            close.append((now, None))
        return found, close

    def from_sink(self, sink, src, now, accepted=()):
        """Spells from the data packets that reached the sink and the (cycle, core) at which
        copies for it were accepted."""
        packets = [(cycle, pkt.header["core"]) for cycle, _, pkt in sink.data(src)]
        return self.spells(packets + list(accepted), now)


def skipped_cores(sink, src):
    """Cores of the sender whose streams to the endpoint sent a SKIP, that is, failed."""
    return {pkt.body["core"] for _, _, pkt in sink.of_type(TYPE_SKIP, src)}
