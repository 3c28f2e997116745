from dataclasses import dataclass, field

from .codec import (
    MAX_EVENTS,
    SEQ_MOD,
    TICK_MOD,
    event_neuron,
    event_tick,
    seq_sub,
    tick_after,
    tick_at_or_after,
    tick_sub,
    with_source,
)

WINDOW = 32
TICK_AHEAD = 63
NUM_BINS = 64
GROUP_LSB = 7

# ingress drop causes, in check order
DROP_DISABLED = "disabled"
DROP_RANGE = "tick range"
DROP_POLICE = "police"


@dataclass
class Sizes:
    cores: int
    endpoints: int

    @classmethod
    def build(cls, layout):
        return cls(8, 32) if layout else cls(32, 64)


@dataclass
class PoliceConfig:
    enable: bool = False
    peak_depth: int = 1
    burst: int = 16
    peak_rate: int = 65535
    sustained_rate: int = 65535


class Policer:
    """Two token buckets with 16 fractional bits, topped up lazily per cycle."""

    FRAC = 16

    def __init__(self, config=None):
        self.config = config or PoliceConfig()
        self.peak = self.config.peak_depth << self.FRAC
        self.sustained = self.config.burst << self.FRAC
        self.cycle = None

    def _advance(self, cycle):
        c = self.config
        if self.cycle is not None:
            elapsed = cycle - self.cycle
            self.peak = min(c.peak_depth << self.FRAC, self.peak + elapsed * c.peak_rate)
            self.sustained = min(c.burst << self.FRAC, self.sustained + elapsed * c.sustained_rate)
        self.cycle = cycle

    def conforms(self, cycle):
        if not self.config.enable:
            self.peak = self.config.peak_depth << self.FRAC
            self.sustained = self.config.burst << self.FRAC
            self.cycle = cycle
            return True
        self._advance(cycle)
        one = 1 << self.FRAC
        if self.peak >= one and self.sustained >= one:
            self.peak -= one
            self.sustained -= one
            return True
        return False


@dataclass
class Accepted:
    """Outcome of one event taken at an event port."""

    port: int
    event: int
    emit_tick: int
    drop: str = None
    copies: list = field(default_factory=list)  # (endpoint, event as delivered)
    empty_map: bool = False


class SendStream:
    """Sequence, window and acknowledgment state of one (core, destination) stream."""

    def __init__(self):
        self.next_seq = 0
        self.oldest = 0
        self.acked = set()

    def in_window(self, seq):
        return seq_sub(seq, self.oldest) < WINDOW

    def outstanding(self):
        return seq_sub(self.next_seq, self.oldest)

    def close(self):
        seq = self.next_seq
        self.next_seq = (seq + 1) % SEQ_MOD
        return seq

    def cumulative(self, ack):
        """Take a cumulative acknowledgment when it lies in (U, N]."""
        span = seq_sub(ack, self.oldest)
        if span == 0 or span > self.outstanding():
            return False
        for k in range(span):
            self.acked.add((self.oldest + k) % SEQ_MOD)
        self._slide()
        return True

    def selective(self, base, bitmap):
        for i in range(WINDOW):
            if bitmap >> i & 1:
                seq = (base + 1 + i) % SEQ_MOD
                if 0 < seq_sub(seq, self.oldest) + 1 <= self.outstanding():
                    self.acked.add(seq)
        self._slide()

    def _slide(self):
        while self.oldest in self.acked and self.oldest != self.next_seq:
            self.acked.discard(self.oldest)
            self.oldest = (self.oldest + 1) % SEQ_MOD


RX_EPOCH = "epoch"
RX_WINDOW = "window"
RX_DUPLICATE = "duplicate"
RX_NO_ROOM = "no room"
RX_ACCEPT = "accept"


class ReceiveContext:
    """Expected sequence E and received bitmap R of one (source endpoint, core) pair."""

    def __init__(self):
        self.expected = 0
        self.bitmap = 0

    def classify(self, seq, epoch, pair_epoch, room=True):
        if epoch != pair_epoch:
            return RX_EPOCH
        d = seq_sub(seq, self.expected)
        behind = 1 <= seq_sub(self.expected, seq) <= SEQ_MOD // 2
        if d >= WINDOW and not behind:
            return RX_WINDOW
        if (1 <= d <= WINDOW - 1 and self.bitmap >> (d - 1) & 1) or behind:
            return RX_DUPLICATE
        if not room:
            return RX_NO_ROOM
        return RX_ACCEPT

    def accept(self, seq):
        d = seq_sub(seq, self.expected)
        if d == 0:
            self.expected = (self.expected + 1) % SEQ_MOD
            while self.bitmap & 1:
                self.bitmap >>= 1
                self.expected = (self.expected + 1) % SEQ_MOD
            self.bitmap >>= 1
        else:
            self.bitmap |= 1 << (d - 1)

    def gap(self):
        return self.bitmap != 0


class PeerCloseTracker:
    """Newest applied tick-close and per-core requirements of one peer."""

    def __init__(self):
        self.newest = None
        self.required = {}

    def apply(self, tick, next_seqs):
        """Apply a tick-close; returns False when it is not newer and is ignored."""
        if self.newest is not None and not tick_after(tick, self.newest):
            return False
        self.newest = tick
        self.required.update(next_seqs)
        return True

    def closed(self, tick, contexts, refused_after=None):
        """contexts maps core to ReceiveContext; refused_after maps core to refused emit tick."""
        if self.newest is None or not tick_at_or_after(self.newest, tick):
            return False
        for core, need in self.required.items():
            ctx = contexts.get(core)
            expected = ctx.expected if ctx else 0
            if seq_sub(need, expected) == 0 or seq_sub(need, expected) >= SEQ_MOD // 2:
                continue
            refused = (refused_after or {}).get(core)
            if refused is not None and tick_after(refused, tick):
                continue
            return False
        return True


class InstanceModel:
    """Transaction-level model of one instance: ingress, translation and release bins."""

    def __init__(self, sizes, local_ep=0, epoch=0):
        self.sizes = sizes
        self.local_ep = local_ep
        self.epoch = epoch
        self.enable = False
        self.core_enable = (1 << sizes.cores) - 1
        self.sub_mask = 0
        self.peer_mask = 0
        self.table = {}
        self.policers = [Policer() for _ in range(sizes.cores)]
        self.cur_tick = None
        self.release = None
        self.drops = {c: {DROP_DISABLED: 0, DROP_RANGE: 0, DROP_POLICE: 0}
                      for c in range(sizes.cores)}
        self.transfers = 0
        self.copies = 0
        self.empty_maps = 0
        self.core_flags = 0
        self.streams = {}

    # configuration
    def set_police(self, core, config):
        self.policers[core] = Policer(config)

    def table_index(self, core, neuron):
        return (core << 7) | (neuron >> GROUP_LSB)

    def set_entry(self, core, group, bitmap):
        self.table[(core << 7) | group] = bitmap & ((1 << self.sizes.endpoints) - 1)

    @property
    def chip(self):
        return self.local_ep >> 2

    def source_core(self, port):
        return ((self.local_ep & 3) << 5) | port

    # ticks
    def tick(self, number):
        if self.cur_tick is None:
            self.release = (number + 1) % TICK_MOD
        self.cur_tick = number

    def released(self, tick):
        """The release tick moves on as bins are delivered."""
        self.release = (tick + 1) % TICK_MOD

    # ingress
    def offer(self, port, event, cycle):
        """An event transferred at port in this cycle, before any tick pulse of the cycle."""
        self.transfers += 1
        result = Accepted(port=port, event=event, emit_tick=self.cur_tick)
        if not self.enable or not self.core_enable >> port & 1:
            result.drop = DROP_DISABLED
        elif not 1 <= tick_sub(event_tick(event), self.cur_tick) <= TICK_AHEAD:
            result.drop = DROP_RANGE
        elif not self.policers[port].conforms(cycle):
            result.drop = DROP_POLICE
        if result.drop:
            self.drops[port][result.drop] += 1
            self.core_flags |= 1 << port
            return result

        delivered = with_source(event, self.chip, self.source_core(port))
        result.event = delivered
        bitmap = self.table.get(self.table_index(port, event_neuron(event)), 0) & self.sub_mask
        if not bitmap:
            result.empty_map = True
            self.empty_maps += 1
            return result
        for ep in range(self.sizes.endpoints):
            if bitmap >> ep & 1:
                result.copies.append((ep, delivered))
        self.copies += len(result.copies)
        return result

    def stream(self, core, dst):
        return self.streams.setdefault((core, dst), SendStream())


def packet_count(events):
    """Smallest number of packets that can carry a run of copies of one stream and tick."""
    return (events + MAX_EVENTS - 1) // MAX_EVENTS


def bin_of(tick):
    return tick % NUM_BINS


class ReleaseBins:
    """Delivery bins of one receiver. Holds events until their tick is released."""

    def __init__(self):
        self.bins = {}
        self.release = None
        self.late = 0

    def start(self, first_tick):
        self.release = (first_tick + 1) % TICK_MOD

    def admit(self, event):
        tick = event_tick(event)
        if self.release is not None and tick_after(self.release, tick):
            self.late += 1
            return False
        if self.release is not None and tick_sub(tick, self.release) > TICK_AHEAD:
            return False
        self.bins.setdefault(tick, []).append(event)
        return True

    def pop(self):
        tick = self.release
        events = self.bins.pop(tick, [])
        self.release = (tick + 1) % TICK_MOD
        return tick, events
